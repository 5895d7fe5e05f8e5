// Wrapper boundary register: one cell per functional bit, inputs first from
// the serial input, then outputs. The input cells drive the core in
// WS_INTEST_RING and the output cells drive the pins in WS_EXTEST and W_CLAMP.
module mlg_wrapper_chain #(
    parameter IN_W  = 1,
    parameter OUT_W = 1
) (
    wrck,
    wrstn,
    wbr_scan_in,
    wbr_shift_en,
    wbr_capture_en,
    wbr_update_en,
    wbr_in_test,
    wbr_out_test,
    wbr_func_in,
    wbr_func_out,
    wbr_scan_out
);

  localparam WBR_W = IN_W + OUT_W;

  input wire wrck;
  input wire wrstn;
  input wire wbr_scan_in;
  input wire wbr_shift_en;
  input wire wbr_capture_en;
  input wire wbr_update_en;
  input wire wbr_in_test;
  input wire wbr_out_test;
  input wire [WBR_W-1:0] wbr_func_in;
  output wire [WBR_W-1:0] wbr_func_out;
  output wire wbr_scan_out;

  wire [  WBR_W:0] wbr_scan;
  wire [WBR_W-1:0] wbr_test_en = {{OUT_W{wbr_out_test}}, {IN_W{wbr_in_test}}};

  assign wbr_scan[0] = wbr_scan_in;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WBR_W; bit_index = bit_index + 1) begin : gen_cell
      mlg_wbr_cell u_cell (
          .wrck           (wrck),
          .wrstn          (wrstn),
          .cell_scan_in   (wbr_scan[bit_index]),
          .cell_shift_en  (wbr_shift_en),
          .cell_capture_en(wbr_capture_en),
          .cell_update_en (wbr_update_en),
          .cell_test_en   (wbr_test_en[bit_index]),
          .cell_func_in   (wbr_func_in[bit_index]),
          .cell_scan_out  (wbr_scan[bit_index+1]),
          .cell_func_out  (wbr_func_out[bit_index])
      );
    end
  endgenerate

  assign wbr_scan_out = wbr_scan[WBR_W];

endmodule
