// P1500 test wrapper of the compressor core. Every functional input and
// output bit of the core passes one boundary cell, inputs first, then
// outputs, in the order of the port list below. The WIR, the cells and the
// W_SAFE forcing are the detector's own units. The forcing flag also goes to
// the core, whose hold-off count stops while the handshakes are forced.
module mlg_cmp_wrapper (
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
    til_tdata,
    til_tuser,
    til_tlast,
    til_tvalid,
    til_tready,
    pkt_tdata,
    pkt_tuser,
    pkt_tlast,
    pkt_tvalid,
    pkt_tready,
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
    core_til_tdata,
    core_til_tuser,
    core_til_tlast,
    core_til_tvalid,
    core_til_tready,
    core_pkt_tdata,
    core_pkt_tuser,
    core_pkt_tlast,
    core_pkt_tvalid,
    core_pkt_tready,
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

  `include "mlg_cmp_params.vh"
  `include "mlg_cmp_regs.vh"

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
  input wire [CMP_BEAT_W-1:0] til_tdata;
  input wire til_tuser;
  input wire til_tlast;
  input wire til_tvalid;
  output wire til_tready;

  output wire [CMP_WORD_W-1:0] pkt_tdata;
  output wire pkt_tuser;
  output wire pkt_tlast;
  output wire pkt_tvalid;
  input wire pkt_tready;

  input wire [CMP_REG_ADDR_W-1:0] apb_paddr;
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
  output wire [CMP_BEAT_W-1:0] core_til_tdata;
  output wire core_til_tuser;
  output wire core_til_tlast;
  output wire core_til_tvalid;
  input wire core_til_tready;

  input wire [CMP_WORD_W-1:0] core_pkt_tdata;
  input wire core_pkt_tuser;
  input wire core_pkt_tlast;
  input wire core_pkt_tvalid;
  output wire core_pkt_tready;

  output wire [CMP_REG_ADDR_W-1:0] core_apb_paddr;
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
  localparam TIL_IN_W = CMP_BEAT_W + 3;
  localparam PKT_IN_W = 1;
  localparam APB_IN_W = CMP_REG_ADDR_W + 3 + APB_DATA_W + APB_STRB_W + APB_PROT_W;
  localparam TIL_OUT_W = 1;
  localparam PKT_OUT_W = CMP_WORD_W + 3;
  localparam APB_OUT_W = APB_DATA_W + 2;
  localparam IRQ_OUT_W = 2;
  localparam WBR_IN_W = TIL_IN_W + PKT_IN_W + APB_IN_W;
  localparam WBR_OUT_W = TIL_OUT_W + PKT_OUT_W + APB_OUT_W + IRQ_OUT_W;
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
    pkt_tready,
    til_tvalid,
    til_tlast,
    til_tuser,
    til_tdata
  };

  // Outputs in cell order, with the W_SAFE forcing of valid, ready and interrupts
  wire wrp_pass = ~wrp_safe_force;
  wire [WBR_OUT_W-1:0] wrp_core_out = {
    core_irq_event & wrp_pass,
    core_irq_error & wrp_pass,
    core_apb_pslverr,
    wrp_apb_pready_held,
    core_apb_prdata,
    core_pkt_tvalid & wrp_pass,
    core_pkt_tlast,
    core_pkt_tuser,
    core_pkt_tdata,
    core_til_tready & wrp_pass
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
  wire wrp_til_tvalid_cell;
  wire wrp_pkt_tready_cell;

  assign {
    core_apb_pprot,
    core_apb_pstrb,
    core_apb_pwdata,
    core_apb_pwrite,
    wrp_apb_penable_cell,
    wrp_apb_psel_cell,
    core_apb_paddr,
    wrp_pkt_tready_cell,
    wrp_til_tvalid_cell,
    core_til_tlast,
    core_til_tuser,
    core_til_tdata
  } = wrp_func_out[WBR_IN_W-1:0];

  assign core_til_tvalid = wrp_til_tvalid_cell & wrp_pass;
  assign core_pkt_tready = wrp_pkt_tready_cell & wrp_pass;

  // Pins
  assign {
    irq_event,
    irq_error,
    apb_pslverr,
    apb_pready,
    apb_prdata,
    pkt_tvalid,
    pkt_tlast,
    pkt_tuser,
    pkt_tdata,
    til_tready
  } = wrp_func_out[WBR_W-1:WBR_IN_W];

endmodule
