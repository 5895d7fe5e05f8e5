// Option choice of a block, in the cycle after its costs complete. The lower
// option code wins on equal bits, which is the specified tie order because
// the code is the option ID's first four bits. Candidates are taken in groups
// of four, where each one is compared with all the others at once, and the
// four group winners again the same way, so only two compares lie in series.
// The winner of a block with a nonzero value is held in a TMR register.
module mlg_cmp_select (
    clk,
    rst_n,
    cst_split_costs,
    cst_done,
    cst_se_cost,
    cst_zero,
    sel_option,
    sel_tmr_fix
);

  `include "mlg_cmp_params.vh"

  localparam COST_W = CMP_OPTION_COST_W;
  localparam SPLIT_OPTIONS = CMP_K_MAX + 1;
  localparam CANDIDATES = SPLIT_OPTIONS + 2;
  localparam GROUP_W = 4;
  localparam GROUPS = 4;
  localparam SLOTS = GROUPS * GROUP_W;
  localparam [COST_W-1:0] NO_COMP_COST = CMP_NO_COMP_BITS;
  localparam [COST_W-1:0] UNUSED_COST = {COST_W{1'b1}};
  localparam [CMP_ID_W-1:0] SE_CODE = 4'b0000;

  input wire clk;
  input wire rst_n;
  input wire [SPLIT_OPTIONS * COST_W-1:0] cst_split_costs;
  input wire cst_done;
  input wire [COST_W-1:0] cst_se_cost;
  input wire cst_zero;
  output wire [CMP_ID_W-1:0] sel_option;
  output wire sel_tmr_fix;

  // First of four with the lowest cost, one-hot
  function [GROUP_W-1:0] first_lowest;
    input [GROUP_W*COST_W-1:0] costs;
    integer mine;
    integer other;
    reg [COST_W-1:0] own;
    reg [COST_W-1:0] rival;
    begin
      first_lowest = {GROUP_W{1'b1}};
      for (mine = 0; mine < GROUP_W; mine = mine + 1) begin
        own = costs[mine*COST_W+:COST_W];
        for (other = 0; other < GROUP_W; other = other + 1) begin
          rival = costs[other*COST_W+:COST_W];
          if ((other < mine && own >= rival) || (other > mine && own > rival)) begin
            first_lowest[mine] = 1'b0;
          end
        end
      end
    end
  endfunction

  // Candidates in code order: second extension, fundamental sequence, k = 1
  // to 10, no compression. The unused slots behind them cost the most and
  // lose every tie, so they never win.
  wire [  COST_W-1:0] sel_cost[0:SLOTS-1];
  wire [CMP_ID_W-1:0] sel_code[0:SLOTS-1];

  assign sel_cost[0] = cst_se_cost;
  assign sel_code[0] = SE_CODE;

  genvar slot;
  generate
    for (slot = 1; slot <= SPLIT_OPTIONS; slot = slot + 1) begin : g_split
      localparam [CMP_ID_W-1:0] CODE = CMP_ID_FS + slot - 1;
      assign sel_cost[slot] = cst_split_costs[(slot-1)*COST_W+:COST_W];
      assign sel_code[slot] = CODE;
    end
    for (slot = CANDIDATES; slot < SLOTS; slot = slot + 1) begin : g_unused
      assign sel_cost[slot] = UNUSED_COST;
      assign sel_code[slot] = CMP_ID_NO_COMP;
    end
  endgenerate

  assign sel_cost[CANDIDATES-1] = NO_COMP_COST;
  assign sel_code[CANDIDATES-1] = CMP_ID_NO_COMP;

  // Group winners
  wire [GROUPS*COST_W-1:0] sel_group_costs;
  wire [CMP_ID_W-1:0] sel_group_code[0:GROUPS-1];

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GROUP_W*COST_W-1:0] costs;
      wire [GROUP_W-1:0] wins;
      reg [COST_W-1:0] cost;
      reg [CMP_ID_W-1:0] code;
      integer member;

      for (slot = 0; slot < GROUP_W; slot = slot + 1) begin : g_member
        assign costs[slot*COST_W+:COST_W] = sel_cost[group*GROUP_W+slot];
      end

      assign wins = first_lowest(costs);

      always @(*) begin
        cost = {COST_W{1'b0}};
        code = {CMP_ID_W{1'b0}};
        for (member = 0; member < GROUP_W; member = member + 1) begin
          cost = cost | ({COST_W{wins[member]}} & sel_cost[group*GROUP_W+member]);
          code = code | ({CMP_ID_W{wins[member]}} & sel_code[group*GROUP_W+member]);
        end
      end

      assign sel_group_costs[group*COST_W+:COST_W] = cost;
      assign sel_group_code[group] = code;
    end
  endgenerate

  // Final choice among the groups
  wire [GROUPS-1:0] sel_group_wins = first_lowest(sel_group_costs);
  reg [CMP_ID_W-1:0] sel_best;
  integer winner;

  always @(*) begin
    sel_best = {CMP_ID_W{1'b0}};
    for (winner = 0; winner < GROUPS; winner = winner + 1) begin
      sel_best = sel_best | ({CMP_ID_W{sel_group_wins[winner]}} & sel_group_code[winner]);
    end
  end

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
