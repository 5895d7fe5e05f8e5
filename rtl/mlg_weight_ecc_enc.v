// SECDED check bits of a 152-bit conv2 weight row.
module mlg_weight_ecc_enc #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    wecc_data,
    wecc_check
);

  `include "mlg_params.vh"

  input wire [WEIGHT_ROW_W-1:0] wecc_data;
  output wire [WEIGHT_CHECK_W-1:0] wecc_check;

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

  // Columns as one mask per check bit
  wire [WEIGHT_ROW_W-1:0] wecc_mask[0:WEIGHT_CHECK_W-1];

  generate
    for (data_bit = 0; data_bit < WEIGHT_ROW_W; data_bit = data_bit + 1) begin : g_column
      localparam [WEIGHT_CHECK_W-1:0] COLUMN = data_column(data_bit);
      for (check_bit = 0; check_bit < WEIGHT_CHECK_W; check_bit = check_bit + 1) begin : g_row
        assign wecc_mask[check_bit][data_bit] = COLUMN[check_bit];
      end
    end

    for (check_bit = 0; check_bit < WEIGHT_CHECK_W; check_bit = check_bit + 1) begin : g_check
      assign wecc_check[check_bit] = ^(wecc_data & wecc_mask[check_bit]);
    end
  endgenerate

endmodule
