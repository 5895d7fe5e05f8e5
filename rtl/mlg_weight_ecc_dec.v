// SECDED correction of a 152-bit conv2 weight row from its syndrome.
module mlg_weight_ecc_dec #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    wdec_data,
    wdec_syndrome,
    wdec_fixed_data,
    wdec_corrected,
    wdec_uncorrectable
);

  `include "mlg_params.vh"

  input wire [WEIGHT_ROW_W-1:0] wdec_data;
  input wire [WEIGHT_CHECK_W-1:0] wdec_syndrome;
  output wire [WEIGHT_ROW_W-1:0] wdec_fixed_data;
  output wire wdec_corrected;
  output wire wdec_uncorrectable;

  localparam LOW_WEIGHT = 3;
  localparam HIGH_WEIGHT = 5;
  localparam COLUMN_VALUES = 1 << WEIGHT_CHECK_W;

  // Data bit i's column is the i-th 9-bit value of weight 3 in increasing
  // order, and after those the weight-5 values in increasing order.
  function [WEIGHT_CHECK_W-1:0] data_column;
    input integer bit_index;
    integer weight;
    integer value;
    integer ones;
    integer position;
    integer found;
    begin
      data_column = {WEIGHT_CHECK_W{1'b0}};
      found = 0;
      for (weight = LOW_WEIGHT; weight <= HIGH_WEIGHT; weight = weight + 2) begin
        for (value = 0; value < COLUMN_VALUES; value = value + 1) begin
          ones = 0;
          for (position = 0; position < WEIGHT_CHECK_W; position = position + 1) begin
            ones = ones + ((value >> position) & 1);
          end
          if (ones == weight) begin
            if (found == bit_index) begin
              data_column = value[WEIGHT_CHECK_W-1:0];
            end
            found = found + 1;
          end
        end
      end
    end
  endfunction

  genvar data_bit;
  genvar check_bit;

  wire [  WEIGHT_ROW_W-1:0] wdec_data_hit;
  wire [WEIGHT_CHECK_W-1:0] wdec_check_hit;

  // Syndrome against every column
  generate
    for (data_bit = 0; data_bit < WEIGHT_ROW_W; data_bit = data_bit + 1) begin : g_data
      localparam [WEIGHT_CHECK_W-1:0] COLUMN = data_column(data_bit);
      assign wdec_data_hit[data_bit] = wdec_syndrome == COLUMN;
    end

    for (check_bit = 0; check_bit < WEIGHT_CHECK_W; check_bit = check_bit + 1) begin : g_check
      localparam [WEIGHT_CHECK_W-1:0] COLUMN = 1 << check_bit;
      assign wdec_check_hit[check_bit] = wdec_syndrome == COLUMN;
    end
  endgenerate

  // An uncorrectable syndrome hits no column, so its data passes unchanged.
  assign wdec_fixed_data    = wdec_data ^ wdec_data_hit;
  assign wdec_corrected     = |wdec_data_hit | |wdec_check_hit;
  assign wdec_uncorrectable = |wdec_syndrome & ~wdec_corrected;

endmodule
