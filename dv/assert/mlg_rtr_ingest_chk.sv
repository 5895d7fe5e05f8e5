// Assertions for the router's packet input

module mlg_rtr_ingest_chk #(
    parameter int OUT = 2,
    parameter int LEN_W = 9,
    parameter int DROP_KINDS = 10
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rin_tvalid,
    input logic                  rin_tready,
    input logic                  rin_tuser,
    input logic                  rin_tlast,
    input logic                  cfg_enable,
    input logic [     LEN_W-1:0] cfg_max_words,
    input logic                  que_room,
    input logic                  ing_hold_q,
    input logic                  ing_in_packet,
    input logic                  ing_last_s1,
    input logic                  ing_enable_s1,
    input logic                  ing_held_end_s2,
    input logic [           1:0] ing_reserved,
    input logic                  ing_push,
    input logic [     LEN_W-1:0] ing_push_length,
    input logic [       OUT-1:0] ing_push_dest,
    input logic                  ing_rewind,
    input logic                  ing_wr_en,
    input logic [DROP_KINDS-1:0] ing_drop
);

  localparam int CUT = 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A start flag that finds no reservation to take over opens a new one
  logic opens;
  assign opens = rin_tvalid && rin_tready && cfg_enable && rin_tuser && !rin_tlast && !ing_hold_q;

  // Admission: ready never falls inside a packet, and a new reservation
  // needs room. The disable is checked from the sampled reset, because a
  // release from the synchronizer's flip-flop ends the disable iff at the
  // very edge whose sampled ready is still the one of the reset.
  a_ready_while_held :
  assert property (cfg_enable && ing_hold_q |-> rin_tready);
  a_ready_when_disabled :
  assert property (rst_n && !cfg_enable |-> rin_tready);
  a_held_in_packet :
  assert property (ing_in_packet && !ing_last_s1 && ing_enable_s1 && cfg_enable |-> ing_hold_q);
  a_reserve_with_room :
  assert property (opens |-> que_room);
  a_reserved_bound :
  assert property (ing_reserved <= 2'd2);

  // Port A: at most two ring writes in any three cycles
  a_write_budget :
  assert property (ing_wr_en && $past(ing_wr_en) |-> !$past(ing_wr_en, 2));

  // Packet ends
  a_push_length :
  assert property (ing_push |-> ing_push_length >= 2 && ing_push_length <= cfg_max_words);
  a_push_routed :
  assert property (ing_push |-> ing_push_dest != '0);
  a_push_or_drop :
  assert property (!(ing_push && ing_rewind));
  a_push_reserved :
  assert property (ing_push |-> ing_held_end_s2);
  a_one_drop :
  assert property ($countones(ing_drop) <= 1 || ($countones(ing_drop) == 2 && ing_drop[CUT]));
  a_known :
  assert property (!$isunknown({rin_tready, ing_reserved, ing_push, ing_wr_en, ing_drop}));

  c_reserve :
  cover property (opens);
  c_takeover :
  cover property (ing_hold_q && rin_tvalid && rin_tready && rin_tuser && !que_room);
  c_two_reserved :
  cover property (ing_reserved == 2'd2);

endmodule

bind mlg_rtr_ingest mlg_rtr_ingest_chk #(
    .OUT       (RTR_OUTPUTS),
    .LEN_W     (RTR_LENGTH_W),
    .DROP_KINDS(RTR_DROP_KINDS)
) u_ingest_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rin_tvalid     (rin_tvalid),
    .rin_tready     (rin_tready),
    .rin_tuser      (rin_tuser),
    .rin_tlast      (rin_tlast),
    .cfg_enable     (cfg_enable),
    .cfg_max_words  (cfg_max_words),
    .que_room       (que_room),
    .ing_hold_q     (ing_hold_q),
    .ing_in_packet  (ing_state_q == ST_PACKET),
    .ing_last_s1    (ing_last_s1),
    .ing_enable_s1  (ing_enable_s1),
    .ing_held_end_s2(ing_held_end_s2),
    .ing_reserved   (ing_reserved),
    .ing_push       (ing_push),
    .ing_push_length(ing_push_length),
    .ing_push_dest  (ing_push_dest),
    .ing_rewind     (ing_rewind),
    .ing_wr_en      (ing_wr_en),
    .ing_drop       (ing_drop)
);
