// Prediction and mapping of both pixels of a beat. Stage 1 forms the two
// predictions from raw neighbours only: the left pixel of the beat is the
// left neighbour of the right one, and the previous tile row sits in a shift
// register of eight beats. Stage 2 maps both errors. End markers ride the
// same two stages, so items and ends keep their order.
module mlg_cmp_predict (
    clk,
    rst_n,
    ing_beat_valid,
    ing_beat_pixels,
    ing_beat_index,
    ing_end_valid,
    ing_end_drop,
    ing_end_desc,
    ing_end_crc,
    prd_valid,
    prd_delta,
    prd_index,
    prd_ref,
    prd_end_valid,
    prd_end_drop,
    prd_end_desc,
    prd_end_crc,
    prd_busy
);

  `include "mlg_cmp_params.vh"

  localparam PAIR_W = CMP_PIX_PER_BEAT * CMP_PIX_W;
  localparam ROW_W = CMP_BEATS_PER_BLOCK * PAIR_W;
  localparam COLUMN_PAIR_W = CMP_BEAT_INDEX_W - CMP_BLOCK_INDEX_W;

  input wire clk;
  input wire rst_n;

  // Items from the ingest
  input wire ing_beat_valid;
  input wire [PAIR_W-1:0] ing_beat_pixels;
  input wire [CMP_BEAT_INDEX_W-1:0] ing_beat_index;
  input wire ing_end_valid;
  input wire ing_end_drop;
  input wire [CMP_DESC_W-1:0] ing_end_desc;
  input wire [CMP_CRC_W-1:0] ing_end_crc;

  // Mapped values to the coder
  output wire prd_valid;
  output wire [PAIR_W-1:0] prd_delta;
  output wire [CMP_BEAT_INDEX_W-1:0] prd_index;
  output wire [CMP_PIX_W-1:0] prd_ref;
  output wire prd_end_valid;
  output wire prd_end_drop;
  output wire [CMP_DESC_W-1:0] prd_end_desc;
  output wire [CMP_CRC_W-1:0] prd_end_crc;
  output wire prd_busy;

  // Median edge detector
  // The five comparisons run side by side. a + b - d is only taken when d
  // lies strictly between a and b, so the sum wrapped to the pixel width is
  // exact.
  function [CMP_PIX_W-1:0] med;
    input [CMP_PIX_W-1:0] a;
    input [CMP_PIX_W-1:0] b;
    input [CMP_PIX_W-1:0] d;
    reg a_below_b;
    reg d_above_a;
    reg d_above_b;
    reg d_below_a;
    reg d_below_b;
    reg [CMP_PIX_W-1:0] gradient;
    begin
      a_below_b = (a < b);
      d_above_a = (d >= a);
      d_above_b = (d >= b);
      d_below_a = (d <= a);
      d_below_b = (d <= b);
      gradient  = a + b - d;
      if (d_above_a & d_above_b) begin
        med = a_below_b ? a : b;
      end else if (d_below_a & d_below_b) begin
        med = a_below_b ? b : a;
      end else begin
        med = gradient;
      end
    end
  endfunction

  // Bounded mapping of x against its prediction p
  // With theta = min(p, 4095 - p), p + theta and p - theta are p shifted by
  // one bit, so every test below is a plain compare and all of them run side
  // by side. Beyond the bounds the mapped value is x itself (p below 2048) or
  // 4095 - x (p from 2048), and within them twice the error fits in 12 bits.
  function [CMP_DELTA_W-1:0] map_error;
    input [CMP_PIX_W-1:0] x;
    input [CMP_PIX_W-1:0] p;
    reg upper_half;
    reg [CMP_PIX_W-1:0] high_bound;
    reg [CMP_PIX_W-1:0] low_bound;
    reg [CMP_PIX_W-2:0] rise;
    reg [CMP_PIX_W-2:0] fall_less_one;
    begin
      upper_half = p[CMP_PIX_W-1];
      high_bound = upper_half ? CMP_PIX_MAX : {p[CMP_PIX_W-2:0], 1'b0};
      low_bound = upper_half ? {p[CMP_PIX_W-2:0], 1'b1} : {CMP_PIX_W{1'b0}};
      rise = x[CMP_PIX_W-2:0] - p[CMP_PIX_W-2:0];
      fall_less_one = p[CMP_PIX_W-2:0] + ~x[CMP_PIX_W-2:0];
      if (x > high_bound) begin
        map_error = x;
      end else if (x < low_bound) begin
        map_error = ~x;
      end else if (x >= p) begin
        map_error = {rise, 1'b0};
      end else begin
        map_error = {fall_less_one, 1'b1};
      end
    end
  endfunction

  // Previous tile row, newest beat in the low bits
  reg  [    ROW_W-1:0] prd_row_r;
  reg  [CMP_PIX_W-1:0] prd_upper_left_r;

  wire [CMP_PIX_W-1:0] prd_left_in = ing_beat_pixels[CMP_PIX_W-1:0];
  wire [CMP_PIX_W-1:0] prd_right_in = ing_beat_pixels[PAIR_W-1:CMP_PIX_W];
  wire [   PAIR_W-1:0] prd_above = prd_row_r[ROW_W-1:ROW_W-PAIR_W];
  wire [CMP_PIX_W-1:0] prd_above_left = prd_above[CMP_PIX_W-1:0];
  wire [CMP_PIX_W-1:0] prd_above_right = prd_above[PAIR_W-1:CMP_PIX_W];
  wire [CMP_PIX_W-1:0] prd_prev_right = prd_row_r[PAIR_W-1:CMP_PIX_W];

  wire                 prd_row0 = ~|ing_beat_index[CMP_BEAT_INDEX_W-1:COLUMN_PAIR_W];
  wire                 prd_col0 = ~|ing_beat_index[COLUMN_PAIR_W-1:0];

  always @(posedge clk) begin
    if (ing_beat_valid) begin
      prd_row_r        <= {prd_row_r[ROW_W-PAIR_W-1:0], ing_beat_pixels};
      prd_upper_left_r <= prd_above_right;
    end
  end

  // Stage 1: predictions
  // The left prediction of beat 0 is not used, because that pixel is the
  // reference sample.
  reg                         prd_valid_s1;
  reg  [CMP_BEAT_INDEX_W-1:0] prd_index_s1;
  reg  [       CMP_PIX_W-1:0] prd_left_s1;
  reg  [       CMP_PIX_W-1:0] prd_right_s1;
  reg  [       CMP_PIX_W-1:0] prd_left_pred_s1;
  reg  [       CMP_PIX_W-1:0] prd_right_pred_s1;
  reg                         prd_end_valid_s1;
  reg                         prd_end_drop_s1;
  reg  [      CMP_DESC_W-1:0] prd_end_desc_s1;
  reg  [       CMP_CRC_W-1:0] prd_end_crc_s1;

  wire [       CMP_PIX_W-1:0] prd_left_pred;
  wire [       CMP_PIX_W-1:0] prd_right_pred;

  assign prd_left_pred = prd_row0 ? prd_prev_right : prd_col0 ? prd_above_left : med(
      prd_prev_right, prd_above_left, prd_upper_left_r
  );
  assign prd_right_pred = prd_row0 ? prd_left_in : med(
      prd_left_in, prd_above_right, prd_above_left
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prd_valid_s1     <= 1'b0;
      prd_end_valid_s1 <= 1'b0;
    end else begin
      prd_valid_s1     <= ing_beat_valid;
      prd_end_valid_s1 <= ing_end_valid;
    end
  end

  always @(posedge clk) begin
    if (ing_beat_valid) begin
      prd_index_s1      <= ing_beat_index;
      prd_left_s1       <= prd_left_in;
      prd_right_s1      <= prd_right_in;
      prd_left_pred_s1  <= prd_left_pred;
      prd_right_pred_s1 <= prd_right_pred;
    end
    if (ing_end_valid) begin
      prd_end_drop_s1 <= ing_end_drop;
      prd_end_desc_s1 <= ing_end_desc;
      prd_end_crc_s1  <= ing_end_crc;
    end
  end

  // Stage 2: mapping
  reg                         prd_valid_s2;
  reg  [          PAIR_W-1:0] prd_delta_s2;
  reg  [CMP_BEAT_INDEX_W-1:0] prd_index_s2;
  reg  [       CMP_PIX_W-1:0] prd_ref_s2;
  reg                         prd_end_valid_s2;
  reg                         prd_end_drop_s2;
  reg  [      CMP_DESC_W-1:0] prd_end_desc_s2;
  reg  [       CMP_CRC_W-1:0] prd_end_crc_s2;

  wire                        prd_ref_s1 = ~|prd_index_s1;
  wire [     CMP_DELTA_W-1:0] prd_left_delta_s1;
  wire [     CMP_DELTA_W-1:0] prd_right_delta_s1;

  assign prd_left_delta_s1 = prd_ref_s1 ? {CMP_DELTA_W{1'b0}} : map_error(
      prd_left_s1, prd_left_pred_s1
  );
  assign prd_right_delta_s1 = map_error(prd_right_s1, prd_right_pred_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prd_valid_s2     <= 1'b0;
      prd_end_valid_s2 <= 1'b0;
    end else begin
      prd_valid_s2     <= prd_valid_s1;
      prd_end_valid_s2 <= prd_end_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (prd_valid_s1) begin
      prd_delta_s2 <= {prd_right_delta_s1, prd_left_delta_s1};
      prd_index_s2 <= prd_index_s1;
      prd_ref_s2   <= prd_left_s1;
    end
    if (prd_end_valid_s1) begin
      prd_end_drop_s2 <= prd_end_drop_s1;
      prd_end_desc_s2 <= prd_end_desc_s1;
      prd_end_crc_s2  <= prd_end_crc_s1;
    end
  end

  // Outputs
  assign prd_valid     = prd_valid_s2;
  assign prd_delta     = prd_delta_s2;
  assign prd_index     = prd_index_s2;
  assign prd_ref       = prd_ref_s2;
  assign prd_end_valid = prd_end_valid_s2;
  assign prd_end_drop  = prd_end_drop_s2;
  assign prd_end_desc  = prd_end_desc_s2;
  assign prd_end_crc   = prd_end_crc_s2;
  assign prd_busy      = prd_valid_s1 | prd_end_valid_s1 | prd_valid_s2 | prd_end_valid_s2;

endmodule
