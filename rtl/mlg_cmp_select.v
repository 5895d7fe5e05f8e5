// Option choice of a block. The twelve split, fundamental sequence and no
// compression costs are reduced to three in the cycle after the split sums
// complete, and those three meet the second extension cost one cycle later.
// Every compare keeps the lower option code on equal bits, which is the
// specified tie order because the code is the option ID's first four bits.
// The winner of a block with a nonzero value is held in a TMR register.
module mlg_cmp_select (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cst_split_done,
    input  wire [98:0] cst_split_costs,
    input  wire        cst_done,
    input  wire [ 8:0] cst_se_cost,
    input  wire        cst_zero,
    output wire [ 3:0] sel_option,
    output wire        sel_tmr_fix
);

  `include "mlg_cmp_params.vh"

  localparam COST_W = 9;
  localparam SPLIT_OPTIONS = CMP_K_MAX + 1;
  localparam CANDIDATES = SPLIT_OPTIONS + 1;
  localparam [COST_W-1:0] NO_COMP_COST = CMP_NO_COMP_BITS;
  localparam [CMP_ID_W-1:0] SE_CODE = 4'b0000;

  // Lower cost wins, the first (lower code) on a tie
  function [COST_W+CMP_ID_W-1:0] pick;
    input [COST_W+CMP_ID_W-1:0] first;
    input [COST_W+CMP_ID_W-1:0] second;
    begin
      pick = (first[COST_W+CMP_ID_W-1:CMP_ID_W] <= second[COST_W+CMP_ID_W-1:CMP_ID_W]) ? first : second;
    end
  endfunction

  // Candidates in code order: fundamental sequence, k = 1 to 10, no compression
  wire [COST_W+CMP_ID_W-1:0] sel_candidate[0:CANDIDATES-1];

  genvar split;
  generate
    for (split = 0; split < SPLIT_OPTIONS; split = split + 1) begin : g_candidate
      localparam [CMP_ID_W-1:0] CODE = CMP_ID_FS + split;
      assign sel_candidate[split] = {cst_split_costs[split*COST_W+:COST_W], CODE};
    end
  endgenerate

  assign sel_candidate[SPLIT_OPTIONS] = {NO_COMP_COST, CMP_ID_NO_COMP};

  // First two levels
  reg [COST_W+CMP_ID_W-1:0] sel_best_s1[0:2];
  integer group;

  always @(posedge clk) begin
    if (cst_split_done) begin
      for (group = 0; group < 3; group = group + 1) begin
        sel_best_s1[group] <= pick(
            pick(
                sel_candidate[4*group], sel_candidate[4*group+1]
            ),
            pick(
                sel_candidate[4*group+2], sel_candidate[4*group+3])
        );
      end
    end
  end

  // Last two levels, second extension first
  wire [COST_W+CMP_ID_W-1:0] sel_se = {cst_se_cost, SE_CODE};
  wire [COST_W+CMP_ID_W-1:0] sel_low = pick(sel_se, sel_best_s1[0]);
  wire [COST_W+CMP_ID_W-1:0] sel_high = pick(sel_best_s1[1], sel_best_s1[2]);
  wire [CMP_ID_W-1:0] sel_best = (sel_low[COST_W+CMP_ID_W-1:CMP_ID_W] <= sel_high[COST_W+CMP_ID_W-1:CMP_ID_W]) ?
      sel_low[CMP_ID_W-1:0] : sel_high[CMP_ID_W-1:0];

  wire sel_option_write = cst_done & ~cst_zero;

  mlg_tmr_reg #(
      .WIDTH      (CMP_ID_W),
      .RESET_VALUE(CMP_ID_NO_COMP)
  ) u_option (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (sel_option_write),
      .tmr_wr_data(sel_best),
      .tmr_q      (sel_option),
      .tmr_fix    (sel_tmr_fix)
  );

endmodule
