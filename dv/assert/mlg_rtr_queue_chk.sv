// Assertions for the router's packet queue

module mlg_rtr_queue_chk #(
    parameter int OUT = 2,
    parameter int AW = 9,
    parameter int LEN_W = 9
) (
    input logic                clk,
    input logic                rst_n,
    input logic [   LEN_W-1:0] cfg_max_words,
    input logic                ing_push,
    input logic                ing_wr_en,
    input logic [        AW:0] que_wr_ptr,
    input logic [        AW:0] que_start_ptr,
    input logic [        AW:0] que_release_ptr,
    input logic [         4:0] que_tail,
    input logic [         4:0] que_head,
    input logic [   OUT*5-1:0] que_send,
    input logic [         1:0] ing_reserved,
    input logic [        15:0] que_valid,
    input logic [  16*OUT-1:0] que_done,
    input logic [16*LEN_W-1:0] que_length,
    input logic                que_release,
    input logic [     OUT-1:0] que_advance,
    input logic [     OUT-1:0] que_head_valid,
    input logic [     OUT-1:0] que_head_pending,
    input logic [     OUT-1:0] sch_take,
    input logic [     OUT-1:0] out_closed,
    input logic [         1:0] que_uncorrectable,
    input logic                que_room
);

  localparam int DEPTH = 16;
  localparam int RING_WORDS = 1 << AW;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [ 4:0] valid_count;
  logic [AW:0] committed;
  logic [AW:0] written;
  logic [AW:0] half_max;
  logic [ 3:0] head_index;
  logic [ 3:0] tail_index;
  assign valid_count = que_tail - que_head;
  assign committed = que_start_ptr - que_release_ptr;
  assign written = que_wr_ptr - que_start_ptr;
  assign half_max = (AW + 1)'((cfg_max_words + 1) >> 1);
  assign head_index = que_head[3:0];
  assign tail_index = que_tail[3:0];

  // Ring words of the entry at the release index
  logic [LEN_W-1:0] head_length;
  logic [AW:0] head_pairs;
  assign head_length = que_length[head_index*LEN_W+:LEN_W];
  assign head_pairs  = (AW + 1)'((head_length + 1) >> 1);

  // Places: valid and reserved entries never exceed the queue
  a_places :
  assert property (6'(valid_count) + 6'(ing_reserved) <= 6'(DEPTH));
  a_room_entry :
  assert property (que_room |-> $past(6'(valid_count) + 6'(ing_reserved)) < 6'(DEPTH));

  // Ring: the open packet stays inside its reservation and never reaches
  // the words of a valid entry
  a_ring_held :
  assert property (32'(committed) + 32'(written) <= RING_WORDS);
  a_packet_words :
  assert property (written <= half_max);
  a_write_free_word :
  assert property (ing_wr_en |-> 32'(committed) + 32'(written) < RING_WORDS);

  // Entries are written at the tail, in order, into a free place
  a_push_free :
  assert property (ing_push |-> !que_valid[tail_index] && valid_count < 5'(DEPTH));
  a_tail_moves :
  assert property (ing_push |=> que_tail == $past(que_tail) + 5'd1);
  a_valid_span :
  assert property (valid_count == 5'($countones(que_valid)));

  // Release of the oldest entry with every done bit set
  a_release_done :
  assert property (que_release |-> que_valid[head_index] && valid_count != 0 &&
                   &que_done[head_index*OUT+:OUT]);
  a_release_words :
  assert property (que_release |=> que_release_ptr == $past(que_release_ptr) + $past(head_pairs));

  // Send pointers stay between the release index and the tail
  generate
    for (genvar o = 0; o < OUT; o++) begin : g_out
      logic [4:0] ahead;
      assign ahead = que_send[o*5+:5] - que_head;
      a_send_before_tail :
      assert property (ahead <= valid_count);
      a_take_head :
      assert property (sch_take[o] && !out_closed[o] |-> que_head_valid[o] && que_advance[o]);
      c_sweep :
      cover property (out_closed[o] && que_advance[o]);

      // A head is a pending packet, and a pointer with nothing ahead has none
      a_head_pending :
      assert property (que_head_valid[o] |-> que_head_pending[o]);
      a_pending_ahead :
      assert property (que_head_pending[o] |-> que_send[o*5+:5] != que_tail);
      c_pending_passing :
      cover property (que_head_pending[o] && !que_head_valid[o] && que_advance[o]);
    end
  endgenerate

  // Counts
  a_uncorrectable_bound :
  assert property (que_uncorrectable <= 2'(OUT + 1));
  a_known :
  assert property (!$isunknown({que_room, que_release, que_head_valid, ing_push, ing_reserved}));

  c_full :
  cover property (valid_count == 5'(DEPTH));

endmodule

bind mlg_rtr_queue mlg_rtr_queue_chk #(
    .OUT  (RTR_OUTPUTS),
    .AW   (RTR_RING_ADDR_W),
    .LEN_W(RTR_LENGTH_W)
) u_queue_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_max_words    (cfg_max_words),
    .ing_push         (ing_push),
    .ing_wr_en        (ing_wr_en),
    .que_wr_ptr       (que_wr_ptr),
    .que_start_ptr    (que_start_ptr),
    .que_release_ptr  (que_release_ptr),
    .que_tail         (que_tail),
    .que_head         (que_head),
    .que_send         (que_send),
    .ing_reserved     (ing_reserved),
    .que_valid        (que_valid),
    .que_done         (que_done),
    .que_length       (que_length),
    .que_release      (que_release),
    .que_advance      (que_advance),
    .que_head_valid   (que_head_valid),
    .que_head_pending (que_head_pending),
    .sch_take         (sch_take),
    .out_closed       (out_closed),
    .que_uncorrectable(que_uncorrectable),
    .que_room         (que_room)
);
