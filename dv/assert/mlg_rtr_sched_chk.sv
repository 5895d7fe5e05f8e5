// Assertions for the router's deficit round robin scheduler

module mlg_rtr_sched_chk #(
    parameter RTR_INPUTS = 4,
    parameter RTR_RING_ADDR_W = 9
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [      RTR_INPUTS-1:0] sch_take,
    input logic [      RTR_INPUTS-1:0] sch_head_valid_s1,
    input logic                        out_closed,
    input logic                        out_next_take,
    input logic                        sch_choice_valid,
    input logic [                 1:0] sch_settle,
    input logic [                 1:0] sch_turn_q,
    input logic                        sch_turn_active,
    input logic                        sch_turn_end,
    input logic                        sch_turn_waiting,
    input logic                        sch_turn_shown,
    input logic [   RTR_INPUTS*13-1:0] sch_deficit_q,
    input logic [   RTR_INPUTS*12-1:0] cfg_quantum,
    input logic                        sch_continue,
    input logic [RTR_RING_ADDR_W+15:0] sch_choice_fields,
    input logic                        sch_next_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int MAX_WORDS_CAP = 256;

  // Quantum given at the start of the running turn
  logic [11:0] turn_quantum;
  logic [12:0] turn_deficit;
  assign turn_deficit = sch_deficit_q[13*sch_turn_q+:13];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_quantum <= 12'd0;
    end else if (|sch_take && !sch_continue) begin
      for (int i = 0; i < RTR_INPUTS; i++) begin
        if (sch_take[i]) turn_quantum <= cfg_quantum[12*i+:12];
      end
    end
  end

  // Takes
  a_one_take :
  assert property ($onehot0(sch_take));
  a_no_take_closed :
  assert property (|sch_take |-> !out_closed);
  a_take_from_head :
  assert property (|(sch_take & ~sch_head_valid_s1) == 1'b0);
  a_take_into_empty :
  assert property (|sch_take |-> !sch_choice_valid);
  a_take_settled :
  assert property (|sch_take |-> sch_settle == 2'd0);

  // The choice waits unchanged until the output takes it
  a_choice_held :
  assert property (sch_choice_valid && !out_next_take |=> sch_choice_valid && $stable(
      sch_choice_fields
  ));
  a_choice_taken_once :
  assert property (out_next_take |-> sch_next_valid);

  // Deficits: the running turn never holds more than its quantum and what
  // was kept, and what is kept is less than the head that ended the turn
  a_deficit_bound :
  assert property (sch_turn_active |-> 32'(turn_deficit) <= 32'(turn_quantum) + MAX_WORDS_CAP - 1);
  a_end_on_head :
  assert property (sch_turn_end && sch_turn_waiting |-> sch_turn_shown);
  generate
    for (genvar i = 0; i < RTR_INPUTS; i++) begin : g_kept
      a_kept_below_cap :
      assert property (!(sch_turn_active && sch_turn_q == i) |->
                       32'(sch_deficit_q[13*i+:13]) < MAX_WORDS_CAP);
    end
  endgenerate
  a_turn_in_range :
  assert property (int'(sch_turn_q) < RTR_INPUTS);

endmodule

bind mlg_rtr_sched mlg_rtr_sched_chk #(
    .RTR_INPUTS     (RTR_INPUTS),
    .RTR_RING_ADDR_W(RTR_RING_ADDR_W)
) u_sched_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_take         (sch_take),
    .sch_head_valid_s1(sch_head_valid_s1),
    .out_closed       (out_closed),
    .out_next_take    (out_next_take),
    .sch_choice_valid (sch_choice_valid),
    .sch_settle       (sch_settle_r),
    .sch_turn_q       (sch_turn_q),
    .sch_turn_active  (sch_turn_active),
    .sch_turn_end     (sch_turn_end),
    .sch_turn_waiting (sch_turn_waiting),
    .sch_turn_shown   (sch_turn_shown),
    .sch_deficit_q    (sch_deficit_q),
    .cfg_quantum      (cfg_quantum),
    .sch_continue     (sch_continue),
    .sch_choice_fields(sch_choice_q[CHOICE_W-2:0]),
    .sch_next_valid   (sch_next_valid)
);
