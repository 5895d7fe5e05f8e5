// Option choice of a block, in the cycle after its costs complete. A tree of
// compares keeps the lower option code on equal bits, which is the specified
// tie order because the code is the option ID's first four bits. The winner
// of a block with a nonzero value is held in a TMR register.
module mlg_cmp_select (
    input  wire        clk,
    input  wire        rst_n,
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
  localparam CANDIDATES = SPLIT_OPTIONS + 2;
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

  // Candidates in code order: second extension, fundamental sequence, k = 1 to 10, no compression
  wire [COST_W+CMP_ID_W-1:0] sel_candidate[0:CANDIDATES-1];

  assign sel_candidate[0] = {cst_se_cost, SE_CODE};

  genvar split;
  generate
    for (split = 0; split < SPLIT_OPTIONS; split = split + 1) begin : g_candidate
      localparam [CMP_ID_W-1:0] CODE = CMP_ID_FS + split;
      assign sel_candidate[split+1] = {cst_split_costs[split*COST_W+:COST_W], CODE};
    end
  endgenerate

  assign sel_candidate[CANDIDATES-1] = {NO_COMP_COST, CMP_ID_NO_COMP};

  // Tree of four levels
  wire [COST_W+CMP_ID_W-1:0] sel_level1[0:6];
  wire [COST_W+CMP_ID_W-1:0] sel_level2[0:3];
  wire [COST_W+CMP_ID_W-1:0] sel_level3[0:1];

  generate
    for (split = 0; split < 6; split = split + 1) begin : g_level1
      assign sel_level1[split] = pick(sel_candidate[2*split], sel_candidate[2*split+1]);
    end
    for (split = 0; split < 3; split = split + 1) begin : g_level2
      assign sel_level2[split] = pick(sel_level1[2*split], sel_level1[2*split+1]);
    end
  endgenerate

  assign sel_level1[6] = sel_candidate[CANDIDATES-1];
  assign sel_level2[3] = sel_level1[6];
  assign sel_level3[0] = pick(sel_level2[0], sel_level2[1]);
  assign sel_level3[1] = pick(sel_level2[2], sel_level2[3]);

  wire [CMP_ID_W-1:0] sel_best = (sel_level3[0][COST_W+CMP_ID_W-1:CMP_ID_W] <=
      sel_level3[1][COST_W+CMP_ID_W-1:CMP_ID_W]) ? sel_level3[0][CMP_ID_W-1:0] : sel_level3[1][CMP_ID_W-1:0];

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
