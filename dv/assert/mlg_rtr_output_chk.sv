// Assertions for a router output: its stream, ring reads, buffer and packets

module mlg_rtr_output_chk #(
    parameter RTR_INPUTS   = 4,
    parameter OUTPUT_INDEX = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  slot_phase,
    input logic [RTR_INPUTS-1:0] out_rd_en,
    input logic [          31:0] rout_tdata,
    input logic [           1:0] rout_tuser,
    input logic                  rout_tlast,
    input logic                  rout_tvalid,
    input logic                  rout_tready,
    input logic                  out_closed,
    input logic                  out_flushing,
    input logic                  out_start,
    input logic                  out_next_take,
    input logic                  out_abandon_choice,
    input logic                  out_pop_front,
    input logic                  out_front_valid,
    input logic                  out_back_valid,
    input logic                  out_third_valid,
    input logic [           2:0] out_buffer_count,
    input logic                  out_room,
    input logic                  out_push,
    input logic                  out_pop,
    input logic                  out_s1_valid,
    input logic                  out_s2_valid,
    input logic [RTR_INPUTS-1:0] out_done,
    input logic [RTR_INPUTS-1:0] out_fix_en,
    input logic [RTR_INPUTS-1:0] out_poison_set
);

  localparam int BUFFER_DEPTH = 4;

  wire [2:0] out_in_flight = out_buffer_count + 3'(out_s1_valid) + 3'(out_s2_valid);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The first edge still sees the random start state, because an
  // asynchronous reset that is already low at time zero has no edge.
  bit chk_started = 1'b0;
  always @(posedge clk) chk_started <= 1'b1;

  // Inside a packet at the port: its first word accepted, its last not yet,
  // and no flush since
  logic in_packet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (out_flushing) begin
      in_packet <= 1'b0;
    end else if (rout_tvalid && rout_tready && rout_tlast) begin
      in_packet <= 1'b0;
    end else if (rout_tvalid && rout_tready) begin
      in_packet <= 1'b1;
    end
  end

  // Stream
  a_tvalid_held :
  assert property (rout_tvalid && !rout_tready |=> rout_tvalid && $stable(
      rout_tdata
  ) && $stable(
      rout_tuser
  ) && $stable(
      rout_tlast
  ));
  a_no_gap_in_packet :
  assert property (in_packet && !out_flushing |-> rout_tvalid);
  a_start_outside_packet :
  assert property (rout_tvalid && !in_packet && !out_flushing |-> rout_tuser[0]);
  a_no_start_inside_packet :
  assert property (in_packet && rout_tvalid |-> !rout_tuser[0]);
  a_poison_on_last :
  assert property (rout_tvalid && rout_tuser[1] |-> rout_tlast);
  a_no_valid_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) chk_started && !rst_n |-> !rout_tvalid);

  // Ring reads: one ring at a time, only in the own slot phase
  a_one_ring :
  assert property ($onehot0(out_rd_en));
  a_own_phase :
  assert property (|out_rd_en |-> slot_phase == OUTPUT_INDEX[0]);

  // Buffer: every read in flight has a place, none is lost or invented
  a_buffer_bound :
  assert property (out_in_flight <= BUFFER_DEPTH);
  a_buffer_no_overflow :
  assert property (out_push |-> out_buffer_count < BUFFER_DEPTH || out_pop);
  a_buffer_no_underflow :
  assert property (out_pop |-> out_buffer_count != 0);
  a_room :
  assert property (out_room == (out_in_flight < BUFFER_DEPTH));

  // Packets: at most three open, no start while closed, and every packet
  // taken is either sent whole or abandoned, with one done bit each
  a_no_start_closed :
  assert property (out_start |-> !out_closed);
  a_flush_closes :
  assert property (out_flushing |-> out_closed);
  a_back_behind_front :
  assert property (out_back_valid |-> out_front_valid);
  a_third_behind_back :
  assert property (out_third_valid |-> out_back_valid);
  a_one_done :
  assert property ($onehot0(out_done));
  a_done_follows :
  assert property (out_pop_front || out_abandon_choice |=> $onehot(out_done));
  a_no_stray_done :
  assert property (!(out_pop_front || out_abandon_choice) |=> out_done == '0);
  a_one_release :
  assert property (int'(out_pop_front) + int'(out_abandon_choice) <= 1);

  // A flush hands back every open packet, also one whose last word is held
  // at the port, and keeps the output closed until the held word is accepted
  a_flush_hands_back :
  assert property (out_flushing && out_front_valid |-> out_pop_front);
  a_flush_empties :
  assert property ($rose(out_flushing) |-> ##[0:3] !out_front_valid);
  a_closed_until_accepted :
  assert property (out_flushing && rout_tvalid && !rout_tready |=> out_flushing);
  a_take_is_start_or_abandon :
  assert property (out_next_take |-> out_start != out_abandon_choice);
  a_one_report :
  assert property ($onehot0(out_fix_en) && $onehot0(out_poison_set));

  // Open packets: starts less releases
  int open_packets;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_packets <= 0;
    end else begin
      open_packets <= open_packets + int'(out_start) - int'(out_pop_front);
    end
  end

  a_open_packets :
  assert property (open_packets == int'(out_front_valid) + int'(out_back_valid) +
      int'(out_third_valid));

endmodule

bind mlg_rtr_output mlg_rtr_output_chk #(
    .RTR_INPUTS  (RTR_INPUTS),
    .OUTPUT_INDEX(OUTPUT_INDEX)
) u_output_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .slot_phase        (slot_phase),
    .out_rd_en         (out_rd_en),
    .rout_tdata        (rout_tdata),
    .rout_tuser        (rout_tuser),
    .rout_tlast        (rout_tlast),
    .rout_tvalid       (rout_tvalid),
    .rout_tready       (rout_tready),
    .out_closed        (out_closed),
    .out_flushing      (out_flushing_q),
    .out_start         (out_start),
    .out_next_take     (out_next_take),
    .out_abandon_choice(out_abandon_choice),
    .out_pop_front     (out_pop_front),
    .out_front_valid   (out_front_valid),
    .out_back_valid    (out_back_valid),
    .out_third_valid   (out_third_valid),
    .out_buffer_count  (out_buffer_count),
    .out_room          (out_room),
    .out_push          (out_push),
    .out_pop           (out_pop),
    .out_s1_valid      (out_s1_valid_r),
    .out_s2_valid      (out_s2_valid_r),
    .out_done          (out_done),
    .out_fix_en        (out_fix_en),
    .out_poison_set    (out_poison_set)
);
