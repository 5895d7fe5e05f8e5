// Wrapper instruction register, bypass register and serial output.
// Every register moves on the rising edge of wrck, and wso is retimed on the
// falling edge so that the next wrapper in a chain samples it with half a
// period of hold margin. Unused opcodes decode like WS_BYPASS.
module mlg_wrapper_wir (
    input  wire wrck,
    input  wire wrstn,
    input  wire wsi,
    input  wire selectwir,
    input  wire capturewr,
    input  wire shiftwr,
    input  wire updatewr,
    input  wire wbr_scan_out,
    output wire wso,
    output wire wrp_wbr_shift_en,
    output wire wrp_wbr_capture_en,
    output wire wrp_wbr_update_en,
    output wire wrp_in_test,
    output wire wrp_out_test,
    output wire wrp_safe_sel
);

  localparam WIR_W = 3;

  // Opcodes
  localparam [WIR_W-1:0] OP_WS_BYPASS = 3'b000;
  localparam [WIR_W-1:0] OP_WS_EXTEST = 3'b001;
  localparam [WIR_W-1:0] OP_WS_PRELOAD = 3'b010;
  localparam [WIR_W-1:0] OP_W_CLAMP = 3'b011;
  localparam [WIR_W-1:0] OP_W_SAFE = 3'b100;
  localparam [WIR_W-1:0] OP_WS_INTEST_RING = 3'b101;

  reg  [WIR_W-1:0] wir_shift_r;
  reg  [WIR_W-1:0] wir_instr_r;
  reg              wir_bypass_r;
  reg              wir_wso_r;
  reg              wir_safe_r;
  reg              wir_in_test_r;
  reg              wir_out_test_r;

  // Decode
  wire             wir_extest = (wir_instr_r == OP_WS_EXTEST);
  wire             wir_preload = (wir_instr_r == OP_WS_PRELOAD);
  wire             wir_intest = (wir_instr_r == OP_WS_INTEST_RING);
  wire             wir_wbr_sel = wir_extest | wir_preload | wir_intest;
  wire             wir_data_sel = ~selectwir;

  assign wrp_wbr_shift_en = wir_data_sel & wir_wbr_sel & shiftwr;
  assign wrp_wbr_capture_en = wir_data_sel & (wir_extest | wir_intest) & capturewr;
  assign wrp_wbr_update_en = wir_data_sel & wir_wbr_sel & updatewr;
  assign wrp_in_test = wir_in_test_r;
  assign wrp_out_test = wir_out_test_r;
  assign wrp_safe_sel = wir_safe_r;

  // WIR: the opcode enters at bit 2 and leaves from bit 0
  always @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wir_shift_r <= OP_WS_BYPASS;
    end else if (selectwir & shiftwr) begin
      wir_shift_r <= {wsi, wir_shift_r[WIR_W-1:1]};
    end else if (selectwir & capturewr) begin
      wir_shift_r <= wir_instr_r;
    end
  end

  always @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wir_instr_r <= OP_WS_BYPASS;
    end else if (selectwir & updatewr) begin
      wir_instr_r <= wir_shift_r;
    end
  end

  // The W_SAFE select crosses into the clk domain, so it comes straight from
  // a flip-flop: a decode of several instruction bits could glitch into the
  // synchronizer while they change.
  always @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wir_safe_r <= 1'b0;
    end else if (selectwir & updatewr) begin
      wir_safe_r <= (wir_shift_r == OP_W_SAFE);
    end
  end

  // The test selects also gate the W_SAFE forcing in the clk domain, so they
  // come from flip-flops as well and stay free of decode glitches while the
  // WIR changes between two functional instructions.
  always @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wir_in_test_r  <= 1'b0;
      wir_out_test_r <= 1'b0;
    end else if (selectwir & updatewr) begin
      wir_in_test_r  <= (wir_shift_r == OP_WS_INTEST_RING);
      wir_out_test_r <= (wir_shift_r == OP_WS_EXTEST) | (wir_shift_r == OP_W_CLAMP);
    end
  end

  // WBY
  always @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wir_bypass_r <= 1'b0;
    end else if (wir_data_sel & ~wir_wbr_sel & shiftwr) begin
      wir_bypass_r <= wsi;
    end else if (wir_data_sel & ~wir_wbr_sel & capturewr) begin
      wir_bypass_r <= 1'b0;
    end
  end

  // Serial output
  always @(negedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wir_wso_r <= 1'b0;
    end else if (selectwir) begin
      wir_wso_r <= wir_shift_r[0];
    end else if (wir_wbr_sel) begin
      wir_wso_r <= wbr_scan_out;
    end else begin
      wir_wso_r <= wir_bypass_r;
    end
  end

  assign wso = wir_wso_r;

endmodule
