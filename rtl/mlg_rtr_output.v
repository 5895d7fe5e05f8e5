// One router output. In its own slot phase it reads one ring word of the
// packet it is reading, and it starts the scheduler's choice as soon as the
// previous packet's last read has gone. Ring words wait in a four-entry
// buffer with their check bits and are corrected as they load the TMR output
// register, and up to three packets are open at once, so 2-word packets
// follow each other without a gap. A hold-off flush abandons them and the
// choice, and keeps the output closed until the presented word is accepted.
module mlg_rtr_output #(
    parameter RTR_INPUTS = 4,
    parameter RTR_RING_ADDR_W = 9,
    parameter OUTPUT_INDEX = 0
) (
    clk,
    rst_n,
    slot_phase,
    sch_next_valid,
    sch_next_input,
    sch_next_index,
    sch_next_start,
    sch_next_length,
    sch_next_poisoned,
    out_next_take,
    que_entry_poisoned,
    out_rd_en,
    out_rd_addr,
    out_rd_candidate,
    out_rd_candidate_addr,
    ring_rd_data,
    out_fix_en,
    out_fix_addr,
    out_fix_data,
    out_fix_index,
    out_poison_set,
    out_poison_index,
    out_done,
    out_done_index,
    out_closed,
    wrp_force,
    cfg_out_enable,
    cfg_holdoff,
    rout_tdata,
    rout_tuser,
    rout_tlast,
    rout_tvalid,
    rout_tready,
    out_count_packet,
    out_count_word,
    out_count_poisoned,
    out_count_flush,
    out_count_flushed,
    out_tmr_fixes
);

  `include "mlg_rtr_params.vh"

  localparam INPUT_W = RTR_INPUT_INDEX_W;
  localparam INDEX_W = RTR_QUEUE_INDEX_W;
  localparam LENGTH_W = RTR_LENGTH_W;
  localparam ADDR_W = RTR_RING_ADDR_W;
  localparam WORD_W = RTR_WORD_W;
  localparam PAIR_W = RTR_PAIR_W;
  localparam CHECK_W = RTR_CHECK_W;
  localparam RING_W = RTR_RING_W;
  localparam BUFFER_DEPTH = 4;
  localparam BUFFER_INDEX_W = 2;
  localparam BUFFER_PTR_W = BUFFER_INDEX_W + 1;
  localparam [BUFFER_PTR_W-1:0] BUFFER_FULL = BUFFER_DEPTH;
  localparam [0:0] PHASE = OUTPUT_INDEX;
  localparam [LENGTH_W-1:0] PAIR_WORDS = 2;

  // Read state: input, entry, next ring address, words left to read
  localparam READ_W = INPUT_W + INDEX_W + ADDR_W + LENGTH_W;
  // Packet descriptor: valid, input, entry, length, poisoned
  localparam PACKET_W = 1 + INPUT_W + INDEX_W + LENGTH_W + 1;
  // Load state: front packet wholly loaded, words loaded, bad word seen
  localparam LOAD_W = 1 + LENGTH_W + 1;
  // Output register: valid, start, last, poison, data
  localparam PORT_W = 4 + WORD_W;

  localparam FIX_READ = 0;
  localparam FIX_FRONT = 1;
  localparam FIX_BACK = 2;
  localparam FIX_LOAD = 3;
  localparam FIX_FLUSH = 4;
  localparam FIX_BUFFER = 5;
  localparam FIX_HOLDOFF = 6;
  localparam FIX_PORT = 7;
  localparam FIX_THIRD = 8;
  localparam FIX_ROOM = 9;
  localparam FIXES = 10;

  input wire clk;
  input wire rst_n;
  input wire slot_phase;
  input wire sch_next_valid;
  input wire [INPUT_W-1:0] sch_next_input;
  input wire [INDEX_W-1:0] sch_next_index;
  input wire [ADDR_W-1:0] sch_next_start;
  input wire [LENGTH_W-1:0] sch_next_length;
  input wire sch_next_poisoned;
  output wire out_next_take;
  input wire [RTR_INPUTS*RTR_QUEUE_DEPTH-1:0] que_entry_poisoned;
  output wire [RTR_INPUTS-1:0] out_rd_en;
  output wire [ADDR_W-1:0] out_rd_addr;
  output wire [RTR_INPUTS-1:0] out_rd_candidate;
  output wire [ADDR_W-1:0] out_rd_candidate_addr;
  input wire [RTR_INPUTS*RING_W-1:0] ring_rd_data;
  output wire [RTR_INPUTS-1:0] out_fix_en;
  output wire [ADDR_W-1:0] out_fix_addr;
  output wire [RING_W-1:0] out_fix_data;
  output wire [INDEX_W-1:0] out_fix_index;
  output wire [RTR_INPUTS-1:0] out_poison_set;
  output wire [INDEX_W-1:0] out_poison_index;
  output wire [RTR_INPUTS-1:0] out_done;
  output wire [INDEX_W-1:0] out_done_index;
  output wire out_closed;
  input wire wrp_force;
  input wire cfg_out_enable;
  input wire [RTR_HOLDOFF_W-1:0] cfg_holdoff;
  output wire [WORD_W-1:0] rout_tdata;
  output wire [RTR_OUT_USER_W-1:0] rout_tuser;
  output wire rout_tlast;
  output wire rout_tvalid;
  input wire rout_tready;
  output wire out_count_packet;
  output wire out_count_word;
  output wire out_count_poisoned;
  output wire out_count_flush;
  output wire [1:0] out_count_flushed;
  output wire [7:0] out_tmr_fixes;

  wire [FIXES-1:0] out_fix;

  // Flushing state
  wire out_flushing_q;
  wire out_flush_start;
  wire out_flush_end;

  assign out_closed = ~cfg_out_enable | out_flushing_q;

  // Output register
  wire [PORT_W-1:0] out_port_q;
  wire out_port_valid = out_port_q[PORT_W-1];
  wire out_port_start = out_port_q[PORT_W-2];
  wire out_port_last = out_port_q[PORT_W-3];
  wire out_port_poison = out_port_q[PORT_W-4];
  wire [WORD_W-1:0] out_port_data = out_port_q[WORD_W-1:0];
  wire out_accept = out_port_valid & rout_tready;
  wire out_port_free = ~out_port_valid | rout_tready;

  // Packet descriptors
  wire [PACKET_W-1:0] out_front_q;
  wire [PACKET_W-1:0] out_back_q;
  wire out_front_valid = out_front_q[PACKET_W-1];
  wire [INPUT_W-1:0] out_front_input = out_front_q[PACKET_W-2-:INPUT_W];
  wire [INDEX_W-1:0] out_front_index = out_front_q[PACKET_W-2-INPUT_W-:INDEX_W];
  wire out_back_valid = out_back_q[PACKET_W-1];
  wire [PACKET_W-1:0] out_third_q;
  wire out_third_valid = out_third_q[PACKET_W-1];

  // Load state
  wire [LOAD_W-1:0] out_load_q;
  wire out_front_loaded = out_load_q[LOAD_W-1];
  wire [LENGTH_W-1:0] out_loaded = out_load_q[LENGTH_W:1];
  wire out_bad = out_load_q[0];

  // Buffer pointers
  wire [2*BUFFER_PTR_W-1:0] out_buffer_ptr_q;
  wire [BUFFER_PTR_W-1:0] out_buffer_wr = out_buffer_ptr_q[2*BUFFER_PTR_W-1:BUFFER_PTR_W];
  wire [BUFFER_PTR_W-1:0] out_buffer_rd = out_buffer_ptr_q[BUFFER_PTR_W-1:0];
  wire [BUFFER_PTR_W-1:0] out_buffer_count = out_buffer_wr - out_buffer_rd;
  wire out_buffer_empty = out_buffer_count == {BUFFER_PTR_W{1'b0}};

  // Read stages
  reg out_s1_valid_r;
  reg [INPUT_W-1:0] out_s1_input_r;
  reg [INDEX_W-1:0] out_s1_index_r;
  reg [ADDR_W-1:0] out_s1_addr_r;
  reg out_s2_valid_r;
  reg [INPUT_W-1:0] out_s2_input_r;
  reg [INDEX_W-1:0] out_s2_index_r;
  reg [ADDR_W-1:0] out_s2_addr_r;
  reg [RTR_INPUTS*RING_W-1:0] out_raw_s2;

  // Read issue
  wire [READ_W-1:0] out_read_q;
  wire [INPUT_W-1:0] out_read_input = out_read_q[READ_W-1-:INPUT_W];
  wire [INDEX_W-1:0] out_read_index = out_read_q[READ_W-1-INPUT_W-:INDEX_W];
  wire [ADDR_W-1:0] out_read_addr = out_read_q[LENGTH_W+:ADDR_W];
  wire [LENGTH_W-1:0] out_read_left = out_read_q[LENGTH_W-1:0];
  wire out_reading = out_read_left != {LENGTH_W{1'b0}};
  wire out_room;
  wire out_phase = slot_phase == PHASE;
  wire out_issue_more = out_phase & ~out_flushing_q & out_reading & out_room;
  wire out_start = out_phase & ~out_closed & ~out_reading & sch_next_valid & ~out_third_valid &
      out_room;
  wire out_issue = out_issue_more | out_start;
  wire [INPUT_W-1:0] out_issue_input = out_start ? sch_next_input : out_read_input;
  wire [INDEX_W-1:0] out_issue_index = out_start ? sch_next_index : out_read_index;
  wire [ADDR_W-1:0] out_issue_addr = out_start ? sch_next_start : out_read_addr;
  wire [LENGTH_W-1:0] out_issue_left = out_start ? sch_next_length : out_read_left;
  wire out_issue_pair = out_issue_left > PAIR_WORDS;
  wire [LENGTH_W-1:0] out_left_next = out_issue_pair ? out_issue_left - PAIR_WORDS : {LENGTH_W{1'b0}};

  mlg_tmr_reg #(
      .WIDTH      (READ_W),
      .RESET_VALUE({READ_W{1'b0}})
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .tmr_wr_en(out_issue | out_flushing_q),
      .tmr_wr_data(out_flushing_q ? {READ_W{1'b0}} :
                   {out_issue_input, out_issue_index, out_issue_addr + 1'b1, out_left_next}),
      .tmr_q(out_read_q),
      .tmr_fix(out_fix[FIX_READ])
  );

  genvar ring;
  generate
    for (ring = 0; ring < RTR_INPUTS; ring = ring + 1) begin : g_read
      assign out_rd_en[ring] = out_issue & (out_issue_input == ring);
    end
  endgenerate

  assign out_rd_addr = out_issue_addr;

  // Word that we may read in this slot, from flip-flops only. The walk keeps
  // its write-backs off it, because the read itself waits for the port.
  wire [INPUT_W-1:0] out_candidate_input = out_reading ? out_read_input : sch_next_input;
  wire out_candidate = out_phase & (out_reading | sch_next_valid);

  generate
    for (ring = 0; ring < RTR_INPUTS; ring = ring + 1) begin : g_candidate
      assign out_rd_candidate[ring] = out_candidate & (out_candidate_input == ring);
    end
  endgenerate

  assign out_rd_candidate_addr = out_reading ? out_read_addr : sch_next_start;

  // Read pipeline. The ring data is registered with nothing in front, so
  // every ring has its own stage register.
  wire out_s1_valid_next = out_issue & ~out_flushing_q;
  wire out_s2_valid_next = out_s1_valid_r & ~out_flushing_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_s1_valid_r <= 1'b0;
      out_s2_valid_r <= 1'b0;
    end else begin
      out_s1_valid_r <= out_s1_valid_next;
      out_s2_valid_r <= out_s2_valid_next;
    end
  end

  always @(posedge clk) begin
    out_s1_input_r <= out_issue_input;
    out_s1_index_r <= out_issue_index;
    out_s1_addr_r  <= out_issue_addr;
    out_s2_input_r <= out_s1_input_r;
    out_s2_index_r <= out_s1_index_r;
    out_s2_addr_r  <= out_s1_addr_r;
    out_raw_s2     <= ring_rd_data;
  end

  // Check of the word read. The syndrome is registered before the decode to
  // keep the ring select, check and decode out of one cycle.
  wire [RTR_MAX_INPUTS*RING_W-1:0] out_raw_all;

  generate
    for (ring = 0; ring < RTR_MAX_INPUTS; ring = ring + 1) begin : g_raw
      if (ring < RTR_INPUTS) begin : g_used
        assign out_raw_all[ring*RING_W+:RING_W] = out_raw_s2[ring*RING_W+:RING_W];
      end else begin : g_unused
        assign out_raw_all[ring*RING_W+:RING_W] = {RING_W{1'b0}};
      end
    end
  endgenerate

  wire [ RING_W-1:0] out_s2_word = out_raw_all[out_s2_input_r*RING_W+:RING_W];
  wire [CHECK_W-1:0] out_s2_recheck;

  mlg_secded_enc #(
      .DATA_W (PAIR_W),
      .CHECK_W(CHECK_W)
  ) u_read_check (
      .enc_data (out_s2_word[PAIR_W-1:0]),
      .enc_check(out_s2_recheck)
  );

  // Check stage
  reg out_s3_valid_r;
  reg [INPUT_W-1:0] out_s3_input_r;
  reg [INDEX_W-1:0] out_s3_index_r;
  reg [ADDR_W-1:0] out_s3_addr_r;
  reg [RING_W-1:0] out_s3_word_r;
  reg [CHECK_W-1:0] out_s3_recheck_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_s3_valid_r <= 1'b0;
    end else begin
      out_s3_valid_r <= out_s2_valid_r;
    end
  end

  always @(posedge clk) begin
    out_s3_input_r   <= out_s2_input_r;
    out_s3_index_r   <= out_s2_index_r;
    out_s3_addr_r    <= out_s2_addr_r;
    out_s3_word_r    <= out_s2_word;
    out_s3_recheck_r <= out_s2_recheck;
  end

  wire [CHECK_W-1:0] out_s3_syndrome = out_s3_recheck_r ^ out_s3_word_r[RING_W-1:PAIR_W];
  wire [PAIR_W-1:0] out_s3_fixed;
  wire out_s3_corrected;
  wire out_s3_uncorrectable;

  mlg_secded_dec #(
      .DATA_W (PAIR_W),
      .CHECK_W(CHECK_W)
  ) u_read_correct (
      .dec_data         (out_s3_word_r[PAIR_W-1:0]),
      .dec_syndrome     (out_s3_syndrome),
      .dec_fixed_data   (out_s3_fixed),
      .dec_corrected    (out_s3_corrected),
      .dec_uncorrectable(out_s3_uncorrectable)
  );

  // An error in a check bit leaves a syndrome of one bit, and then the data
  // is right and the recomputed bits are the fresh ones. After a data error
  // the stored check bits are right.
  wire out_s3_check_error = (out_s3_syndrome & (out_s3_syndrome - 1'b1)) == {CHECK_W{1'b0}};
  wire [CHECK_W-1:0] out_s3_fresh = out_s3_check_error ? out_s3_recheck_r :
      out_s3_word_r[RING_W-1:PAIR_W];

  // Error reports, registered by the walk and here for the queue
  reg [RTR_INPUTS-1:0] out_poison_set_r;
  reg [INDEX_W-1:0] out_poison_index_r;
  integer report;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_poison_set_r <= {RTR_INPUTS{1'b0}};
    end else begin
      for (report = 0; report < RTR_INPUTS; report = report + 1) begin
        out_poison_set_r[report] <= out_s3_valid_r & out_s3_uncorrectable &
            (out_s3_input_r == report[INPUT_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    out_poison_index_r <= out_s3_index_r;
  end

  generate
    for (ring = 0; ring < RTR_INPUTS; ring = ring + 1) begin : g_report
      assign out_fix_en[ring] = out_s3_valid_r & out_s3_corrected & (out_s3_input_r == ring);
    end
  endgenerate

  assign out_fix_addr = out_s3_addr_r;
  assign out_fix_data = {out_s3_fresh, out_s3_fixed};
  assign out_fix_index = out_s3_index_r;
  assign out_poison_set = out_poison_set_r;
  assign out_poison_index = out_poison_index_r;

  // Buffer of ring words with their check bits
  reg [RING_W-1:0] out_buffer_r[0:BUFFER_DEPTH-1];
  wire out_push = out_s2_valid_r & ~out_flushing_q;
  wire out_pop;

  always @(posedge clk) begin
    if (out_push) begin
      out_buffer_r[out_buffer_wr[BUFFER_INDEX_W-1:0]] <= out_s2_word;
    end
  end

  // A flush empties the buffer and keeps it empty while it lasts
  wire [BUFFER_PTR_W-1:0] out_buffer_wr_next = out_buffer_wr + {{(BUFFER_PTR_W - 1) {1'b0}}, out_push};
  wire [BUFFER_PTR_W-1:0] out_buffer_rd_next = out_flushing_q ? out_buffer_wr :
      out_buffer_rd + {{(BUFFER_PTR_W - 1) {1'b0}}, out_pop};

  // Room for one more read, registered so that the read decision starts
  // from flip-flops. The pop follows the port's ready and joins last.
  wire [BUFFER_PTR_W-1:0] out_in_flight_kept = out_buffer_wr_next - out_buffer_rd +
      {{(BUFFER_PTR_W - 1) {1'b0}}, out_s1_valid_next} +
      {{(BUFFER_PTR_W - 1) {1'b0}}, out_s2_valid_next};
  wire out_room_next = out_flushing_q | (out_in_flight_kept < BUFFER_FULL) |
      (out_pop & (out_in_flight_kept == BUFFER_FULL));

  mlg_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_room (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data(out_room_next),
      .tmr_q      (out_room),
      .tmr_fix    (out_fix[FIX_ROOM])
  );

  mlg_tmr_reg #(
      .WIDTH      (2 * BUFFER_PTR_W),
      .RESET_VALUE({(2 * BUFFER_PTR_W) {1'b0}})
  ) u_buffer_ptr (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data({out_buffer_wr_next, out_buffer_rd_next}),
      .tmr_q      (out_buffer_ptr_q),
      .tmr_fix    (out_fix[FIX_BUFFER])
  );

  // Correction of the buffer head. Each entry has its own check, so the head
  // pointer selects a syndrome rather than feeding an encoder.
  wire [BUFFER_DEPTH*CHECK_W-1:0] out_entry_syndrome;
  genvar buffer_entry;

  generate
    for (
        buffer_entry = 0; buffer_entry < BUFFER_DEPTH; buffer_entry = buffer_entry + 1
    ) begin : g_entry_check
      wire [CHECK_W-1:0] out_entry_recheck;

      mlg_secded_enc #(
          .DATA_W (PAIR_W),
          .CHECK_W(CHECK_W)
      ) u_entry_check (
          .enc_data (out_buffer_r[buffer_entry][PAIR_W-1:0]),
          .enc_check(out_entry_recheck)
      );

      assign out_entry_syndrome[buffer_entry*CHECK_W+:CHECK_W] = out_entry_recheck ^
          out_buffer_r[buffer_entry][RING_W-1:PAIR_W];
    end
  endgenerate

  wire [BUFFER_INDEX_W-1:0] out_head_index = out_buffer_rd[BUFFER_INDEX_W-1:0];
  wire [PAIR_W-1:0] out_head = out_buffer_r[out_head_index][PAIR_W-1:0];
  wire [CHECK_W-1:0] out_head_syndrome = out_entry_syndrome[out_head_index*CHECK_W+:CHECK_W];
  wire [PAIR_W-1:0] out_head_fixed;
  wire out_head_corrected;
  wire out_head_uncorrectable;

  mlg_secded_dec #(
      .DATA_W (PAIR_W),
      .CHECK_W(CHECK_W)
  ) u_head_correct (
      .dec_data         (out_head),
      .dec_syndrome     (out_head_syndrome),
      .dec_fixed_data   (out_head_fixed),
      .dec_corrected    (out_head_corrected),
      .dec_uncorrectable(out_head_uncorrectable)
  );

  // Load of the output register. Once the front packet's last word is at the
  // port, the next word belongs to the back packet, and it can only load at
  // the edge that accepts that last word.
  wire [PACKET_W-1:0] out_loading = out_front_loaded ? out_back_q : out_front_q;
  wire out_loading_valid = out_loading[PACKET_W-1];
  wire [LENGTH_W-1:0] out_loading_length = out_loading[1+:LENGTH_W];
  wire out_loading_poisoned = out_loading[0];
  wire out_load = out_loading_valid & ~out_buffer_empty & out_port_free & ~out_flushing_q;
  wire out_load_first = out_loaded == {LENGTH_W{1'b0}};
  wire out_load_last = out_loaded + 1'b1 >= out_loading_length;
  wire out_load_high = out_loaded[0];
  wire [WORD_W-1:0] out_load_word = out_load_high ? out_head_fixed[PAIR_W-1:WORD_W] :
      out_head_fixed[WORD_W-1:0];
  wire out_load_bad = (out_bad & ~out_load_first) | out_head_uncorrectable;
  wire out_load_poison = out_load_last & (out_loading_poisoned | out_load_bad);

  assign out_pop = out_load & (out_load_high | out_load_last);

  // Retire: the front packet's last word accepted. A flush hands back the
  // open packets as done from the front, one per cycle, also a front packet
  // whose last word is already at the port, so that its entry never waits
  // for a dead receiver. That packet is not cut and not counted as flushed.
  // It goes in the first flushing cycle, while the load state still marks it
  // wholly loaded. Loads stop while the flush lasts, so its word stays at the
  // port until accepted and then counts as a sent packet.
  wire out_retire = out_accept & out_port_last;
  wire out_pop_front = out_front_valid & (out_retire | out_flushing_q);
  wire out_abandon_front = out_flushing_q & out_front_valid & ~out_front_loaded;
  wire out_abandon_choice = out_closed & sch_next_valid & ~out_pop_front;

  // Descriptor queue of three. A poisoned flag that another reader sets
  // while a packet is open is taken into its descriptor, so that the last
  // word still carries it.
  wire [INPUT_W-1:0] out_back_input = out_back_q[PACKET_W-2-:INPUT_W];
  wire [INDEX_W-1:0] out_back_index = out_back_q[PACKET_W-2-INPUT_W-:INDEX_W];
  wire [INPUT_W-1:0] out_third_input = out_third_q[PACKET_W-2-:INPUT_W];
  wire [INDEX_W-1:0] out_third_index = out_third_q[PACKET_W-2-INPUT_W-:INDEX_W];
  wire [RTR_MAX_INPUTS*RTR_QUEUE_DEPTH-1:0] out_flags_all;
  wire out_front_flagged = out_flags_all[{out_front_input, out_front_index}];
  wire out_back_flagged = out_flags_all[{out_back_input, out_back_index}];
  wire out_third_flagged = out_flags_all[{out_third_input, out_third_index}];

  genvar flag_ring;
  generate
    for (flag_ring = 0; flag_ring < RTR_MAX_INPUTS; flag_ring = flag_ring + 1) begin : g_flags
      if (flag_ring < RTR_INPUTS) begin : g_used
        assign out_flags_all[flag_ring*RTR_QUEUE_DEPTH+:RTR_QUEUE_DEPTH] =
            que_entry_poisoned[flag_ring*RTR_QUEUE_DEPTH+:RTR_QUEUE_DEPTH];
      end else begin : g_unused
        assign out_flags_all[flag_ring*RTR_QUEUE_DEPTH+:RTR_QUEUE_DEPTH] = {RTR_QUEUE_DEPTH{1'b0}};
      end
    end
  endgenerate

  wire [PACKET_W-1:0] out_front_live = out_front_q | {{(PACKET_W - 1) {1'b0}}, out_front_flagged};
  wire [PACKET_W-1:0] out_back_live = out_back_q | {{(PACKET_W - 1) {1'b0}}, out_back_flagged};
  wire [PACKET_W-1:0] out_third_live = out_third_q | {{(PACKET_W - 1) {1'b0}}, out_third_flagged};
  wire [PACKET_W-1:0] out_new_packet = {
    1'b1, sch_next_input, sch_next_index, sch_next_length, sch_next_poisoned
  };
  wire [PACKET_W-1:0] out_front_kept = out_pop_front ? out_back_live : out_front_live;
  wire [PACKET_W-1:0] out_back_kept = out_pop_front ? out_third_live : out_back_live;
  wire [PACKET_W-1:0] out_third_kept = out_pop_front ? {PACKET_W{1'b0}} : out_third_live;
  wire out_front_open = ~out_front_kept[PACKET_W-1];
  wire out_back_open = ~out_back_kept[PACKET_W-1];
  wire [PACKET_W-1:0] out_front_next = (out_start && out_front_open) ? out_new_packet :
      out_front_kept;
  wire [PACKET_W-1:0] out_back_next = (out_start && !out_front_open && out_back_open) ?
      out_new_packet : out_back_kept;
  wire [PACKET_W-1:0] out_third_next = (out_start && !out_front_open && !out_back_open) ?
      out_new_packet : out_third_kept;

  mlg_tmr_reg #(
      .WIDTH      (PACKET_W),
      .RESET_VALUE({PACKET_W{1'b0}})
  ) u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data(out_front_next),
      .tmr_q      (out_front_q),
      .tmr_fix    (out_fix[FIX_FRONT])
  );

  mlg_tmr_reg #(
      .WIDTH      (PACKET_W),
      .RESET_VALUE({PACKET_W{1'b0}})
  ) u_back (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data(out_back_next),
      .tmr_q      (out_back_q),
      .tmr_fix    (out_fix[FIX_BACK])
  );

  mlg_tmr_reg #(
      .WIDTH      (PACKET_W),
      .RESET_VALUE({PACKET_W{1'b0}})
  ) u_third (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data(out_third_next),
      .tmr_q      (out_third_q),
      .tmr_fix    (out_fix[FIX_THIRD])
  );

  // Load state
  reg [LOAD_W-1:0] out_load_next;

  always @(*) begin
    out_load_next = out_load_q;
    if (out_flushing_q) begin
      out_load_next = {LOAD_W{1'b0}};
    end else if (out_load) begin
      if (out_load_last) begin
        out_load_next = {1'b1, {LENGTH_W{1'b0}}, 1'b0};
      end else begin
        out_load_next = {1'b0, out_loaded + 1'b1, out_load_bad};
      end
    end else if (out_retire) begin
      out_load_next = {1'b0, out_loaded, out_bad};
    end
  end

  mlg_tmr_reg #(
      .WIDTH      (LOAD_W),
      .RESET_VALUE({LOAD_W{1'b0}})
  ) u_load (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data(out_load_next),
      .tmr_q      (out_load_q),
      .tmr_fix    (out_fix[FIX_LOAD])
  );

  // Output register, voted at the port
  wire [PORT_W-1:0] out_port_load = {
    1'b1, out_load_first, out_load_last, out_load_poison, out_load_word
  };

  mlg_tmr_reg #(
      .WIDTH      (PORT_W),
      .RESET_VALUE({PORT_W{1'b0}})
  ) u_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (out_load | out_accept),
      .tmr_wr_data(out_load ? out_port_load : {4'b0000, out_port_data}),
      .tmr_q      (out_port_q),
      .tmr_fix    (out_fix[FIX_PORT])
  );

  assign rout_tdata  = out_port_data;
  assign rout_tuser  = {out_port_poison, out_port_start};
  assign rout_tlast  = out_port_last;
  assign rout_tvalid = out_port_valid;

  // Hold-off count, kept plus one so that the limit compare has no adder in
  // front. It holds under W_SAFE and while the flush lasts.
  localparam HOLDOFF_HALF_W = RTR_HOLDOFF_W / 2;
  localparam [RTR_HOLDOFF_W-1:0] HOLDOFF_START = 1;
  wire [RTR_HOLDOFF_W-1:0] out_holdoff_q;
  wire out_stall = out_port_valid & ~rout_tready;
  wire [RTR_HOLDOFF_W-1:0] out_holdoff_step = out_holdoff_q + 1'b1;
  wire out_holdoff_hold = wrp_force | out_flushing_q;
  wire [RTR_HOLDOFF_W-1:0] out_holdoff_next = !out_stall ? HOLDOFF_START :
      out_holdoff_hold ? out_holdoff_q : out_holdoff_step;

  mlg_tmr_reg #(
      .WIDTH      (RTR_HOLDOFF_W),
      .RESET_VALUE(HOLDOFF_START)
  ) u_holdoff (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data(out_holdoff_next),
      .tmr_q      (out_holdoff_q),
      .tmr_fix    (out_fix[FIX_HOLDOFF])
  );

  // Limit compare in halves
  wire [RTR_HOLDOFF_W-HOLDOFF_HALF_W-1:0] out_holdoff_high = out_holdoff_q[RTR_HOLDOFF_W-1:HOLDOFF_HALF_W];
  wire [RTR_HOLDOFF_W-HOLDOFF_HALF_W-1:0] out_limit_high = cfg_holdoff[RTR_HOLDOFF_W-1:HOLDOFF_HALF_W];
  wire [HOLDOFF_HALF_W-1:0] out_holdoff_low = out_holdoff_q[HOLDOFF_HALF_W-1:0];
  wire [HOLDOFF_HALF_W-1:0] out_limit_low = cfg_holdoff[HOLDOFF_HALF_W-1:0];
  wire out_holdoff_reach = (out_holdoff_high > out_limit_high) |
      ((out_holdoff_high == out_limit_high) & (out_holdoff_low >= out_limit_low));

  // Flush, until the presented word is accepted and every open packet and
  // the choice are given back
  assign out_flush_start = out_stall & ~out_holdoff_hold & (cfg_holdoff != {RTR_HOLDOFF_W{1'b0}}) &
      out_holdoff_reach;
  assign out_flush_end = ~out_front_valid & ~out_back_valid & ~out_third_valid & ~sch_next_valid &
      out_port_free;

  mlg_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_flushing (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (out_flush_start | (out_flushing_q & out_flush_end)),
      .tmr_wr_data(out_flush_start),
      .tmr_q      (out_flushing_q),
      .tmr_fix    (out_fix[FIX_FLUSH])
  );

  assign out_next_take = out_start | out_abandon_choice;

  // Done bits
  wire out_done_now = out_pop_front | out_abandon_choice;
  wire [INPUT_W-1:0] out_done_input = out_pop_front ? out_front_input : sch_next_input;
  reg [RTR_INPUTS-1:0] out_done_r;
  reg [INDEX_W-1:0] out_done_index_r;
  integer queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_done_r <= {RTR_INPUTS{1'b0}};
    end else begin
      for (queue = 0; queue < RTR_INPUTS; queue = queue + 1) begin
        out_done_r[queue] <= out_done_now & (out_done_input == queue[INPUT_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    out_done_index_r <= out_pop_front ? out_front_index : sch_next_index;
  end

  assign out_done = out_done_r;
  assign out_done_index = out_done_index_r;

  // Counters. A word accepted while the flush lasts is counted as a word,
  // and its packet only as flushed unless the word is the packet's last.
  reg out_count_packet_r;
  reg out_count_word_r;
  reg out_count_poisoned_r;
  reg out_count_flush_r;
  reg [1:0] out_count_flushed_r;
  reg [7:0] out_tmr_fixes_r;
  reg [7:0] out_fix_count;
  integer fix;

  always @(*) begin
    out_fix_count = 8'd0;
    for (fix = 0; fix < FIXES; fix = fix + 1) begin
      out_fix_count = out_fix_count + {7'd0, out_fix[fix]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_packet_r   <= 1'b0;
      out_count_word_r     <= 1'b0;
      out_count_poisoned_r <= 1'b0;
      out_count_flush_r    <= 1'b0;
      out_count_flushed_r  <= 2'd0;
      out_tmr_fixes_r      <= 8'd0;
    end else begin
      out_count_packet_r   <= out_retire;
      out_count_word_r     <= out_accept;
      out_count_poisoned_r <= out_retire & out_port_poison;
      out_count_flush_r    <= out_flush_start;
      out_count_flushed_r  <= {1'b0, out_abandon_front | out_abandon_choice};
      out_tmr_fixes_r      <= out_fix_count;
    end
  end

  assign out_count_packet = out_count_packet_r;
  assign out_count_word = out_count_word_r;
  assign out_count_poisoned = out_count_poisoned_r;
  assign out_count_flush = out_count_flush_r;
  assign out_count_flushed = out_count_flushed_r;
  assign out_tmr_fixes = out_tmr_fixes_r;

endmodule
