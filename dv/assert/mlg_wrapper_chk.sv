// Bound checkers of the test wrapper: instruction decode, W_SAFE forcing and
// handshakes that must complete on both sides of the wrapper or on neither

module mlg_wrapper_wir_chk (
    input logic       wrck,
    input logic       wrstn,
    input logic       selectwir,
    input logic       capturewr,
    input logic       shiftwr,
    input logic       updatewr,
    input logic [2:0] wir_instr_r,
    input logic       wrp_wbr_shift_en,
    input logic       wrp_wbr_capture_en,
    input logic       wrp_wbr_update_en,
    input logic       wrp_in_test,
    input logic       wrp_out_test,
    input logic       wrp_safe_sel
);

  logic selects_wbr;
  logic captures_wbr;
  assign selects_wbr  = wir_instr_r inside {3'b001, 3'b010, 3'b101};
  assign captures_wbr = wir_instr_r inside {3'b001, 3'b101};

  // Decode
  a_in_test :
  assert property (@(posedge wrck) disable iff (!wrstn) wrp_in_test == (wir_instr_r == 3'b101))
  else $error("wrapper: core inputs from the WBR outside WS_INTEST_RING");

  a_out_test :
  assert property (@(posedge wrck) disable iff (!wrstn)
      wrp_out_test == (wir_instr_r inside {3'b001, 3'b011}))
  else $error("wrapper: output pins from the WBR outside WS_EXTEST and W_CLAMP");

  a_safe_sel :
  assert property (@(posedge wrck) disable iff (!wrstn) wrp_safe_sel == (wir_instr_r == 3'b100))
  else $error("wrapper: W_SAFE select does not match the instruction");

  a_one_mode :
  assert property (@(posedge wrck) disable iff (!wrstn) $onehot0(
      {wrp_in_test, wrp_out_test, wrp_safe_sel}
  ))
  else $error("wrapper: more than one mode selected");

  // WBR enables
  a_shift_en :
  assert property (@(posedge wrck) disable iff (!wrstn)
      wrp_wbr_shift_en == (shiftwr && !selectwir && selects_wbr))
  else $error("wrapper: WBR shift enable wrong");

  a_capture_en :
  assert property (@(posedge wrck) disable iff (!wrstn)
      wrp_wbr_capture_en == (capturewr && !selectwir && captures_wbr))
  else $error("wrapper: WBR capture enable wrong");

  a_update_en :
  assert property (@(posedge wrck) disable iff (!wrstn)
      wrp_wbr_update_en == (updatewr && !selectwir && selects_wbr))
  else $error("wrapper: WBR update enable wrong");

  // The instruction changes only at a WIR update, or to WS_BYPASS through a
  // wrstn pulse that may fall between two wrck edges
  a_instr_update :
  assert property (@(posedge wrck) disable iff (!wrstn) !$stable(
      wir_instr_r
  ) |-> $past(
      selectwir && updatewr
  ) || wir_instr_r == 3'b000)
  else $error("wrapper: instruction changed without an update");

  c_safe :
  cover property (@(posedge wrck) disable iff (!wrstn) $rose(wrp_safe_sel));
  c_intest :
  cover property (@(posedge wrck) disable iff (!wrstn) $rose(wrp_in_test));
  c_extest :
  cover property (@(posedge wrck) disable iff (!wrstn) wir_instr_r == 3'b001);
  c_clamp :
  cover property (@(posedge wrck) disable iff (!wrstn) wir_instr_r == 3'b011);

endmodule

module mlg_wrapper_chk #(
    parameter NUM_CHANNELS = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    core_rst_n,
    input logic                    wrp_force,
    input logic                    wrp_in_test,
    input logic                    wrp_out_test,
    // pins
    input logic [NUM_CHANNELS-1:0] pix_tvalid,
    input logic [NUM_CHANNELS-1:0] pix_tready,
    input logic                    tlm_tvalid,
    input logic                    tlm_tready,
    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pready,
    input logic                    axi_awvalid,
    input logic                    axi_awready,
    input logic                    axi_wvalid,
    input logic                    axi_wready,
    input logic                    axi_bvalid,
    input logic                    axi_bready,
    input logic                    axi_arvalid,
    input logic                    axi_arready,
    input logic                    axi_rvalid,
    input logic                    axi_rready,
    input logic                    irq_error,
    input logic                    irq_event,
    // core side
    input logic [NUM_CHANNELS-1:0] core_pix_tvalid,
    input logic [NUM_CHANNELS-1:0] core_pix_tready,
    input logic                    core_tlm_tvalid,
    input logic                    core_tlm_tready,
    input logic                    core_apb_psel,
    input logic                    core_apb_penable,
    input logic                    core_apb_pready,
    input logic                    core_axi_awvalid,
    input logic                    core_axi_awready,
    input logic                    core_axi_wvalid,
    input logic                    core_axi_wready,
    input logic                    core_axi_bvalid,
    input logic                    core_axi_bready,
    input logic                    core_axi_arvalid,
    input logic                    core_axi_arready,
    input logic                    core_axi_rvalid,
    input logic                    core_axi_rready
);

  localparam NUM_STREAMS = NUM_CHANNELS + 7;

  // Handshakes at the pins and at the core, one bit per channel
  logic [NUM_STREAMS-1:0] pin_fire;
  logic [NUM_STREAMS-1:0] core_fire;
  logic functional;

  assign pin_fire = {
    pix_tvalid & pix_tready,
    tlm_tvalid & tlm_tready,
    apb_psel & apb_penable & apb_pready,
    axi_awvalid & axi_awready,
    axi_wvalid & axi_wready,
    axi_bvalid & axi_bready,
    axi_arvalid & axi_arready,
    axi_rvalid & axi_rready
  };
  assign core_fire = {
    core_pix_tvalid & core_pix_tready,
    core_tlm_tvalid & core_tlm_tready,
    core_apb_psel & core_apb_penable & core_apb_pready,
    core_axi_awvalid & core_axi_awready,
    core_axi_wvalid & core_axi_wready,
    core_axi_bvalid & core_axi_bready,
    core_axi_arvalid & core_axi_arready,
    core_axi_rvalid & core_axi_rready
  };
  assign functional = !wrp_in_test && !wrp_out_test;

  a_fire_both_sides :
  assert property (@(posedge clk) functional |-> pin_fire == core_fire)
  else $error("wrapper: handshake on one side only, pins %b core %b", pin_fire, core_fire);

  // Forcing
  a_force_core :
  assert property (@(posedge clk) wrp_force |->
      core_pix_tvalid == '0 && !core_tlm_tready && !core_axi_awvalid && !core_axi_wvalid &&
      !core_axi_bready && !core_axi_arvalid && !core_axi_rready)
  else $error("wrapper: a valid or ready reaches the core in W_SAFE");

  a_force_pins :
  assert property (@(posedge clk) wrp_force && !wrp_out_test |->
      pix_tready == '0 && !tlm_tvalid && !axi_awready && !axi_wready && !axi_bvalid &&
      !axi_arready && !axi_rvalid && !irq_error && !irq_event)
  else $error("wrapper: a valid, ready or interrupt reaches the pins in W_SAFE");

  // The core sees the WBR in the test instructions from the first clk pulse
  a_no_force_in_test :
  assert property (@(posedge clk) !functional |-> !wrp_force)
  else $error("wrapper: W_SAFE forcing in a test instruction");

  // Held through a core reset until the core itself leaves it
  a_force_in_reset :
  assert property (@(posedge clk) functional && !core_rst_n |-> wrp_force && !core_apb_psel)
  else $error("wrapper: forcing or APB hold released while the core is in reset");

  // APB: never take PSEL from an open access, and no access phase without
  // setup. The core ignores APB until it leaves reset, so the checks start
  // at its own synchronized reset.
  logic apb_live;
  logic core_apb_open;

  assign apb_live = core_rst_n && functional;
  assign core_apb_open = core_apb_psel && !(core_apb_penable && core_apb_pready);

  a_apb_keep_open :
  assert property (@(posedge clk) disable iff (!rst_n) apb_live && $past(
      apb_live && core_apb_open
  ) && apb_psel |-> core_apb_psel)
  else $error("wrapper: PSEL taken from an open APB access");

  // The pins may break the protocol themselves, so only an access phase that
  // the pins had prepared with PSEL counts
  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) apb_live && $past(
      apb_live && apb_psel
  ) && core_apb_psel && core_apb_penable |-> $past(
      core_apb_psel
  ))
  else $error("wrapper: APB access phase without a setup phase at the core");

  a_apb_setup_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) apb_live && $past(
      !core_rst_n
  ) |-> !(core_apb_psel && core_apb_penable))
  else $error("wrapper: APB access phase in the core's first cycle out of reset");

  c_safe_pending_stream :
  cover property (@(posedge clk) $rose(
      wrp_force
  ) && (axi_awvalid || axi_wvalid || pix_tvalid != '0));
  c_apb_replay :
  cover property (@(posedge clk) $fell(wrp_force) && apb_psel && apb_penable);

endmodule

bind mlg_wrapper_wir mlg_wrapper_wir_chk u_wir_chk (
    .wrck              (wrck),
    .wrstn             (wrstn),
    .selectwir         (selectwir),
    .capturewr         (capturewr),
    .shiftwr           (shiftwr),
    .updatewr          (updatewr),
    .wir_instr_r       (wir_instr_r),
    .wrp_wbr_shift_en  (wrp_wbr_shift_en),
    .wrp_wbr_capture_en(wrp_wbr_capture_en),
    .wrp_wbr_update_en (wrp_wbr_update_en),
    .wrp_in_test       (wrp_in_test),
    .wrp_out_test      (wrp_out_test),
    .wrp_safe_sel      (wrp_safe_sel)
);

bind mlg_wrapper mlg_wrapper_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_wrapper_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .core_rst_n      (core_rst_n),
    .wrp_force       (wrp_force),
    .wrp_in_test     (wrp_in_test),
    .wrp_out_test    (wrp_out_test),
    .pix_tvalid      (pix_tvalid),
    .pix_tready      (pix_tready),
    .tlm_tvalid      (tlm_tvalid),
    .tlm_tready      (tlm_tready),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pready      (apb_pready),
    .axi_awvalid     (axi_awvalid),
    .axi_awready     (axi_awready),
    .axi_wvalid      (axi_wvalid),
    .axi_wready      (axi_wready),
    .axi_bvalid      (axi_bvalid),
    .axi_bready      (axi_bready),
    .axi_arvalid     (axi_arvalid),
    .axi_arready     (axi_arready),
    .axi_rvalid      (axi_rvalid),
    .axi_rready      (axi_rready),
    .irq_error       (irq_error),
    .irq_event       (irq_event),
    .core_pix_tvalid (core_pix_tvalid),
    .core_pix_tready (core_pix_tready),
    .core_tlm_tvalid (core_tlm_tvalid),
    .core_tlm_tready (core_tlm_tready),
    .core_apb_psel   (core_apb_psel),
    .core_apb_penable(core_apb_penable),
    .core_apb_pready (core_apb_pready),
    .core_axi_awvalid(core_axi_awvalid),
    .core_axi_awready(core_axi_awready),
    .core_axi_wvalid (core_axi_wvalid),
    .core_axi_wready (core_axi_wready),
    .core_axi_bvalid (core_axi_bvalid),
    .core_axi_bready (core_axi_bready),
    .core_axi_arvalid(core_axi_arvalid),
    .core_axi_arready(core_axi_arready),
    .core_axi_rvalid (core_axi_rvalid),
    .core_axi_rready (core_axi_rready)
);
