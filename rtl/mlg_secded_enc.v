// Hsiao SECDED check bits of a DATA_W-bit word. The memory words (64 + 8),
// the conv2 weight rows (152 + 9) and any later user share this one code.
// Data bit i's column is the i-th CHECK_W-bit value of weight 3 in
// increasing order, then the weight-5 values in increasing order, so
// DATA_W must not exceed the number of such values. Check bit j's column
// is 1 << j.
module mlg_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    enc_data,
    enc_check
);

  input wire [DATA_W-1:0] enc_data;
  output wire [CHECK_W-1:0] enc_check;

  localparam LOW_WEIGHT = 3;
  localparam HIGH_WEIGHT = 5;
  localparam COLUMN_VALUES = 1 << CHECK_W;

  function [CHECK_W-1:0] data_column;
    input integer bit_index;
    integer weight;
    integer value;
    integer ones;
    integer position;
    integer found;
    begin
      data_column = {CHECK_W{1'b0}};
      found = 0;
      for (weight = LOW_WEIGHT; weight <= HIGH_WEIGHT; weight = weight + 2) begin
        for (value = 0; value < COLUMN_VALUES; value = value + 1) begin
          ones = 0;
          for (position = 0; position < CHECK_W; position = position + 1) begin
            ones = ones + ((value >> position) & 1);
          end
          if (ones == weight) begin
            if (found == bit_index) begin
              data_column = value[CHECK_W-1:0];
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
  wire [DATA_W-1:0] enc_mask[0:CHECK_W-1];

  generate
    for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_column
      localparam [CHECK_W-1:0] COLUMN = data_column(data_bit);
      for (check_bit = 0; check_bit < CHECK_W; check_bit = check_bit + 1) begin : g_row
        assign enc_mask[check_bit][data_bit] = COLUMN[check_bit];
      end
    end

    for (check_bit = 0; check_bit < CHECK_W; check_bit = check_bit + 1) begin : g_check
      assign enc_check[check_bit] = ^(enc_data & enc_mask[check_bit]);
    end
  endgenerate

endmodule
