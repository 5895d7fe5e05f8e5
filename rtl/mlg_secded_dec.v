// Hsiao SECDED correction of a DATA_W-bit word from its syndrome, with the
// columns of mlg_secded_enc. A syndrome equal to one column is a single
// error in that bit, and any other nonzero syndrome is uncorrectable.
module mlg_secded_dec #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    dec_data,
    dec_syndrome,
    dec_fixed_data,
    dec_corrected,
    dec_uncorrectable
);

  input wire [DATA_W-1:0] dec_data;
  input wire [CHECK_W-1:0] dec_syndrome;
  output wire [DATA_W-1:0] dec_fixed_data;
  output wire dec_corrected;
  output wire dec_uncorrectable;

  localparam LOW_WEIGHT = 3;
  localparam HIGH_WEIGHT = 5;
  localparam COLUMN_VALUES = 1 << CHECK_W;

  // Same column rule as the encoder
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

  wire [ DATA_W-1:0] dec_data_hit;
  wire [CHECK_W-1:0] dec_check_hit;

  // Syndrome against every column
  generate
    for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_data
      localparam [CHECK_W-1:0] COLUMN = data_column(data_bit);
      assign dec_data_hit[data_bit] = dec_syndrome == COLUMN;
    end

    for (check_bit = 0; check_bit < CHECK_W; check_bit = check_bit + 1) begin : g_check
      localparam [CHECK_W-1:0] COLUMN = 1 << check_bit;
      assign dec_check_hit[check_bit] = dec_syndrome == COLUMN;
    end
  endgenerate

  // An uncorrectable syndrome hits no column, so its data passes unchanged.
  assign dec_fixed_data    = dec_data ^ dec_data_hit;
  assign dec_corrected     = |dec_data_hit | |dec_check_hit;
  assign dec_uncorrectable = |dec_syndrome & ~dec_corrected;

endmodule
