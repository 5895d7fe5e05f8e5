// Packet queue of one router input: ring pointers, room for the next packet
// and 16 entries with one done bit per output. Entries are written and
// released in arrival order, and the oldest leaves once every output is done
// with it. Each output has its own send pointer, which stops at the entries
// it has to send, passes over the rest and, while the output is closed,
// marks every entry it passes as done.
module mlg_rtr_queue #(
    parameter RTR_OUTPUTS = 2,
    parameter RTR_RING_ADDR_W = 9
) (
    clk,
    rst_n,
    cfg_max_words,
    ing_reserved,
    ing_push,
    ing_push_length,
    ing_push_dest,
    ing_rewind,
    ing_wr_en,
    que_room,
    que_wr_addr,
    sch_take,
    out_done,
    out_done_index,
    out_closed,
    out_poison_set,
    out_poison_index,
    wlk_poison_set,
    wlk_poison_index,
    que_head_valid,
    que_head_index,
    que_head_start,
    que_head_length,
    que_head_poisoned,
    que_head_pending,
    que_flushed,
    que_flushed_write,
    que_uncorrectable,
    que_entry_valid,
    que_entry_start,
    que_entry_length,
    que_entry_poisoned,
    que_release_index,
    que_empty,
    que_tmr_fixes
);

  `include "mlg_rtr_params.vh"

  localparam OUT = RTR_OUTPUTS;
  localparam AW = RTR_RING_ADDR_W;
  localparam PTR_W = AW + 1;
  localparam LEN_W = RTR_LENGTH_W;
  localparam DEPTH = RTR_QUEUE_DEPTH;
  localparam INDEX_W = RTR_QUEUE_INDEX_W;
  localparam QPTR_W = INDEX_W + 1;
  localparam COUNT_W = RTR_QUEUE_COUNT_W;
  localparam FIX_W = 8;

  // Entry fields
  localparam ENTRY_W = 1 + AW + LEN_W + OUT + 1 + OUT;
  localparam DONE_LSB = 0;
  localparam POISON_BIT = OUT;
  localparam DEST_LSB = OUT + 1;
  localparam LENGTH_LSB = 2 * OUT + 1;
  localparam START_LSB = LENGTH_LSB + LEN_W;
  localparam VALID_BIT = START_LSB + AW;

  // Reservations: one open packet and one whose end is in flight
  localparam RESERVED_W = 2;
  localparam [PTR_W:0] RING_WORDS = 1 << AW;
  localparam LIMIT_W = PTR_W + 1;

  // TMR registers
  localparam FIX_RING = 0;
  localparam FIX_INDICES = 1;
  localparam FIX_ENTRY0 = 2;
  localparam FIXES = FIX_ENTRY0 + DEPTH;

  input wire clk;
  input wire rst_n;
  input wire [LEN_W-1:0] cfg_max_words;

  // Ingest
  input wire [RESERVED_W-1:0] ing_reserved;
  input wire ing_push;
  input wire [LEN_W-1:0] ing_push_length;
  input wire [OUT-1:0] ing_push_dest;
  input wire ing_rewind;
  input wire ing_wr_en;
  output wire que_room;
  output wire [AW-1:0] que_wr_addr;

  // Outputs and the walk
  input wire [OUT-1:0] sch_take;
  input wire [OUT-1:0] out_done;
  input wire [OUT*INDEX_W-1:0] out_done_index;
  input wire [OUT-1:0] out_closed;
  input wire [OUT-1:0] out_poison_set;
  input wire [OUT*INDEX_W-1:0] out_poison_index;
  input wire wlk_poison_set;
  input wire [INDEX_W-1:0] wlk_poison_index;

  // Head of each output
  output wire [OUT-1:0] que_head_valid;
  output wire [OUT*INDEX_W-1:0] que_head_index;
  output wire [OUT*AW-1:0] que_head_start;
  output wire [OUT*LEN_W-1:0] que_head_length;
  output wire [OUT-1:0] que_head_poisoned;
  output wire [OUT-1:0] que_head_pending;
  output wire [OUT-1:0] que_flushed;
  output wire [OUT-1:0] que_flushed_write;
  output wire [1:0] que_uncorrectable;

  // Walk view and status
  output wire [DEPTH-1:0] que_entry_valid;
  output wire [DEPTH*AW-1:0] que_entry_start;
  output wire [DEPTH*LEN_W-1:0] que_entry_length;
  output wire [DEPTH-1:0] que_entry_poisoned;
  output wire [INDEX_W-1:0] que_release_index;
  output wire que_empty;
  output wire [FIX_W-1:0] que_tmr_fixes;

  wire [FIXES-1:0] que_fix;

  // Entry state, voted
  wire [ENTRY_W-1:0] que_entry_q[0:DEPTH-1];

  // Ring pointers: write, open packet start and release
  wire [3*PTR_W-1:0] que_ring_q;
  wire [PTR_W-1:0] que_wr_ptr = que_ring_q[PTR_W-1:0];
  wire [PTR_W-1:0] que_start_ptr = que_ring_q[2*PTR_W-1:PTR_W];
  wire [PTR_W-1:0] que_release_ptr = que_ring_q[3*PTR_W-1:2*PTR_W];
  wire [PTR_W-1:0] que_wr_next = que_wr_ptr + {{(PTR_W - 1) {1'b0}}, ing_wr_en};
  wire que_release;
  wire [PTR_W-1:0] que_release_words;
  reg [PTR_W-1:0] que_wr_ptr_d;
  reg [PTR_W-1:0] que_start_ptr_d;
  wire [PTR_W-1:0] que_release_ptr_d = que_release ? que_release_ptr + que_release_words :
      que_release_ptr;

  // A drop rewinds over the word written with it
  always @(*) begin
    que_wr_ptr_d    = que_wr_next;
    que_start_ptr_d = que_start_ptr;
    if (ing_rewind) begin
      que_wr_ptr_d = que_start_ptr;
    end else if (ing_push) begin
      que_start_ptr_d = que_wr_next;
    end
  end

  mlg_tmr_reg #(
      .WIDTH      (3 * PTR_W),
      .RESET_VALUE({(3 * PTR_W) {1'b0}})
  ) u_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data({que_release_ptr_d, que_start_ptr_d, que_wr_ptr_d}),
      .tmr_q      (que_ring_q),
      .tmr_fix    (que_fix[FIX_RING])
  );

  assign que_wr_addr = que_wr_ptr[AW-1:0];

  // Queue pointers: tail, release and one send pointer per output
  localparam INDICES_W = (2 + OUT) * QPTR_W;
  wire [INDICES_W-1:0] que_indices_q;
  wire [QPTR_W-1:0] que_tail = que_indices_q[QPTR_W-1:0];
  wire [QPTR_W-1:0] que_head = que_indices_q[2*QPTR_W-1:QPTR_W];
  wire [OUT*QPTR_W-1:0] que_send = que_indices_q[INDICES_W-1:2*QPTR_W];
  wire [OUT-1:0] que_advance;
  wire [OUT*QPTR_W-1:0] que_send_d;
  wire [QPTR_W-1:0] que_tail_d = que_tail + {{(QPTR_W - 1) {1'b0}}, ing_push};
  wire [QPTR_W-1:0] que_head_d = que_head + {{(QPTR_W - 1) {1'b0}}, que_release};

  mlg_tmr_reg #(
      .WIDTH      (INDICES_W),
      .RESET_VALUE({INDICES_W{1'b0}})
  ) u_indices (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data({que_send_d, que_head_d, que_tail_d}),
      .tmr_q      (que_indices_q),
      .tmr_fix    (que_fix[FIX_INDICES])
  );

  // Entry fields as flat vectors
  wire [DEPTH-1:0] que_valid;
  wire [DEPTH*AW-1:0] que_start;
  wire [DEPTH*LEN_W-1:0] que_length;
  wire [DEPTH*OUT-1:0] que_dest;
  wire [DEPTH-1:0] que_poisoned;
  wire [DEPTH*OUT-1:0] que_done;
  wire [DEPTH-1:0] que_poison_rise;

  genvar entry;
  genvar out;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      assign que_valid[entry] = que_entry_q[entry][VALID_BIT];
      assign que_start[entry*AW+:AW] = que_entry_q[entry][START_LSB+:AW];
      assign que_length[entry*LEN_W+:LEN_W] = que_entry_q[entry][LENGTH_LSB+:LEN_W];
      assign que_dest[entry*OUT+:OUT] = que_entry_q[entry][DEST_LSB+:OUT];
      assign que_poisoned[entry] = que_entry_q[entry][POISON_BIT];
      assign que_done[entry*OUT+:OUT] = que_entry_q[entry][DONE_LSB+:OUT];
    end
  endgenerate

  // Send pointers. An output stops at an entry destined for it and not done,
  // until it takes it, and passes over any other valid entry. While closed
  // it passes over every valid entry and marks it done.
  wire [OUT-1:0] que_sweep;
  wire [OUT-1:0] que_flushed_now;

  generate
    for (out = 0; out < OUT; out = out + 1) begin : g_send
      wire [QPTR_W-1:0] que_send_ptr = que_send[out*QPTR_W+:QPTR_W];
      wire [INDEX_W-1:0] que_send_index = que_send_ptr[INDEX_W-1:0];
      wire que_present = (que_send_ptr != que_tail) & que_valid[que_send_index];
      wire que_for_out = que_dest[que_send_index*OUT+out];
      wire que_done_out = que_done[que_send_index*OUT+out];
      wire que_waiting = que_present & que_for_out & ~que_done_out;
      wire que_take = sch_take[out] & que_waiting & ~out_closed[out];

      assign que_advance[out] = que_present & (out_closed[out] | ~que_waiting | que_take);
      assign que_sweep[out] = que_present & out_closed[out];
      assign que_send_d[out*QPTR_W+:QPTR_W] = que_send_ptr +
          {{(QPTR_W - 1) {1'b0}}, que_advance[out]};

      // An entry written while the output was closed was counted then
      assign que_flushed_now[out] = que_sweep[out] & que_for_out & ~que_done_out;

      // Entries from the send pointer up to the tail that still wait for
      // this output. The scheduler holds a turn on this while the pointer
      // passes over other outputs' entries.
      wire [QPTR_W-1:0] que_ahead = que_tail - que_send_ptr;
      wire [ DEPTH-1:0] que_wanted;

      for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_wanted
        localparam [INDEX_W-1:0] ENTRY_INDEX = entry;
        wire [INDEX_W-1:0] que_offset = ENTRY_INDEX - que_send_index;
        assign que_wanted[entry] = que_valid[entry] & que_dest[entry*OUT+out] &
            ~que_done[entry*OUT+out] & ({1'b0, que_offset} < que_ahead);
      end

      assign que_head_pending[out] = |que_wanted;
      assign que_head_valid[out] = que_waiting;
      assign que_head_index[out*INDEX_W+:INDEX_W] = que_send_index;
      assign que_head_start[out*AW+:AW] = que_start[que_send_index*AW+:AW];
      assign que_head_length[out*LEN_W+:LEN_W] = que_length[que_send_index*LEN_W+:LEN_W];
      assign que_head_poisoned[out] = que_poisoned[que_send_index];
    end
  endgenerate

  // Release of the head
  wire [INDEX_W-1:0] que_head_index_now = que_head[INDEX_W-1:0];
  wire que_head_present = (que_head != que_tail) & que_valid[que_head_index_now];
  wire [LEN_W-1:0] que_head_words = que_length[que_head_index_now*LEN_W+:LEN_W];

  // A send pointer that sits on the head passes it at the same edge as the
  // release, because an entry done for an output is one that the output has
  // taken or passes over at once.
  assign que_release = que_head_present & (&que_done[que_head_index_now*OUT+:OUT]);
  assign que_release_words = {{(PTR_W - LEN_W + 1) {1'b0}}, que_head_words[LEN_W-1:1]} +
      {{(PTR_W - 1) {1'b0}}, que_head_words[0]};

  // Entries
  wire [INDEX_W-1:0] que_tail_index_now = que_tail[INDEX_W-1:0];

  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_write
      wire que_push_here = ing_push & (que_tail_index_now == entry);
      wire que_release_here = que_release & (que_head_index_now == entry);
      wire [OUT-1:0] que_done_here;
      wire [OUT-1:0] que_poison_out;
      wire que_poison_here;
      wire [ENTRY_W-1:0] que_old = que_entry_q[entry];
      reg [ENTRY_W-1:0] que_new;

      for (out = 0; out < OUT; out = out + 1) begin : g_out
        wire [INDEX_W-1:0] que_done_at = out_done_index[out*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] que_poison_at = out_poison_index[out*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] que_send_at = que_send[out*QPTR_W+:INDEX_W];
        assign que_done_here[out] = (out_done[out] & (que_done_at == entry)) |
            (que_sweep[out] & (que_send_at == entry));
        assign que_poison_out[out] = out_poison_set[out] & (que_poison_at == entry);
      end

      assign que_poison_here = que_valid[entry] &
          ((|que_poison_out) | (wlk_poison_set & (wlk_poison_index == entry)));
      assign que_poison_rise[entry] = que_poison_here & ~que_poisoned[entry];

      // An output that is closed or not a destination is done at the write
      always @(*) begin
        que_new = que_old;
        if (que_push_here) begin
          que_new = {
            1'b1,
            que_start_ptr[AW-1:0],
            ing_push_length,
            ing_push_dest,
            1'b0,
            ~ing_push_dest | out_closed
          };
        end else if (que_release_here) begin
          que_new[VALID_BIT] = 1'b0;
        end else begin
          que_new[DONE_LSB+:OUT] = que_old[DONE_LSB+:OUT] | que_done_here;
          que_new[POISON_BIT]    = que_old[POISON_BIT] | que_poison_here;
        end
      end

      mlg_tmr_reg #(
          .WIDTH      (ENTRY_W),
          .RESET_VALUE({ENTRY_W{1'b0}})
      ) u_entry (
          .clk        (clk),
          .rst_n      (rst_n),
          .tmr_wr_en  (1'b1),
          .tmr_wr_data(que_new),
          .tmr_q      (que_entry_q[entry]),
          .tmr_fix    (que_fix[FIX_ENTRY0+entry])
      );
    end
  endgenerate

  // Room for one more packet of MAX_WORDS. The limits depend only on the
  // configuration and are registered, so the compare after the pointer vote
  // stays short.
  wire [LEN_W-1:0] que_half_max = (cfg_max_words + 1'b1) >> 1;
  wire [LIMIT_W-1:0] que_need_one = {{(LIMIT_W - LEN_W) {1'b0}}, que_half_max};
  wire [LIMIT_W-1:0] que_need_two = que_need_one << 1;
  wire [LIMIT_W-1:0] que_need_three = que_need_two + que_need_one;
  reg [LIMIT_W-1:0] que_limit_r[0:2];
  reg [LIMIT_W-1:0] que_limit;
  reg que_room_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_limit_r[0] <= {LIMIT_W{1'b1}};
      que_limit_r[1] <= {LIMIT_W{1'b1}};
      que_limit_r[2] <= {LIMIT_W{1'b1}};
    end else begin
      que_limit_r[0] <= RING_WORDS - que_need_one;
      que_limit_r[1] <= RING_WORDS - que_need_two;
      que_limit_r[2] <= RING_WORDS - que_need_three;
    end
  end

  always @(*) begin
    case (ing_reserved)
      2'd0: que_limit = que_limit_r[0];
      2'd1: que_limit = que_limit_r[1];
      default: que_limit = que_limit_r[2];
    endcase
  end

  // A negative limit has its top bit set and fails the compare below
  wire [QPTR_W-1:0] que_valid_count = que_tail - que_head;
  wire [COUNT_W:0] que_held = {1'b0, que_valid_count} + {{(COUNT_W - 1) {1'b0}}, ing_reserved};
  wire [LIMIT_W-1:0] que_committed = {1'b0, que_start_ptr - que_release_ptr};
  wire que_room_now = (que_held < DEPTH) & ~que_limit[LIMIT_W-1] & (que_committed <= que_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_room_r <= 1'b0;
    end else begin
      que_room_r <= que_room_now;
    end
  end

  assign que_room = que_room_r;

  // Counter pulses
  wire [1:0] que_uncorrectable_now;
  wire [4:0] que_fix_count;
  reg [OUT-1:0] que_flushed_r;
  reg [OUT-1:0] que_flushed_write_r;
  reg [1:0] que_uncorrectable_r;
  reg [FIX_W-1:0] que_tmr_fixes_r;

  mlg_popcount #(
      .WIDTH  (DEPTH),
      .COUNT_W(2)
  ) u_poison_count (
      .pop_bits (que_poison_rise),
      .pop_count(que_uncorrectable_now)
  );

  mlg_popcount #(
      .WIDTH  (FIXES),
      .COUNT_W(5)
  ) u_fix_count (
      .pop_bits (que_fix),
      .pop_count(que_fix_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_flushed_r       <= {OUT{1'b0}};
      que_flushed_write_r <= {OUT{1'b0}};
      que_uncorrectable_r <= 2'd0;
      que_tmr_fixes_r     <= {FIX_W{1'b0}};
    end else begin
      que_flushed_r       <= que_flushed_now;
      que_flushed_write_r <= {OUT{ing_push}} & ing_push_dest & out_closed;
      que_uncorrectable_r <= que_uncorrectable_now;
      que_tmr_fixes_r     <= {{(FIX_W - 5) {1'b0}}, que_fix_count};
    end
  end

  assign que_flushed = que_flushed_r;
  assign que_flushed_write = que_flushed_write_r;
  assign que_uncorrectable = que_uncorrectable_r;
  assign que_tmr_fixes = que_tmr_fixes_r;

  // Walk view and status
  assign que_entry_valid = que_valid;
  assign que_entry_start = que_start;
  assign que_entry_length = que_length;
  assign que_entry_poisoned = que_poisoned;
  assign que_release_index = que_head_index_now;
  assign que_empty = (que_valid_count == {QPTR_W{1'b0}}) & (ing_reserved == {RESERVED_W{1'b0}});

endmodule
