// Service bound of one router output over two inputs
//
// Two inputs, each with its real queue, feed one scheduler and one output,
// with the ring reads returning zero. The ingests are cut: packet ends for the
// output arrive freely, each with a length from 2 to MAX_WORDS and a place in
// its queue. The output stays enabled with the flush off and rout_tready
// high. Each input has its own small MAX_WORDS and quantum.
//
// For each input, from the cycle in which its turn ends with a packet still
// waiting, or in which a packet reaches its queue while the other input's
// turn runs, the first word of its oldest waiting packet must be presented
// within B cycles, where B = 7 + 4 (M + M mod 2) + W + floor(W / 3) with
// W = QUANTUM + MAX_WORDS - 1 of the other input and M the larger
// MAX_WORDS.

// When a word leaves does not depend on its data, so the ring reads return
// zero and the SECDED units are replaced by stand-ins that find no error.
module mlg_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  logic [ DATA_W-1:0] enc_data,
    output logic [CHECK_W-1:0] enc_check
);
  assign enc_check = '0;
endmodule

module mlg_secded_dec #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  logic [ DATA_W-1:0] dec_data,
    input  logic [CHECK_W-1:0] dec_syndrome,
    output logic [ DATA_W-1:0] dec_fixed_data,
    output logic               dec_corrected,
    output logic               dec_uncorrectable
);
  assign dec_fixed_data    = dec_data;
  assign dec_corrected     = 1'b0;
  assign dec_uncorrectable = 1'b0;
endmodule

