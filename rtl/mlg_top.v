// Malegaon-AD block: mlg_core inside the P1500 test wrapper
module mlg_top #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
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
    wrck,
    wrstn,
    wsi,
    wso,
    selectwir,
    capturewr,
    shiftwr,
    updatewr
);

  `include "mlg_params.vh"
  `include "mlg_regs.vh"

  input wire clk;
  input wire rst_n;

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

  // Wrapper serial port
  input wire wrck;
  input wire wrstn;
  input wire wsi;
  output wire wso;
  input wire selectwir;
  input wire capturewr;
  input wire shiftwr;
  input wire updatewr;

  // Core reset. The core and the wrapper's W_SAFE logic take the same
  // synchronized release, so the wrapper never lets an APB access through to
  // a core that is still in reset.
  wire core_rst_n;

  mlg_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(core_rst_n)
  );

  // Core side of the boundary cells
  wire [NUM_CHANNELS*PIX_BUS_W-1:0] core_pix_tdata;
  wire [NUM_CHANNELS*PIX_USER_W-1:0] core_pix_tuser;
  wire [NUM_CHANNELS-1:0] core_pix_tlast;
  wire [NUM_CHANNELS-1:0] core_pix_tvalid;
  wire [NUM_CHANNELS-1:0] core_pix_tready;
  wire [TLM_DATA_W-1:0] core_tlm_tdata;
  wire core_tlm_tlast;
  wire core_tlm_tuser;
  wire core_tlm_tvalid;
  wire core_tlm_tready;
  wire [REG_ADDR_W-1:0] core_apb_paddr;
  wire core_apb_psel;
  wire core_apb_penable;
  wire core_apb_pwrite;
  wire [REG_DATA_W-1:0] core_apb_pwdata;
  wire [APB_STRB_W-1:0] core_apb_pstrb;
  wire [APB_PROT_W-1:0] core_apb_pprot;
  wire [REG_DATA_W-1:0] core_apb_prdata;
  wire core_apb_pready;
  wire core_apb_pslverr;
  wire [AXI_ID_W-1:0] core_axi_awid;
  wire [AXI_ADDR_W-1:0] core_axi_awaddr;
  wire [AXI_LEN_W-1:0] core_axi_awlen;
  wire [AXI_SIZE_W-1:0] core_axi_awsize;
  wire [AXI_BURST_W-1:0] core_axi_awburst;
  wire core_axi_awvalid;
  wire core_axi_awready;
  wire [AXI_DATA_W-1:0] core_axi_wdata;
  wire [AXI_STRB_W-1:0] core_axi_wstrb;
  wire core_axi_wlast;
  wire core_axi_wvalid;
  wire core_axi_wready;
  wire [AXI_ID_W-1:0] core_axi_bid;
  wire [AXI_RESP_W-1:0] core_axi_bresp;
  wire core_axi_bvalid;
  wire core_axi_bready;
  wire [AXI_ID_W-1:0] core_axi_arid;
  wire [AXI_ADDR_W-1:0] core_axi_araddr;
  wire [AXI_LEN_W-1:0] core_axi_arlen;
  wire [AXI_SIZE_W-1:0] core_axi_arsize;
  wire [AXI_BURST_W-1:0] core_axi_arburst;
  wire core_axi_arvalid;
  wire core_axi_arready;
  wire [AXI_ID_W-1:0] core_axi_rid;
  wire [AXI_DATA_W-1:0] core_axi_rdata;
  wire [AXI_RESP_W-1:0] core_axi_rresp;
  wire core_axi_rlast;
  wire core_axi_rvalid;
  wire core_axi_rready;
  wire core_irq_error;
  wire core_irq_event;

  mlg_core #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_core (
      .clk(clk),
      .rst_n(core_rst_n),
      .pix_tdata(core_pix_tdata),
      .pix_tuser(core_pix_tuser),
      .pix_tlast(core_pix_tlast),
      .pix_tvalid(core_pix_tvalid),
      .pix_tready(core_pix_tready),
      .tlm_tdata(core_tlm_tdata),
      .tlm_tlast(core_tlm_tlast),
      .tlm_tuser(core_tlm_tuser),
      .tlm_tvalid(core_tlm_tvalid),
      .tlm_tready(core_tlm_tready),
      .apb_paddr(core_apb_paddr),
      .apb_psel(core_apb_psel),
      .apb_penable(core_apb_penable),
      .apb_pwrite(core_apb_pwrite),
      .apb_pwdata(core_apb_pwdata),
      .apb_pstrb(core_apb_pstrb),
      .apb_pprot(core_apb_pprot),
      .apb_prdata(core_apb_prdata),
      .apb_pready(core_apb_pready),
      .apb_pslverr(core_apb_pslverr),
      .axi_awid(core_axi_awid),
      .axi_awaddr(core_axi_awaddr),
      .axi_awlen(core_axi_awlen),
      .axi_awsize(core_axi_awsize),
      .axi_awburst(core_axi_awburst),
      .axi_awvalid(core_axi_awvalid),
      .axi_awready(core_axi_awready),
      .axi_wdata(core_axi_wdata),
      .axi_wstrb(core_axi_wstrb),
      .axi_wlast(core_axi_wlast),
      .axi_wvalid(core_axi_wvalid),
      .axi_wready(core_axi_wready),
      .axi_bid(core_axi_bid),
      .axi_bresp(core_axi_bresp),
      .axi_bvalid(core_axi_bvalid),
      .axi_bready(core_axi_bready),
      .axi_arid(core_axi_arid),
      .axi_araddr(core_axi_araddr),
      .axi_arlen(core_axi_arlen),
      .axi_arsize(core_axi_arsize),
      .axi_arburst(core_axi_arburst),
      .axi_arvalid(core_axi_arvalid),
      .axi_arready(core_axi_arready),
      .axi_rid(core_axi_rid),
      .axi_rdata(core_axi_rdata),
      .axi_rresp(core_axi_rresp),
      .axi_rlast(core_axi_rlast),
      .axi_rvalid(core_axi_rvalid),
      .axi_rready(core_axi_rready),
      .irq_error(core_irq_error),
      .irq_event(core_irq_event)
  );

  mlg_wrapper #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_wrapper (
      .clk(clk),
      .rst_n(rst_n),
      .core_rst_n(core_rst_n),
      .wrck(wrck),
      .wrstn(wrstn),
      .wsi(wsi),
      .wso(wso),
      .selectwir(selectwir),
      .capturewr(capturewr),
      .shiftwr(shiftwr),
      .updatewr(updatewr),
      .pix_tdata(pix_tdata),
      .pix_tuser(pix_tuser),
      .pix_tlast(pix_tlast),
      .pix_tvalid(pix_tvalid),
      .pix_tready(pix_tready),
      .tlm_tdata(tlm_tdata),
      .tlm_tlast(tlm_tlast),
      .tlm_tuser(tlm_tuser),
      .tlm_tvalid(tlm_tvalid),
      .tlm_tready(tlm_tready),
      .apb_paddr(apb_paddr),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .irq_error(irq_error),
      .irq_event(irq_event),
      .core_pix_tdata(core_pix_tdata),
      .core_pix_tuser(core_pix_tuser),
      .core_pix_tlast(core_pix_tlast),
      .core_pix_tvalid(core_pix_tvalid),
      .core_pix_tready(core_pix_tready),
      .core_tlm_tdata(core_tlm_tdata),
      .core_tlm_tlast(core_tlm_tlast),
      .core_tlm_tuser(core_tlm_tuser),
      .core_tlm_tvalid(core_tlm_tvalid),
      .core_tlm_tready(core_tlm_tready),
      .core_apb_paddr(core_apb_paddr),
      .core_apb_psel(core_apb_psel),
      .core_apb_penable(core_apb_penable),
      .core_apb_pwrite(core_apb_pwrite),
      .core_apb_pwdata(core_apb_pwdata),
      .core_apb_pstrb(core_apb_pstrb),
      .core_apb_pprot(core_apb_pprot),
      .core_apb_prdata(core_apb_prdata),
      .core_apb_pready(core_apb_pready),
      .core_apb_pslverr(core_apb_pslverr),
      .core_axi_awid(core_axi_awid),
      .core_axi_awaddr(core_axi_awaddr),
      .core_axi_awlen(core_axi_awlen),
      .core_axi_awsize(core_axi_awsize),
      .core_axi_awburst(core_axi_awburst),
      .core_axi_awvalid(core_axi_awvalid),
      .core_axi_awready(core_axi_awready),
      .core_axi_wdata(core_axi_wdata),
      .core_axi_wstrb(core_axi_wstrb),
      .core_axi_wlast(core_axi_wlast),
      .core_axi_wvalid(core_axi_wvalid),
      .core_axi_wready(core_axi_wready),
      .core_axi_bid(core_axi_bid),
      .core_axi_bresp(core_axi_bresp),
      .core_axi_bvalid(core_axi_bvalid),
      .core_axi_bready(core_axi_bready),
      .core_axi_arid(core_axi_arid),
      .core_axi_araddr(core_axi_araddr),
      .core_axi_arlen(core_axi_arlen),
      .core_axi_arsize(core_axi_arsize),
      .core_axi_arburst(core_axi_arburst),
      .core_axi_arvalid(core_axi_arvalid),
      .core_axi_arready(core_axi_arready),
      .core_axi_rid(core_axi_rid),
      .core_axi_rdata(core_axi_rdata),
      .core_axi_rresp(core_axi_rresp),
      .core_axi_rlast(core_axi_rlast),
      .core_axi_rvalid(core_axi_rvalid),
      .core_axi_rready(core_axi_rready),
      .core_irq_error(core_irq_error),
      .core_irq_event(core_irq_event)
  );

endmodule
