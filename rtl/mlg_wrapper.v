// P1500 test wrapper around the core's functional ports. Every functional
// input and output bit passes one boundary cell, inputs first, then outputs,
// in the order of the port list below. The test instructions switch the
// cells to their update stages directly from the WIR, while the W_SAFE
// forcing on the core side goes through mlg_wrapper_safe.
module mlg_wrapper #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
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
    pix_tdata,
    pix_tuser,
    pix_tlast,
    pix_tvalid,
    pix_tready,
    tlm_tdata,
    tlm_tlast,
    tlm_tuser,
    tlm_tvalid,
    tlm_tready,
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
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready,
    irq_error,
    irq_event,
    core_pix_tdata,
    core_pix_tuser,
    core_pix_tlast,
    core_pix_tvalid,
    core_pix_tready,
    core_tlm_tdata,
    core_tlm_tlast,
    core_tlm_tuser,
    core_tlm_tvalid,
    core_tlm_tready,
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
    core_axi_awid,
    core_axi_awaddr,
    core_axi_awlen,
    core_axi_awsize,
    core_axi_awburst,
    core_axi_awvalid,
    core_axi_awready,
    core_axi_wdata,
    core_axi_wstrb,
    core_axi_wlast,
    core_axi_wvalid,
    core_axi_wready,
    core_axi_bid,
    core_axi_bresp,
    core_axi_bvalid,
    core_axi_bready,
    core_axi_arid,
    core_axi_araddr,
    core_axi_arlen,
    core_axi_arsize,
    core_axi_arburst,
    core_axi_arvalid,
    core_axi_arready,
    core_axi_rid,
    core_axi_rdata,
    core_axi_rresp,
    core_axi_rlast,
    core_axi_rvalid,
    core_axi_rready,
    core_irq_error,
    core_irq_event
);

  `include "mlg_params.vh"
  `include "mlg_regs.vh"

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
  input wire [NUM_CHANNELS*PIX_BUS_W-1:0] pix_tdata;
  input wire [NUM_CHANNELS*PIX_USER_W-1:0] pix_tuser;
  input wire [NUM_CHANNELS-1:0] pix_tlast;
  input wire [NUM_CHANNELS-1:0] pix_tvalid;
  output wire [NUM_CHANNELS-1:0] pix_tready;

  output wire [TLM_DATA_W-1:0] tlm_tdata;
  output wire tlm_tlast;
  output wire tlm_tuser;
  output wire tlm_tvalid;
  input wire tlm_tready;

  input wire [REG_ADDR_W-1:0] apb_paddr;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [REG_DATA_W-1:0] apb_pwdata;
  input wire [APB_STRB_W-1:0] apb_pstrb;
  input wire [APB_PROT_W-1:0] apb_pprot;
  output wire [REG_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  input wire [AXI_ID_W-1:0] axi_awid;
  input wire [AXI_ADDR_W-1:0] axi_awaddr;
  input wire [AXI_LEN_W-1:0] axi_awlen;
  input wire [AXI_SIZE_W-1:0] axi_awsize;
  input wire [AXI_BURST_W-1:0] axi_awburst;
  input wire axi_awvalid;
  output wire axi_awready;
  input wire [AXI_DATA_W-1:0] axi_wdata;
  input wire [AXI_STRB_W-1:0] axi_wstrb;
  input wire axi_wlast;
  input wire axi_wvalid;
  output wire axi_wready;
  output wire [AXI_ID_W-1:0] axi_bid;
  output wire [AXI_RESP_W-1:0] axi_bresp;
  output wire axi_bvalid;
  input wire axi_bready;
  input wire [AXI_ID_W-1:0] axi_arid;
  input wire [AXI_ADDR_W-1:0] axi_araddr;
  input wire [AXI_LEN_W-1:0] axi_arlen;
  input wire [AXI_SIZE_W-1:0] axi_arsize;
  input wire [AXI_BURST_W-1:0] axi_arburst;
  input wire axi_arvalid;
  output wire axi_arready;
  output wire [AXI_ID_W-1:0] axi_rid;
  output wire [AXI_DATA_W-1:0] axi_rdata;
  output wire [AXI_RESP_W-1:0] axi_rresp;
  output wire axi_rlast;
  output wire axi_rvalid;
  input wire axi_rready;

  output wire irq_error;
  output wire irq_event;

  // Core side
  output wire [NUM_CHANNELS*PIX_BUS_W-1:0] core_pix_tdata;
  output wire [NUM_CHANNELS*PIX_USER_W-1:0] core_pix_tuser;
  output wire [NUM_CHANNELS-1:0] core_pix_tlast;
  output wire [NUM_CHANNELS-1:0] core_pix_tvalid;
  input wire [NUM_CHANNELS-1:0] core_pix_tready;

  input wire [TLM_DATA_W-1:0] core_tlm_tdata;
  input wire core_tlm_tlast;
  input wire core_tlm_tuser;
  input wire core_tlm_tvalid;
  output wire core_tlm_tready;

  output wire [REG_ADDR_W-1:0] core_apb_paddr;
  output wire core_apb_psel;
  output wire core_apb_penable;
  output wire core_apb_pwrite;
  output wire [REG_DATA_W-1:0] core_apb_pwdata;
  output wire [APB_STRB_W-1:0] core_apb_pstrb;
  output wire [APB_PROT_W-1:0] core_apb_pprot;
  input wire [REG_DATA_W-1:0] core_apb_prdata;
  input wire core_apb_pready;
  input wire core_apb_pslverr;

  output wire [AXI_ID_W-1:0] core_axi_awid;
  output wire [AXI_ADDR_W-1:0] core_axi_awaddr;
  output wire [AXI_LEN_W-1:0] core_axi_awlen;
  output wire [AXI_SIZE_W-1:0] core_axi_awsize;
  output wire [AXI_BURST_W-1:0] core_axi_awburst;
  output wire core_axi_awvalid;
  input wire core_axi_awready;
  output wire [AXI_DATA_W-1:0] core_axi_wdata;
  output wire [AXI_STRB_W-1:0] core_axi_wstrb;
  output wire core_axi_wlast;
  output wire core_axi_wvalid;
  input wire core_axi_wready;
  input wire [AXI_ID_W-1:0] core_axi_bid;
  input wire [AXI_RESP_W-1:0] core_axi_bresp;
  input wire core_axi_bvalid;
  output wire core_axi_bready;
  output wire [AXI_ID_W-1:0] core_axi_arid;
  output wire [AXI_ADDR_W-1:0] core_axi_araddr;
  output wire [AXI_LEN_W-1:0] core_axi_arlen;
  output wire [AXI_SIZE_W-1:0] core_axi_arsize;
  output wire [AXI_BURST_W-1:0] core_axi_arburst;
  output wire core_axi_arvalid;
  input wire core_axi_arready;
  input wire [AXI_ID_W-1:0] core_axi_rid;
  input wire [AXI_DATA_W-1:0] core_axi_rdata;
  input wire [AXI_RESP_W-1:0] core_axi_rresp;
  input wire core_axi_rlast;
  input wire core_axi_rvalid;
  output wire core_axi_rready;

  input wire core_irq_error;
  input wire core_irq_event;

  localparam NC = NUM_CHANNELS;

  // Boundary cells per port group. The constants count the single-bit
  // valid, ready, last, select and enable signals of each group.
  localparam AXI_ADDRESS_IN_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + 1;
  localparam PIX_IN_W = NC * (PIX_BUS_W + PIX_USER_W + 2);
  localparam TLM_IN_W = 1;
  localparam APB_IN_W = REG_ADDR_W + REG_DATA_W + APB_STRB_W + APB_PROT_W + 3;
  localparam AXI_IN_W = 2 * AXI_ADDRESS_IN_W + AXI_DATA_W + AXI_STRB_W + 4;
  localparam PIX_OUT_W = NC;
  localparam TLM_OUT_W = TLM_DATA_W + 3;
  localparam APB_OUT_W = REG_DATA_W + 2;
  localparam AXI_OUT_W = 2 * AXI_ID_W + 2 * AXI_RESP_W + AXI_DATA_W + 6;
  localparam IRQ_OUT_W = 2;
  localparam WBR_IN_W = PIX_IN_W + TLM_IN_W + APB_IN_W + AXI_IN_W;
  localparam WBR_OUT_W = PIX_OUT_W + TLM_OUT_W + APB_OUT_W + AXI_OUT_W + IRQ_OUT_W;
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
  wire wrp_force;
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
      .wrp_force       (wrp_force),
      .apb_psel_core   (core_apb_psel),
      .apb_penable_core(core_apb_penable),
      .apb_pready_pin  (wrp_apb_pready_held)
  );

  // Inputs in cell order, bit 0 nearest wsi
  wire [WBR_IN_W-1:0] wrp_pin_in = {
    axi_rready,
    axi_arvalid,
    axi_arburst,
    axi_arsize,
    axi_arlen,
    axi_araddr,
    axi_arid,
    axi_bready,
    axi_wvalid,
    axi_wlast,
    axi_wstrb,
    axi_wdata,
    axi_awvalid,
    axi_awburst,
    axi_awsize,
    axi_awlen,
    axi_awaddr,
    axi_awid,
    apb_pprot,
    apb_pstrb,
    apb_pwdata,
    apb_pwrite,
    apb_penable,
    apb_psel,
    apb_paddr,
    tlm_tready,
    pix_tvalid,
    pix_tlast,
    pix_tuser,
    pix_tdata
  };

  // Outputs in cell order, with the W_SAFE forcing of valid, ready and interrupts
  wire wrp_pass = ~wrp_force;
  wire [WBR_OUT_W-1:0] wrp_core_out = {
    core_irq_event & wrp_pass,
    core_irq_error & wrp_pass,
    core_axi_rvalid & wrp_pass,
    core_axi_rlast,
    core_axi_rresp,
    core_axi_rdata,
    core_axi_rid,
    core_axi_arready & wrp_pass,
    core_axi_bvalid & wrp_pass,
    core_axi_bresp,
    core_axi_bid,
    core_axi_wready & wrp_pass,
    core_axi_awready & wrp_pass,
    core_apb_pslverr,
    wrp_apb_pready_held,
    core_apb_prdata,
    core_tlm_tvalid & wrp_pass,
    core_tlm_tuser,
    core_tlm_tlast,
    core_tlm_tdata,
    core_pix_tready & {NC{wrp_pass}}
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
  wire [NC-1:0] wrp_pix_tvalid_cell;
  wire wrp_tlm_tready_cell;
  wire wrp_axi_awvalid_cell;
  wire wrp_axi_wvalid_cell;
  wire wrp_axi_bready_cell;
  wire wrp_axi_arvalid_cell;
  wire wrp_axi_rready_cell;

  assign {
    wrp_axi_rready_cell,
    wrp_axi_arvalid_cell,
    core_axi_arburst,
    core_axi_arsize,
    core_axi_arlen,
    core_axi_araddr,
    core_axi_arid,
    wrp_axi_bready_cell,
    wrp_axi_wvalid_cell,
    core_axi_wlast,
    core_axi_wstrb,
    core_axi_wdata,
    wrp_axi_awvalid_cell,
    core_axi_awburst,
    core_axi_awsize,
    core_axi_awlen,
    core_axi_awaddr,
    core_axi_awid,
    core_apb_pprot,
    core_apb_pstrb,
    core_apb_pwdata,
    core_apb_pwrite,
    wrp_apb_penable_cell,
    wrp_apb_psel_cell,
    core_apb_paddr,
    wrp_tlm_tready_cell,
    wrp_pix_tvalid_cell,
    core_pix_tlast,
    core_pix_tuser,
    core_pix_tdata
  } = wrp_func_out[WBR_IN_W-1:0];

  assign core_pix_tvalid = wrp_pix_tvalid_cell & {NC{wrp_pass}};
  assign core_tlm_tready = wrp_tlm_tready_cell & wrp_pass;
  assign core_axi_awvalid = wrp_axi_awvalid_cell & wrp_pass;
  assign core_axi_wvalid = wrp_axi_wvalid_cell & wrp_pass;
  assign core_axi_bready = wrp_axi_bready_cell & wrp_pass;
  assign core_axi_arvalid = wrp_axi_arvalid_cell & wrp_pass;
  assign core_axi_rready = wrp_axi_rready_cell & wrp_pass;

  // Pins
  assign {
    irq_event,
    irq_error,
    axi_rvalid,
    axi_rlast,
    axi_rresp,
    axi_rdata,
    axi_rid,
    axi_arready,
    axi_bvalid,
    axi_bresp,
    axi_bid,
    axi_wready,
    axi_awready,
    apb_pslverr,
    apb_pready,
    apb_prdata,
    tlm_tvalid,
    tlm_tuser,
    tlm_tlast,
    tlm_tdata,
    pix_tready
  } = wrp_func_out[WBR_W-1:WBR_IN_W];

endmodule