module mlg_rtr_service_fv #(
    parameter bit REACH = 0,
    parameter int SLACK = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [ 1:0] push,
    input logic [17:0] push_length,

    input logic [17:0] cfg_max_words,
    input logic [23:0] cfg_quantum
);

  localparam int IN = 2;
  localparam int RING_ADDR_W = 8;
  localparam int MAX_WORDS_LIMIT = 3;
  localparam int QUANTUM_LIMIT = 4;

  // Slot phase, as the core toggles it
  logic slot_phase;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_phase <= 1'b0;
    else slot_phase <= !slot_phase;
  end

  // Inputs
  logic [IN-1:0] que_head_valid;
  logic [IN*4-1:0] que_head_index;
  logic [IN*RING_ADDR_W-1:0] que_head_start;
  logic [IN*9-1:0] que_head_length;
  logic [IN-1:0] que_head_poisoned;
  logic [IN-1:0] sch_take;
  logic [IN-1:0] out_done_by_input;
  logic [3:0] out_done_index;
  logic out_closed;

  for (genvar i = 0; i < IN; i++) begin : g_input
    logic [1:0] ing_reserved;
    logic       ing_push;
    logic [8:0] ing_push_length;
    logic [0:0] ing_push_dest;
    logic       ing_rewind;
    logic       ing_wr_en;

    // Packet ends of the cut ingest: one at most per cycle, each with a
    // place in the queue and a length from 2 to MAX_WORDS
    assign ing_reserved    = 2'(push[i]);
    assign ing_push        = push[i];
    assign ing_push_length = push_length[i*9+:9];
    assign ing_push_dest   = 1'b1;
    assign ing_rewind      = 1'b0;
    assign ing_wr_en       = 1'b0;
    always_comb begin
      if (push[i]) begin
        assume (u_queue.que_valid_count < 5'd16);
        assume (push_length[i*9+:9] >= 9'd2 && push_length[i*9+:9] <= cfg_max_words[i*9+:9]);
      end
    end

    mlg_rtr_queue #(
        .RTR_OUTPUTS    (1),
        .RTR_RING_ADDR_W(RING_ADDR_W)
    ) u_queue (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_max_words    (cfg_max_words[i*9+:9]),
        .ing_reserved     (ing_reserved),
        .ing_push         (ing_push),
        .ing_push_length  (ing_push_length),
        .ing_push_dest    (ing_push_dest),
        .ing_rewind       (ing_rewind),
        .ing_wr_en        (ing_wr_en),
        .que_room         (),
        .que_wr_addr      (),
        .sch_take         (sch_take[i]),
        .out_done         (out_done_by_input[i]),
        .out_done_index   (out_done_index),
        .out_closed       (out_closed),
        .out_poison_set   (1'b0),
        .out_poison_index (4'd0),
        .wlk_poison_set   (1'b0),
        .wlk_poison_index (4'd0),
        .que_head_valid   (que_head_valid[i]),
        .que_head_index   (que_head_index[i*4+:4]),
        .que_head_start   (que_head_start[i*RING_ADDR_W+:RING_ADDR_W]),
        .que_head_length  (que_head_length[i*9+:9]),
        .que_head_poisoned(que_head_poisoned[i]),
        .que_flushed      (),
        .que_flushed_write(),
        .que_uncorrectable(),
        .que_entry_valid  (),
        .que_entry_start  (),
        .que_entry_length (),
        .que_release_index(),
        .que_empty        (),
        .que_tmr_fixes    ()
    );
  end

  // Scheduler and output
  logic                   sch_next_valid;
  logic [            1:0] sch_next_input;
  logic [            3:0] sch_next_index;
  logic [RING_ADDR_W-1:0] sch_next_start;
  logic [            8:0] sch_next_length;
  logic                   sch_next_poisoned;
  logic                   out_next_take;
  logic [           31:0] rout_tdata;
  logic [            1:0] rout_tuser;
  logic                   rout_tlast;
  logic                   rout_tvalid;

  mlg_rtr_sched #(
      .RTR_INPUTS     (IN),
      .RTR_RING_ADDR_W(RING_ADDR_W)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .que_head_valid   (que_head_valid),
      .que_head_index   (que_head_index),
      .que_head_start   (que_head_start),
      .que_head_length  (que_head_length),
      .que_head_poisoned(que_head_poisoned),
      .que_head_pending (2'b00),
      .cfg_quantum      (cfg_quantum),
      .out_closed       (out_closed),
      .out_next_take    (out_next_take),
      .sch_take         (sch_take),
      .sch_next_valid   (sch_next_valid),
      .sch_next_input   (sch_next_input),
      .sch_next_index   (sch_next_index),
      .sch_next_start   (sch_next_start),
      .sch_next_length  (sch_next_length),
      .sch_next_poisoned(sch_next_poisoned),
      .sch_tmr_fixes    ()
  );

  mlg_rtr_output #(
      .RTR_INPUTS     (IN),
      .RTR_RING_ADDR_W(RING_ADDR_W),
      .OUTPUT_INDEX   (0)
  ) u_output (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_phase        (slot_phase),
      .sch_next_valid    (sch_next_valid),
      .sch_next_input    (sch_next_input),
      .sch_next_index    (sch_next_index),
      .sch_next_start    (sch_next_start),
      .sch_next_length   (sch_next_length),
      .sch_next_poisoned (sch_next_poisoned),
      .out_next_take     (out_next_take),
      .que_entry_poisoned('0),
      .out_rd_en         (),
      .out_rd_addr       (),
      .ring_rd_data      ('0),
      .out_fix_en        (),
      .out_fix_addr      (),
      .out_fix_data      (),
      .out_fix_index     (),
      .out_poison_set    (),
      .out_poison_index  (),
      .out_done          (out_done_by_input),
      .out_done_index    (out_done_index),
      .out_closed        (out_closed),
      .wrp_force         (1'b0),
      .cfg_out_enable    (1'b1),
      .cfg_holdoff       (24'd0),
      .rout_tdata        (rout_tdata),
      .rout_tuser        (rout_tuser),
      .rout_tlast        (rout_tlast),
      .rout_tvalid       (rout_tvalid),
      .rout_tready       (1'b1),
      .out_count_packet  (),
      .out_count_word    (),
      .out_count_poisoned(),
      .out_count_flush   (),
      .out_count_flushed (),
      .out_tmr_fixes     ()
  );

  // Reset in the first cycle only
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb assume (rst_n == !fv_first);

  // Small MAX_WORDS and quanta, held constant, within the register checks
  logic [17:0] max_words_q;
  logic [23:0] quantum_q;
  always_ff @(posedge clk) begin
    max_words_q <= cfg_max_words;
    quantum_q   <= cfg_quantum;
  end
  always_comb begin
    for (int i = 0; i < IN; i++) begin
      assume (cfg_max_words[i*9+:9] >= 9'd2 && cfg_max_words[i*9+:9] <= 9'(MAX_WORDS_LIMIT));
      assume (12'(cfg_max_words[i*9+:9]) <= cfg_quantum[i*12+:12]);
      assume (cfg_quantum[i*12+:12] <= 12'(QUANTUM_LIMIT));
    end
    if (!fv_first) begin
      assume (cfg_max_words == max_words_q);
      assume (cfg_quantum == quantum_q);
    end
    if (REACH) begin
      assume (cfg_max_words == {2{9'(MAX_WORDS_LIMIT)}});
      assume (cfg_quantum == {2{12'(QUANTUM_LIMIT)}});
    end
  end

  // Turn state of the scheduler
  logic [ 1:0] turn;
  logic [11:0] deficit;
  logic [ 1:0] turn_q;
  logic [11:0] deficit_q;
  assign turn    = u_sched.sch_turn_q;
  assign deficit = u_sched.sch_deficit_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q    <= '0;
      deficit_q <= '0;
    end else begin
      turn_q    <= turn;
      deficit_q <= deficit;
    end
  end

  for (genvar w = 0; w < IN; w++) begin : g_watch
    // Bound of input w
    logic [12:0] other_turn;
    logic [12:0] bound;
    logic [ 8:0] largest;
    assign largest = cfg_max_words[8:0] > cfg_max_words[17:9] ? cfg_max_words[8:0] : cfg_max_words[17:9];
    assign other_turn = 13'(cfg_quantum[(1-w)*12+:12]) + 13'(cfg_max_words[(1-w)*9+:9]) - 13'd1;
    assign bound = other_turn + other_turn / 13'd3 + 13'd7 + 13'd4 * (13'(largest) + 13'(largest[0]));

    // Packets of input w queued and not yet taken
    logic [4:0] waiting;
    logic [4:0] send_ptr;
    assign send_ptr = g_input[w].u_queue.que_send;
    assign waiting  = g_input[w].u_queue.que_tail - send_ptr;

    // First word of the packet we wait for at the port
    logic [3:0] entry_q;
    logic presented;
    assign presented = rout_tvalid && rout_tuser[0] && u_output.out_front_input == 2'(w) &&
                       u_output.out_front_index == entry_q;

    // The wait starts when a packet arrives while another input's turn
    // runs, or when our turn ends with a packet left
    logic push_now;
    logic turn_end;
    logic start;
    assign push_now = push[w];
    assign turn_end = turn_q == 2'(w) && (turn != 2'(w) || deficit_q != 12'd0 && deficit == 12'd0);
    assign start = push_now && turn != 2'(w) || turn_end && waiting != 5'd0;

    logic        timing_q;
    logic [12:0] cycles_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timing_q <= 1'b0;
        cycles_q <= '0;
        entry_q  <= '0;
      end else if (presented) begin
        timing_q <= 1'b0;
        cycles_q <= '0;
      end else if (timing_q) begin
        cycles_q <= cycles_q + 13'd1;
      end else if (start) begin
        timing_q <= 1'b1;
        cycles_q <= 13'd1;
        entry_q  <= send_ptr[3:0];
      end
    end

    // Reachability: a wait within SLACK cycles of the bound. A cover run
    // of this depth takes too long, so the reach run asserts that no such
    // wait happens and expects the bounded check to refute it.
    logic long_wait;
    assign long_wait = timing_q && cycles_q + 13'(SLACK) >= bound && presented;

    always_comb begin
      if (rst_n && !REACH && timing_q) assert (cycles_q <= bound);
      if (rst_n && REACH) assert (!long_wait);
    end
  end

endmodule
