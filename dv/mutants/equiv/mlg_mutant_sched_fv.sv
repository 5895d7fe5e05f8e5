// A scheduler mutant beside the scheduler it was taken from
module mlg_mutant_sched_fv #(
    parameter int RTR_INPUTS = 2,
    parameter int RTR_RING_ADDR_W = 8
) (
    clk,
    rst_n,
    que_head_valid,
    que_head_index,
    que_head_start,
    que_head_length,
    que_head_poisoned,
    que_head_pending,
    cfg_quantum,
    out_closed,
    out_next_take
);

  `include "mlg_rtr_params.vh"

  localparam int IN = RTR_INPUTS;
  localparam int AW = RTR_RING_ADDR_W;
  localparam int INDEX_W = RTR_QUEUE_INDEX_W;
  localparam int LEN_W = RTR_LENGTH_W;

  input logic clk;
  input logic rst_n;
  input logic [IN-1:0] que_head_valid;
  input logic [IN*INDEX_W-1:0] que_head_index;
  input logic [IN*AW-1:0] que_head_start;
  input logic [IN*LEN_W-1:0] que_head_length;
  input logic [IN-1:0] que_head_poisoned;
  input logic [IN-1:0] que_head_pending;
  input logic [IN*RTR_QUANTUM_W-1:0] cfg_quantum;
  input logic out_closed;
  input logic out_next_take;

  typedef struct packed {
    logic [IN-1:0]                take;
    logic                         next_valid;
    logic [RTR_INPUT_INDEX_W-1:0] next_input;
    logic [INDEX_W-1:0]           next_index;
    logic [AW-1:0]                next_start;
    logic [LEN_W-1:0]             next_length;
    logic                         next_poisoned;
    logic [7:0]                   tmr_fixes;
  } ports_t;

  ports_t gold;
  ports_t mutant;

  mlg_rtr_sched #(
      .RTR_INPUTS     (IN),
      .RTR_RING_ADDR_W(AW)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .que_head_valid   (que_head_valid),
      .que_head_index   (que_head_index),
      .que_head_start   (que_head_start),
      .que_head_length  (que_head_length),
      .que_head_poisoned(que_head_poisoned),
      .que_head_pending (que_head_pending),
      .cfg_quantum      (cfg_quantum),
      .out_closed       (out_closed),
      .out_next_take    (out_next_take),
      .sch_take         (gold.take),
      .sch_next_valid   (gold.next_valid),
      .sch_next_input   (gold.next_input),
      .sch_next_index   (gold.next_index),
      .sch_next_start   (gold.next_start),
      .sch_next_length  (gold.next_length),
      .sch_next_poisoned(gold.next_poisoned),
      .sch_tmr_fixes    (gold.tmr_fixes)
  );

  mlg_rtr_sched_mutant #(
      .RTR_INPUTS     (IN),
      .RTR_RING_ADDR_W(AW)
  ) u_mutant (
      .clk              (clk),
      .rst_n            (rst_n),
      .que_head_valid   (que_head_valid),
      .que_head_index   (que_head_index),
      .que_head_start   (que_head_start),
      .que_head_length  (que_head_length),
      .que_head_poisoned(que_head_poisoned),
      .que_head_pending (que_head_pending),
      .cfg_quantum      (cfg_quantum),
      .out_closed       (out_closed),
      .out_next_take    (out_next_take),
      .sch_take         (mutant.take),
      .sch_next_valid   (mutant.next_valid),
      .sch_next_input   (mutant.next_input),
      .sch_next_index   (mutant.next_index),
      .sch_next_start   (mutant.next_start),
      .sch_next_length  (mutant.next_length),
      .sch_next_poisoned(mutant.next_poisoned),
      .sch_tmr_fixes    (mutant.tmr_fixes)
  );

  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb if (fv_first) assume (!rst_n);

  // Choice fields only while the choice is valid
  always_comb begin
    if (!fv_first) begin
      assert (gold.take == mutant.take);
      assert (gold.next_valid == mutant.next_valid);
      assert (gold.tmr_fixes == mutant.tmr_fixes);
      if (gold.next_valid) begin
        assert (gold.next_input == mutant.next_input);
        assert (gold.next_index == mutant.next_index);
        assert (gold.next_start == mutant.next_start);
        assert (gold.next_length == mutant.next_length);
        assert (gold.next_poisoned == mutant.next_poisoned);
      end
    end
  end

  // A choice of the last input, and a second packet in one turn, are reached
  always_comb begin
    cover (gold.next_valid && gold.next_input == RTR_INPUT_INDEX_W'(IN - 1));
    cover (gold.take[IN-1] && u_gold.sch_continue);
  end

endmodule
