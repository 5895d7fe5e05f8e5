// Option costs of a block, accumulated as its mapped values arrive two per
// beat. Each cost is the option's full code length in bits, clipped at 511
// because only costs up to that of no compression can win. All costs and the
// all-zero flag are complete one cycle after the block's last beat.
module mlg_cmp_cost (
    clk,
    rst_n,
    prd_valid,
    prd_delta,
    prd_beat,
    cst_split_costs,
    cst_done,
    cst_se_cost,
    cst_zero
);

  `include "mlg_cmp_params.vh"

  localparam SAT_W = CMP_OPTION_COST_W;
  localparam [SAT_W-1:0] SAT_MAX = {SAT_W{1'b1}};
  localparam SPLIT_OPTIONS = CMP_K_MAX + 1;
  localparam PAIR_SUM_W = CMP_DELTA_W + 1;
  localparam GAMMA_W = 10;
  localparam [SAT_W-1:0] FS_BASE = 9'd20;
  localparam [SAT_W-1:0] SPLIT_STEP = 9'd16;
  localparam [SAT_W-1:0] SE_BASE = 9'd13;
  localparam PAIR_W = CMP_PIX_PER_BEAT * CMP_DELTA_W;

  input wire clk;
  input wire rst_n;
  input wire prd_valid;
  input wire [PAIR_W-1:0] prd_delta;
  input wire [CMP_BLOCK_BEAT_W-1:0] prd_beat;
  output wire [SPLIT_OPTIONS * SAT_W-1:0] cst_split_costs;
  output wire cst_done;
  output wire [SAT_W-1:0] cst_se_cost;
  output wire cst_zero;

  // Saturating add of a beat's contribution
  function [SAT_W-1:0] sat_add;
    input [SAT_W-1:0] base;
    input [PAIR_SUM_W-1:0] addend;
    reg [PAIR_SUM_W:0] sum;
    begin
      sum = {{(PAIR_SUM_W + 1 - SAT_W) {1'b0}}, base} + {1'b0, addend};
      sat_add = (|sum[PAIR_SUM_W:SAT_W]) ? SAT_MAX : sum[SAT_W-1:0];
    end
  endfunction

  wire [CMP_DELTA_W-1:0] cst_left = prd_delta[CMP_DELTA_W-1:0];
  wire [CMP_DELTA_W-1:0] cst_right = prd_delta[2*CMP_DELTA_W-1:CMP_DELTA_W];
  wire cst_first_beat = prd_beat == 3'd0;
  wire cst_last_beat = prd_beat == 3'd7;

  // Beat contributions
  reg cst_valid_a;
  reg cst_first_a;
  reg cst_last_a;
  reg cst_nonzero_a;
  reg [GAMMA_W-1:0] cst_gamma_a;
  reg cst_pair_big_a;

  wire [GAMMA_W-1:0] cst_gamma;
  wire cst_pair_big;

  mlg_cmp_gamma u_gamma (
      .gam_left (cst_left),
      .gam_right(cst_right),
      .gam_value(cst_gamma),
      .gam_big  (cst_pair_big)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cst_valid_a <= 1'b0;
      cst_first_a <= 1'b0;
      cst_last_a  <= 1'b0;
    end else begin
      cst_valid_a <= prd_valid;
      cst_first_a <= prd_valid & cst_first_beat;
      cst_last_a  <= prd_valid & cst_last_beat;
    end
  end

  always @(posedge clk) begin
    cst_nonzero_a <= (|cst_left) | (|cst_right);
    cst_gamma_a <= cst_gamma;
    cst_pair_big_a <= cst_pair_big;
  end

  // Block sums
  reg cst_last_b;
  reg cst_nonzero_b;
  reg cst_se_excluded_b;
  reg [SAT_W-1:0] cst_se_sum_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cst_last_b    <= 1'b0;
      cst_nonzero_b <= 1'b0;
    end else begin
      cst_last_b <= cst_last_a;
      if (cst_valid_a) begin
        cst_nonzero_b <= (cst_nonzero_b & ~cst_first_a) | cst_nonzero_a;
      end
    end
  end

  always @(posedge clk) begin
    if (cst_valid_a) begin
      cst_se_sum_b <= sat_add(
          cst_first_a ? SE_BASE : cst_se_sum_b, {{(PAIR_SUM_W - GAMMA_W) {1'b0}}, cst_gamma_a}
      );
      cst_se_excluded_b <= (cst_se_excluded_b & ~cst_first_a) | cst_pair_big_a;
    end
  end

  // One accumulator per split option, k = 0 being the fundamental sequence
  genvar split;
  generate
    for (split = 0; split < SPLIT_OPTIONS; split = split + 1) begin : g_split
      localparam [SAT_W-1:0] BASE = FS_BASE + SPLIT_STEP * split;
      reg [PAIR_SUM_W-1:0] cst_split_add_a;
      reg [     SAT_W-1:0] cst_split_sum_b;

      always @(posedge clk) begin
        cst_split_add_a <= {1'b0, cst_left >> split} + {1'b0, cst_right >> split};
        if (cst_valid_a) begin
          cst_split_sum_b <= sat_add(cst_first_a ? BASE : cst_split_sum_b, cst_split_add_a);
        end
      end

      assign cst_split_costs[split*SAT_W+:SAT_W] = cst_split_sum_b;
    end
  endgenerate

  assign cst_done = cst_last_b;
  assign cst_se_cost = cst_se_excluded_b ? SAT_MAX : cst_se_sum_b;
  assign cst_zero = ~cst_nonzero_b;

endmodule
