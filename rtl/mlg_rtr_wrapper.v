// P1500 test wrapper of the router core. Every functional bit of the core
// passes one boundary cell of the shared chain, inputs first, then outputs,
// in the order of the port list below and each bus from bit 0. The WIR and
// W_SAFE forcing are the detector's own units, and the forcing flag also
// goes to the core, whose hold-off counts stop under it.
module mlg_rtr_wrapper #(
    parameter RTR_INPUTS  = 4,
    parameter RTR_OUTPUTS = 2
) (
    clk,
    rst_n,
    core_rst_n,
    wrck,
    wrstn,
    wsi,
    wso,
    selectwir,
    capturewr,
    shiftwr,
    updatewr,
    rin_tdata,
    rin_tuser,
    rin_tlast,
    rin_tvalid,
    rin_tready,
    rout_tdata,
    rout_tuser,
    rout_tlast,
    rout_tvalid,
    rout_tready,
    apb_paddr,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_error,
    irq_event,
    wrp_force,
    core_rin_tdata,
    core_rin_tuser,
    core_rin_tlast,
    core_rin_tvalid,
    core_rin_tready,
    core_rout_tdata,
    core_rout_tuser,
    core_rout_tlast,
    core_rout_tvalid,
    core_rout_tready,
    core_apb_paddr,
    core_apb_psel,
    core_apb_penable,
    core_apb_pwrite,
    core_apb_pwdata,
    core_apb_pstrb,
    core_apb_pprot,
    core_apb_prdata,
    core_apb_pready,
    core_apb_pslverr,
    core_irq_error,
    core_irq_event
);

  `include "mlg_rtr_params.vh"
  `include "mlg_rtr_regs.vh"

  localparam IN = RTR_INPUTS;
  localparam OUT = RTR_OUTPUTS;
  localparam APB_DATA_W = 32;
  localparam APB_STRB_W = 4;
  localparam APB_PROT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire core_rst_n;

  // Wrapper serial port
  input wire wrck;
  input wire wrstn;
  input wire wsi;
  output wire wso;
  input wire selectwir;
  input wire capturewr;
  input wire shiftwr;
  input wire updatewr;

  // Pins
  input wire [IN*RTR_WORD_W-1:0] rin_tdata;
  input wire [IN-1:0] rin_tuser;
  input wire [IN-1:0] rin_tlast;
  input wire [IN-1:0] rin_tvalid;
  output wire [IN-1:0] rin_tready;

  output wire [OUT*RTR_WORD_W-1:0] rout_tdata;
  output wire [OUT*RTR_OUT_USER_W-1:0] rout_tuser;
  output wire [OUT-1:0] rout_tlast;
  output wire [OUT-1:0] rout_tvalid;
  input wire [OUT-1:0] rout_tready;

  input wire [RTR_REG_ADDR_W-1:0] apb_paddr;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_STRB_W-1:0] apb_pstrb;
  input wire [APB_PROT_W-1:0] apb_pprot;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  output wire irq_error;
  output wire irq_event;

  // W_SAFE forcing in force, for the core
  output wire wrp_force;

  // Core side
  output wire [IN*RTR_WORD_W-1:0] core_rin_tdata;
  output wire [IN-1:0] core_rin_tuser;
  output wire [IN-1:0] core_rin_tlast;
  output wire [IN-1:0] core_rin_tvalid;
  input wire [IN-1:0] core_rin_tready;

  input wire [OUT*RTR_WORD_W-1:0] core_rout_tdata;
  input wire [OUT*RTR_OUT_USER_W-1:0] core_rout_tuser;
  input wire [OUT-1:0] core_rout_tlast;
  input wire [OUT-1:0] core_rout_tvalid;
  output wire [OUT-1:0] core_rout_tready;

  output wire [RTR_REG_ADDR_W-1:0] core_apb_paddr;
  output wire core_apb_psel;
  output wire core_apb_penable;
  output wire core_apb_pwrite;
  output wire [APB_DATA_W-1:0] core_apb_pwdata;
  output wire [APB_STRB_W-1:0] core_apb_pstrb;
  output wire [APB_PROT_W-1:0] core_apb_pprot;
  input wire [APB_DATA_W-1:0] core_apb_prdata;
  input wire core_apb_pready;
  input wire core_apb_pslverr;

  input wire core_irq_error;
  input wire core_irq_event;

  // Boundary cells per port group. The constants count the single-bit
  // user, last, valid, ready, select and enable signals of each group.
  localparam RIN_IN_W = IN * (RTR_WORD_W + 3);
  localparam ROUT_IN_W = OUT;
  localparam APB_IN_W = RTR_REG_ADDR_W + 3 + APB_DATA_W + APB_STRB_W + APB_PROT_W;
  localparam RIN_OUT_W = IN;
  localparam ROUT_OUT_W = OUT * (RTR_WORD_W + RTR_OUT_USER_W + 2);
  localparam APB_OUT_W = APB_DATA_W + 2;
  localparam IRQ_OUT_W = 2;
  localparam WBR_IN_W = RIN_IN_W + ROUT_IN_W + APB_IN_W;
  localparam WBR_OUT_W = RIN_OUT_W + ROUT_OUT_W + APB_OUT_W + IRQ_OUT_W;
  localparam WBR_W = WBR_IN_W + WBR_OUT_W;

  // Instruction decode and serial output
  wire wrp_wbr_shift_en;
  wire wrp_wbr_capture_en;
  wire wrp_wbr_update_en;
  wire wrp_in_test;
  wire wrp_out_test;
  wire wrp_safe_sel;
  wire wrp_scan_out;

  mlg_wrapper_wir u_wir (
      .wrck              (wrck),
      .wrstn             (wrstn),
      .wsi               (wsi),
      .selectwir         (selectwir),
      .capturewr         (capturewr),
      .shiftwr           (shiftwr),
      .updatewr          (updatewr),
      .wbr_scan_out      (wrp_scan_out),
      .wso               (wso),
      .wrp_wbr_shift_en  (wrp_wbr_shift_en),
      .wrp_wbr_capture_en(wrp_wbr_capture_en),
      .wrp_wbr_update_en (wrp_wbr_update_en),
      .wrp_in_test       (wrp_in_test),
      .wrp_out_test      (wrp_out_test),
      .wrp_safe_sel      (wrp_safe_sel)
  );

  // W_SAFE forcing
  wire wrp_safe_force;
  wire wrp_apb_psel_cell;
  wire wrp_apb_penable_cell;
  wire wrp_apb_pready_held;

  wire wrp_test_sel = wrp_in_test | wrp_out_test;

  mlg_wrapper_safe u_safe (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_rst_n      (core_rst_n),
      .wrp_safe_sel    (wrp_safe_sel),
      .wrp_test_sel    (wrp_test_sel),
      .apb_psel_pin    (wrp_apb_psel_cell),
      .apb_penable_pin (wrp_apb_penable_cell),
      .apb_pready_core (core_apb_pready),
      .wrp_force       (wrp_safe_force),
      .apb_psel_core   (core_apb_psel),
      .apb_penable_core(core_apb_penable),
      .apb_pready_pin  (wrp_apb_pready_held)
  );

  assign wrp_force = wrp_safe_force;

  // Inputs in cell order, bit 0 nearest wsi
  wire [WBR_IN_W-1:0] wrp_pin_in = {
    apb_pprot,
    apb_pstrb,
    apb_pwdata,
    apb_pwrite,
    apb_penable,
    apb_psel,
    apb_paddr,
    rout_tready,
    rin_tvalid,
    rin_tlast,
    rin_tuser,
    rin_tdata
  };

  // Outputs in cell order, with the W_SAFE forcing of valid, ready and interrupts
  wire wrp_pass = ~wrp_safe_force;
  wire [WBR_OUT_W-1:0] wrp_core_out = {
    core_irq_event & wrp_pass,
    core_irq_error & wrp_pass,
    core_apb_pslverr,
    wrp_apb_pready_held,
    core_apb_prdata,
    core_rout_tvalid & {OUT{wrp_pass}},
    core_rout_tlast,
    core_rout_tuser,
    core_rout_tdata,
    core_rin_tready & {IN{wrp_pass}}
  };

  // Boundary register
  wire [WBR_W-1:0] wrp_func_in = {wrp_core_out, wrp_pin_in};
  wire [WBR_W-1:0] wrp_func_out;

  mlg_wrapper_chain #(
      .IN_W (WBR_IN_W),
      .OUT_W(WBR_OUT_W)
  ) u_chain (
      .wrck          (wrck),
      .wrstn         (wrstn),
      .wbr_scan_in   (wsi),
      .wbr_shift_en  (wrp_wbr_shift_en),
      .wbr_capture_en(wrp_wbr_capture_en),
      .wbr_update_en (wrp_wbr_update_en),
      .wbr_in_test   (wrp_in_test),
      .wbr_out_test  (wrp_out_test),
      .wbr_func_in   (wrp_func_in),
      .wbr_func_out  (wrp_func_out),
      .wbr_scan_out  (wrp_scan_out)
  );

  // Core inputs
  wire [ IN-1:0] wrp_rin_tvalid_cell;
  wire [OUT-1:0] wrp_rout_tready_cell;

  assign {
    core_apb_pprot,
    core_apb_pstrb,
    core_apb_pwdata,
    core_apb_pwrite,
    wrp_apb_penable_cell,
    wrp_apb_psel_cell,
    core_apb_paddr,
    wrp_rout_tready_cell,
    wrp_rin_tvalid_cell,
    core_rin_tlast,
    core_rin_tuser,
    core_rin_tdata
  } = wrp_func_out[WBR_IN_W-1:0];

  assign core_rin_tvalid = wrp_rin_tvalid_cell & {IN{wrp_pass}};
  assign core_rout_tready = wrp_rout_tready_cell & {OUT{wrp_pass}};

  // Pins
  assign {
    irq_event,
    irq_error,
    apb_pslverr,
    apb_pready,
    apb_prdata,
    rout_tvalid,
    rout_tlast,
    rout_tuser,
    rout_tdata,
    rin_tready
  } = wrp_func_out[WBR_W-1:WBR_IN_W];

endmodule
