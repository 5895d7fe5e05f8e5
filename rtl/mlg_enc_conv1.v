// Conv1 datapath of one channel. Block-sum columns shift into a 3x3 window,
// and each window is evaluated in the two cycles it stays, filters 0 to 7 in
// the first and 8 to 15 in the second, through four pipelined stages. Each
// lane registers the kernel of the half it evaluates a cycle ahead. The 16
// output bits of a window appear six cycles after its last column was
// shifted in.
module mlg_enc_conv1 #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_conv1_kernels,
    cfg_conv1_thresh,
    cv1_col_shift,
    cv1_col_data,
    cv1_win_valid,
    cv1_bits_valid,
    cv1_bits
);

  `include "mlg_params.vh"

  localparam WIN_ROWS = 3;
  localparam COL_W = WIN_ROWS * BLOCK_SUM_W;
  localparam LANES = CONV1_FILTERS / 2;
  localparam COUNT_W = 4;
  localparam ROW_SUM_W = BLOCK_SUM_W + 2;
  localparam TAP_SUM_W = BLOCK_SUM_W + 4;
  localparam SCALED_W = TAP_SUM_W + COUNT_W;
  localparam RESP_W = SCALED_W + 2;
  localparam VALID_DEPTH = 6;
  localparam HALF_FIRST = 1'b0;

  input wire clk;
  input wire rst_n;
  input wire cfg_enable;
  input wire [CONV1_KERNELS_W-1:0] cfg_conv1_kernels;
  input wire [CONV1_THRESH_W-1:0] cfg_conv1_thresh;

  // New column {X[i], X[i-1], X[i-2]}, and whether the window it completes is evaluated
  input wire cv1_col_shift;
  input wire [COL_W-1:0] cv1_col_data;
  input wire cv1_win_valid;

  // Filter f in bit f
  output wire cv1_bits_valid;
  output wire [CONV1_FILTERS-1:0] cv1_bits;

  // Window, column 0 the oldest
  reg  [                   COL_W-1:0] cv1_col0_r;
  reg  [                   COL_W-1:0] cv1_col1_r;
  reg  [                   COL_W-1:0] cv1_col2_r;
  reg                                 cv1_shift_r;
  reg  [                 COUNT_W-1:0] cv1_count_r     [0:CONV1_FILTERS-1];
  reg  [             VALID_DEPTH-1:0] cv1_valid_r;

  // Stage 1: masked row sums
  wire                                cv1_half_next;
  wire                                cv1_half_s1;
  reg  [        LANES*CONV1_TAPS-1:0] cv1_kernel_s1;
  wire [  CONV1_TAPS*BLOCK_SUM_W-1:0] cv1_taps_s1;

  wire [               ROW_SUM_W-1:0] cv1_win_row0_s1;
  wire [               ROW_SUM_W-1:0] cv1_win_row1_s1;
  wire [               ROW_SUM_W-1:0] cv1_win_row2_s1;

  // Stage 2: tap sums
  reg                                 cv1_half_s2;
  reg  [LANES*WIN_ROWS*ROW_SUM_W-1:0] cv1_row_sum_s2;
  reg  [      WIN_ROWS*ROW_SUM_W-1:0] cv1_win_row_s2;

  // Stage 3: scaled sums
  reg                                 cv1_half_s3;
  reg  [         LANES*TAP_SUM_W-1:0] cv1_tap_sum_s3;
  reg  [               TAP_SUM_W-1:0] cv1_win_sum_s3;

  // Stage 4: compare
  reg                                 cv1_half_s4;
  reg  [          LANES*SCALED_W-1:0] cv1_nine_s4;
  reg  [          LANES*SCALED_W-1:0] cv1_scaled_s4;

  // Results of both halves
  reg  [                   LANES-1:0] cv1_low_r;
  reg  [                   LANES-1:0] cv1_high_r;

  // Sum of the taps of window row dr whose mask bit is set
  function [ROW_SUM_W-1:0] masked_row;
    input [CONV1_TAPS*BLOCK_SUM_W-1:0] taps;
    input [CONV1_TAPS-1:0] mask;
    input integer dr;
    integer dc;
    begin
      masked_row = {ROW_SUM_W{1'b0}};
      for (dc = 0; dc < WIN_ROWS; dc = dc + 1) begin
        if (mask[WIN_ROWS*dr+dc]) begin
          masked_row = masked_row + {2'b00, taps[(WIN_ROWS*dr+dc)*BLOCK_SUM_W+:BLOCK_SUM_W]};
        end
      end
    end
  endfunction

  function [COUNT_W-1:0] plus_count;
    input [CONV1_TAPS-1:0] kernel;
    integer k;
    begin
      plus_count = {COUNT_W{1'b0}};
      for (k = 0; k < CONV1_TAPS; k = k + 1) begin
        plus_count = plus_count + {{(COUNT_W - 1) {1'b0}}, kernel[k]};
      end
    end
  endfunction

  // Window shift
  always @(posedge clk) begin
    if (cv1_col_shift) begin
      cv1_col0_r <= cv1_col1_r;
      cv1_col1_r <= cv1_col2_r;
      cv1_col2_r <= cv1_col_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv1_shift_r <= 1'b0;
      cv1_valid_r <= {VALID_DEPTH{1'b0}};
    end else if (!cfg_enable) begin
      cv1_shift_r <= 1'b0;
      cv1_valid_r <= {VALID_DEPTH{1'b0}};
    end else begin
      cv1_shift_r <= cv1_col_shift;
      cv1_valid_r <= {cv1_valid_r[VALID_DEPTH-2:0], cv1_col_shift & cv1_win_valid};
    end
  end

  assign cv1_bits_valid = cv1_valid_r[VALID_DEPTH-1];
  assign cv1_bits = {cv1_high_r, cv1_low_r};

  // Taps in kernel order k = 3 * dr + dc
  genvar row;
  generate
    for (row = 0; row < WIN_ROWS; row = row + 1) begin : g_tap_row
      assign cv1_taps_s1[(3*row+0)*BLOCK_SUM_W+:BLOCK_SUM_W] = cv1_col0_r[row*BLOCK_SUM_W+:BLOCK_SUM_W];
      assign cv1_taps_s1[(3*row+1)*BLOCK_SUM_W+:BLOCK_SUM_W] = cv1_col1_r[row*BLOCK_SUM_W+:BLOCK_SUM_W];
      assign cv1_taps_s1[(3*row+2)*BLOCK_SUM_W+:BLOCK_SUM_W] = cv1_col2_r[row*BLOCK_SUM_W+:BLOCK_SUM_W];
    end
  endgenerate

  // The first cycle after a shift takes the low half of the filters
  assign cv1_half_next = (cfg_enable & cv1_col_shift) ? HALF_FIRST : ~HALF_FIRST;
  assign cv1_half_s1   = cv1_shift_r ? HALF_FIRST : ~HALF_FIRST;

  // Plus-one counts of the kernels
  genvar count_filter;
  generate
    for (
        count_filter = 0; count_filter < CONV1_FILTERS; count_filter = count_filter + 1
    ) begin : g_count
      always @(posedge clk) begin
        cv1_count_r[count_filter] <=
            plus_count(cfg_conv1_kernels[count_filter*CONV1_TAPS+:CONV1_TAPS]);
      end
    end
  endgenerate

  // With P the sum over the plus-one taps and n their count, the weight sum
  // is 2n - 9 and 9A - Sw S = 2 (9P - nS). So every filter needs one masked
  // sum, and the window sum S is shared. The compare doubles 9P - nS back.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [   ROW_SUM_W-1:0] cv1_row0_s1;
      wire [   ROW_SUM_W-1:0] cv1_row1_s1;
      wire [   ROW_SUM_W-1:0] cv1_row2_s1;
      wire [   TAP_SUM_W-1:0] cv1_tap_sum_s2;
      wire [     COUNT_W-1:0] cv1_count_s3;
      wire [    SCALED_W-1:0] cv1_nine_s3;
      wire [    SCALED_W-1:0] cv1_scaled_s3;
      wire [CONV1_RESP_W-1:0] cv1_thresh_s4;
      wire [      RESP_W-1:0] cv1_resp_s4;
      wire                    cv1_bit_s4;

      // Kernel of the coming half
      // The kernels are locked while the channel is enabled, so picking the
      // half a cycle early gives the same kernel and keeps the half select
      // and the kernel vote off the row sums.
      always @(posedge clk) begin
        cv1_kernel_s1[lane*CONV1_TAPS+:CONV1_TAPS] <= cv1_half_next ?
            cfg_conv1_kernels[(LANES+lane)*CONV1_TAPS+:CONV1_TAPS] :
            cfg_conv1_kernels[lane*CONV1_TAPS+:CONV1_TAPS];
      end

      // Masked row sums
      assign cv1_row0_s1 = masked_row(cv1_taps_s1, cv1_kernel_s1[lane*CONV1_TAPS+:CONV1_TAPS], 0);
      assign cv1_row1_s1 = masked_row(cv1_taps_s1, cv1_kernel_s1[lane*CONV1_TAPS+:CONV1_TAPS], 1);
      assign cv1_row2_s1 = masked_row(cv1_taps_s1, cv1_kernel_s1[lane*CONV1_TAPS+:CONV1_TAPS], 2);

      always @(posedge clk) begin
        cv1_row_sum_s2[lane*WIN_ROWS*ROW_SUM_W+:WIN_ROWS*ROW_SUM_W] <= {
          cv1_row2_s1, cv1_row1_s1, cv1_row0_s1
        };
      end

      // Tap sum
      assign cv1_tap_sum_s2 =
          {2'b00, cv1_row_sum_s2[(lane*WIN_ROWS+0)*ROW_SUM_W+:ROW_SUM_W]} +
          {2'b00, cv1_row_sum_s2[(lane*WIN_ROWS+1)*ROW_SUM_W+:ROW_SUM_W]} +
          {2'b00, cv1_row_sum_s2[(lane*WIN_ROWS+2)*ROW_SUM_W+:ROW_SUM_W]};

      always @(posedge clk) begin
        cv1_tap_sum_s3[lane*TAP_SUM_W+:TAP_SUM_W] <= cv1_tap_sum_s2;
      end

      // 9P and nS
      assign cv1_count_s3 = cv1_half_s3 ? cv1_count_r[LANES+lane] : cv1_count_r[lane];
      assign cv1_nine_s3 = {cv1_tap_sum_s3[lane*TAP_SUM_W+:TAP_SUM_W], 3'b000} +
          {{COUNT_W{1'b0}}, cv1_tap_sum_s3[lane*TAP_SUM_W+:TAP_SUM_W]};
      assign cv1_scaled_s3 =
          ({SCALED_W{cv1_count_s3[0]}} & {{COUNT_W{1'b0}}, cv1_win_sum_s3}) +
          ({SCALED_W{cv1_count_s3[1]}} & {3'b000, cv1_win_sum_s3, 1'b0}) +
          ({SCALED_W{cv1_count_s3[2]}} & {2'b00, cv1_win_sum_s3, 2'b00}) +
          ({SCALED_W{cv1_count_s3[3]}} & {1'b0, cv1_win_sum_s3, 3'b000});

      always @(posedge clk) begin
        cv1_nine_s4[lane*SCALED_W+:SCALED_W]   <= cv1_nine_s3;
        cv1_scaled_s4[lane*SCALED_W+:SCALED_W] <= cv1_scaled_s3;
      end

      // a = 2 (9P - nS) against T1
      assign cv1_thresh_s4 = cv1_half_s4 ?
          cfg_conv1_thresh[(LANES+lane)*CONV1_RESP_W+:CONV1_RESP_W] :
          cfg_conv1_thresh[lane*CONV1_RESP_W+:CONV1_RESP_W];
      assign cv1_resp_s4 = {1'b0, cv1_nine_s4[lane*SCALED_W+:SCALED_W], 1'b0} -
          {1'b0, cv1_scaled_s4[lane*SCALED_W+:SCALED_W], 1'b0};
      assign cv1_bit_s4 = $signed(
          cv1_resp_s4
      ) >= $signed(
          {{(RESP_W - CONV1_RESP_W) {cv1_thresh_s4[CONV1_RESP_W-1]}}, cv1_thresh_s4}
      );

      always @(posedge clk) begin
        if (cv1_half_s4 == HALF_FIRST) begin
          cv1_low_r[lane] <= cv1_bit_s4;
        end else begin
          cv1_high_r[lane] <= cv1_bit_s4;
        end
      end
    end
  endgenerate

  // Window sum, shared by the lanes
  assign cv1_win_row0_s1 = masked_row(cv1_taps_s1, {CONV1_TAPS{1'b1}}, 0);
  assign cv1_win_row1_s1 = masked_row(cv1_taps_s1, {CONV1_TAPS{1'b1}}, 1);
  assign cv1_win_row2_s1 = masked_row(cv1_taps_s1, {CONV1_TAPS{1'b1}}, 2);

  always @(posedge clk) begin
    cv1_half_s2 <= cv1_half_s1;
    cv1_win_row_s2 <= {cv1_win_row2_s1, cv1_win_row1_s1, cv1_win_row0_s1};
    cv1_half_s3 <= cv1_half_s2;
    cv1_win_sum_s3 <= {2'b00, cv1_win_row_s2[0*ROW_SUM_W+:ROW_SUM_W]} +
        {2'b00, cv1_win_row_s2[1*ROW_SUM_W+:ROW_SUM_W]} +
        {2'b00, cv1_win_row_s2[2*ROW_SUM_W+:ROW_SUM_W]};
    cv1_half_s4 <= cv1_half_s3;
  end

endmodule
