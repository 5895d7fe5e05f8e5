// Wrapper boundary register cell with shift, capture and update stages
module mlg_wbr_cell (
    input  wire wrck,
    input  wire wrstn,
    input  wire cell_scan_in,
    input  wire cell_shift_en,
    input  wire cell_capture_en,
    input  wire cell_update_en,
    input  wire cell_test_en,
    input  wire cell_func_in,
    output wire cell_scan_out,
    output wire cell_func_out
);

  reg cell_shift_r;
  reg cell_update_r;

  always @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      cell_shift_r <= 1'b0;
    end else if (cell_shift_en) begin
      cell_shift_r <= cell_scan_in;
    end else if (cell_capture_en) begin
      cell_shift_r <= cell_func_in;
    end
  end

  always @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      cell_update_r <= 1'b0;
    end else if (cell_update_en) begin
      cell_update_r <= cell_shift_r;
    end
  end

  assign cell_scan_out = cell_shift_r;
  assign cell_func_out = cell_test_en ? cell_update_r : cell_func_in;

endmodule
