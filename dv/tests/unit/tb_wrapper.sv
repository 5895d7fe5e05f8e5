// Unit test of the P1500 test wrapper around a stand-in core
`timescale 1ns / 1ps

module tb;

  localparam NC = 4;
  localparam IN_W = 20 * NC + 203;
  localparam OUT_W = NC + 153;
  localparam WBR_L = IN_W + OUT_W;
  localparam NUM_STREAMS = NC + 6;

  localparam [2:0] OP_BYPASS = 3'b000;
  localparam [2:0] OP_EXTEST = 3'b001;
  localparam [2:0] OP_PRELOAD = 3'b010;
  localparam [2:0] OP_CLAMP = 3'b011;
  localparam [2:0] OP_SAFE = 3'b100;
  localparam [2:0] OP_INTEST = 3'b101;

  localparam real CLK_HALF = 5.208;
  localparam real WRCK_HALF = 20.0;
  localparam SAFE_ROUNDS = 60;
  localparam WATCHDOG_NS = 4_000_000;

  // Handshake bits in the WBR order of the interface specification
  localparam [IN_W-1:0] IN_HS = (IN_W'(4'hF) << 76) | (IN_W'(1) << 80) | (IN_W'(1) << 170) |
      (IN_W'(1) << 244) | (IN_W'(1) << 245) | (IN_W'(1) << 281) | (IN_W'(1) << 282);
  localparam [OUT_W-1:0] OUT_HS = OUT_W'(4'hF) | (OUT_W'(1) << 38) | (OUT_W'(1) << 73) |
      (OUT_W'(1) << 74) | (OUT_W'(1) << 81) | (OUT_W'(1) << 82) | (OUT_W'(1) << 154) |
      (OUT_W'(1) << 155) | (OUT_W'(1) << 156);

  reg clk_free = 1'b0;
  bit clk_stopped = 1'b0;
  reg clk_pulse = 1'b0;
  wire clk = clk_stopped ? clk_pulse : clk_free;
  reg rst_n = 1'b0;
  wire core_rst_n;
  reg wrck = 1'b0;
  reg wrstn = 1'b0;
  reg wsi = 1'b0;
  reg selectwir = 1'b0;
  reg capturewr = 1'b0;
  reg shiftwr = 1'b0;
  reg updatewr = 1'b0;
  wire wso;

  // Pins
  reg [16*NC-1:0] pix_tdata;
  reg [2*NC-1:0] pix_tuser;
  reg [NC-1:0] pix_tlast;
  reg [NC-1:0] pix_tvalid;
  wire [NC-1:0] pix_tready;
  wire [31:0] tlm_tdata;
  wire tlm_tlast;
  wire tlm_tuser;
  wire tlm_tvalid;
  reg tlm_tready;
  reg [11:0] apb_paddr;
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [31:0] apb_pwdata;
  reg [3:0] apb_pstrb;
  reg [2:0] apb_pprot;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  reg [3:0] axi_awid;
  reg [17:0] axi_awaddr;
  reg [7:0] axi_awlen;
  reg [2:0] axi_awsize;
  reg [1:0] axi_awburst;
  reg axi_awvalid;
  wire axi_awready;
  reg [63:0] axi_wdata;
  reg [7:0] axi_wstrb;
  reg axi_wlast;
  reg axi_wvalid;
  wire axi_wready;
  wire [3:0] axi_bid;
  wire [1:0] axi_bresp;
  wire axi_bvalid;
  reg axi_bready;
  reg [3:0] axi_arid;
  reg [17:0] axi_araddr;
  reg [7:0] axi_arlen;
  reg [2:0] axi_arsize;
  reg [1:0] axi_arburst;
  reg axi_arvalid;
  wire axi_arready;
  wire [3:0] axi_rid;
  wire [63:0] axi_rdata;
  wire [1:0] axi_rresp;
  wire axi_rlast;
  wire axi_rvalid;
  reg axi_rready;
  wire irq_error;
  wire irq_event;

  // Stand-in core
  wire [16*NC-1:0] core_pix_tdata;
  wire [2*NC-1:0] core_pix_tuser;
  wire [NC-1:0] core_pix_tlast;
  wire [NC-1:0] core_pix_tvalid;
  reg [NC-1:0] core_pix_tready;
  reg [31:0] core_tlm_tdata;
  reg core_tlm_tlast;
  reg core_tlm_tuser;
  reg core_tlm_tvalid;
  wire core_tlm_tready;
  wire [11:0] core_apb_paddr;
  wire core_apb_psel;
  wire core_apb_penable;
  wire core_apb_pwrite;
  wire [31:0] core_apb_pwdata;
  wire [3:0] core_apb_pstrb;
  wire [2:0] core_apb_pprot;
  reg [31:0] core_apb_prdata;
  reg core_apb_pready;
  reg core_apb_pslverr;
  wire [3:0] core_axi_awid;
  wire [17:0] core_axi_awaddr;
  wire [7:0] core_axi_awlen;
  wire [2:0] core_axi_awsize;
  wire [1:0] core_axi_awburst;
  wire core_axi_awvalid;
  reg core_axi_awready;
  wire [63:0] core_axi_wdata;
  wire [7:0] core_axi_wstrb;
  wire core_axi_wlast;
  wire core_axi_wvalid;
  reg core_axi_wready;
  reg [3:0] core_axi_bid;
  reg [1:0] core_axi_bresp;
  reg core_axi_bvalid;
  wire core_axi_bready;
  wire [3:0] core_axi_arid;
  wire [17:0] core_axi_araddr;
  wire [7:0] core_axi_arlen;
  wire [2:0] core_axi_arsize;
  wire [1:0] core_axi_arburst;
  wire core_axi_arvalid;
  reg core_axi_arready;
  reg [3:0] core_axi_rid;
  reg [63:0] core_axi_rdata;
  reg [1:0] core_axi_rresp;
  reg core_axi_rlast;
  reg core_axi_rvalid;
  wire core_axi_rready;
  reg core_irq_error;
  reg core_irq_event;

  int errors = 0;
  logic [2:0] shifted_opcode = OP_BYPASS;
  bit small_wso_bit;

  always #(CLK_HALF) clk_free = ~clk_free;
  initial begin
    #1.3;
    forever #(WRCK_HALF) wrck = ~wrck;
  end

  mlg_wrapper #(
      .NUM_CHANNELS(NC)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_rst_n      (core_rst_n),
      .wrck            (wrck),
      .wrstn           (wrstn),
      .wsi             (wsi),
      .wso             (wso),
      .selectwir       (selectwir),
      .capturewr       (capturewr),
      .shiftwr         (shiftwr),
      .updatewr        (updatewr),
      .pix_tdata       (pix_tdata),
      .pix_tuser       (pix_tuser),
      .pix_tlast       (pix_tlast),
      .pix_tvalid      (pix_tvalid),
      .pix_tready      (pix_tready),
      .tlm_tdata       (tlm_tdata),
      .tlm_tlast       (tlm_tlast),
      .tlm_tuser       (tlm_tuser),
      .tlm_tvalid      (tlm_tvalid),
      .tlm_tready      (tlm_tready),
      .apb_paddr       (apb_paddr),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .axi_awid        (axi_awid),
      .axi_awaddr      (axi_awaddr),
      .axi_awlen       (axi_awlen),
      .axi_awsize      (axi_awsize),
      .axi_awburst     (axi_awburst),
      .axi_awvalid     (axi_awvalid),
      .axi_awready     (axi_awready),
      .axi_wdata       (axi_wdata),
      .axi_wstrb       (axi_wstrb),
      .axi_wlast       (axi_wlast),
      .axi_wvalid      (axi_wvalid),
      .axi_wready      (axi_wready),
      .axi_bid         (axi_bid),
      .axi_bresp       (axi_bresp),
      .axi_bvalid      (axi_bvalid),
      .axi_bready      (axi_bready),
      .axi_arid        (axi_arid),
      .axi_araddr      (axi_araddr),
      .axi_arlen       (axi_arlen),
      .axi_arsize      (axi_arsize),
      .axi_arburst     (axi_arburst),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .irq_error       (irq_error),
      .irq_event       (irq_event),
      .core_pix_tdata  (core_pix_tdata),
      .core_pix_tuser  (core_pix_tuser),
      .core_pix_tlast  (core_pix_tlast),
      .core_pix_tvalid (core_pix_tvalid),
      .core_pix_tready (core_pix_tready),
      .core_tlm_tdata  (core_tlm_tdata),
      .core_tlm_tlast  (core_tlm_tlast),
      .core_tlm_tuser  (core_tlm_tuser),
      .core_tlm_tvalid (core_tlm_tvalid),
      .core_tlm_tready (core_tlm_tready),
      .core_apb_paddr  (core_apb_paddr),
      .core_apb_psel   (core_apb_psel),
      .core_apb_penable(core_apb_penable),
      .core_apb_pwrite (core_apb_pwrite),
      .core_apb_pwdata (core_apb_pwdata),
      .core_apb_pstrb  (core_apb_pstrb),
      .core_apb_pprot  (core_apb_pprot),
      .core_apb_prdata (core_apb_prdata),
      .core_apb_pready (core_apb_pready),
      .core_apb_pslverr(core_apb_pslverr),
      .core_axi_awid   (core_axi_awid),
      .core_axi_awaddr (core_axi_awaddr),
      .core_axi_awlen  (core_axi_awlen),
      .core_axi_awsize (core_axi_awsize),
      .core_axi_awburst(core_axi_awburst),
      .core_axi_awvalid(core_axi_awvalid),
      .core_axi_awready(core_axi_awready),
      .core_axi_wdata  (core_axi_wdata),
      .core_axi_wstrb  (core_axi_wstrb),
      .core_axi_wlast  (core_axi_wlast),
      .core_axi_wvalid (core_axi_wvalid),
      .core_axi_wready (core_axi_wready),
      .core_axi_bid    (core_axi_bid),
      .core_axi_bresp  (core_axi_bresp),
      .core_axi_bvalid (core_axi_bvalid),
      .core_axi_bready (core_axi_bready),
      .core_axi_arid   (core_axi_arid),
      .core_axi_araddr (core_axi_araddr),
      .core_axi_arlen  (core_axi_arlen),
      .core_axi_arsize (core_axi_arsize),
      .core_axi_arburst(core_axi_arburst),
      .core_axi_arvalid(core_axi_arvalid),
      .core_axi_arready(core_axi_arready),
      .core_axi_rid    (core_axi_rid),
      .core_axi_rdata  (core_axi_rdata),
      .core_axi_rresp  (core_axi_rresp),
      .core_axi_rlast  (core_axi_rlast),
      .core_axi_rvalid (core_axi_rvalid),
      .core_axi_rready (core_axi_rready),
      .core_irq_error  (core_irq_error),
      .core_irq_event  (core_irq_event)
  );

  // Small build: one channel on channel 0 of the pins, with its outputs
  // collected in cell order
  localparam SMALL_IN_W = 223;
  localparam SMALL_OUT_W = 154;
  localparam SMALL_L = SMALL_IN_W + SMALL_OUT_W;

  wire small_wso;
  wire [SMALL_IN_W-1:0] small_core_in;
  wire [SMALL_OUT_W-1:0] small_pin_out;

  mlg_wrapper #(
      .NUM_CHANNELS(1)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .core_rst_n(core_rst_n),
      .wrck(wrck),
      .wrstn(wrstn),
      .wsi(wsi),
      .wso(small_wso),
      .selectwir(selectwir),
      .capturewr(capturewr),
      .shiftwr(shiftwr),
      .updatewr(updatewr),
      .pix_tdata(pix_tdata[15:0]),
      .pix_tuser(pix_tuser[1:0]),
      .pix_tlast(pix_tlast[0]),
      .pix_tvalid(pix_tvalid[0]),
      .pix_tready(small_pin_out[0]),
      .tlm_tdata(small_pin_out[1+:32]),
      .tlm_tlast(small_pin_out[33]),
      .tlm_tuser(small_pin_out[34]),
      .tlm_tvalid(small_pin_out[35]),
      .tlm_tready(tlm_tready),
      .apb_paddr(apb_paddr),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(small_pin_out[36+:32]),
      .apb_pready(small_pin_out[68]),
      .apb_pslverr(small_pin_out[69]),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(small_pin_out[70]),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(small_pin_out[71]),
      .axi_bid(small_pin_out[72+:4]),
      .axi_bresp(small_pin_out[76+:2]),
      .axi_bvalid(small_pin_out[78]),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(small_pin_out[79]),
      .axi_rid(small_pin_out[80+:4]),
      .axi_rdata(small_pin_out[84+:64]),
      .axi_rresp(small_pin_out[148+:2]),
      .axi_rlast(small_pin_out[150]),
      .axi_rvalid(small_pin_out[151]),
      .axi_rready(axi_rready),
      .irq_error(small_pin_out[152]),
      .irq_event(small_pin_out[153]),
      .core_pix_tdata(small_core_in[0+:16]),
      .core_pix_tuser(small_core_in[16+:2]),
      .core_pix_tlast(small_core_in[18]),
      .core_pix_tvalid(small_core_in[19]),
      .core_pix_tready(core_pix_tready[0]),
      .core_tlm_tdata(core_tlm_tdata),
      .core_tlm_tlast(core_tlm_tlast),
      .core_tlm_tuser(core_tlm_tuser),
      .core_tlm_tvalid(core_tlm_tvalid),
      .core_tlm_tready(small_core_in[20]),
      .core_apb_paddr(small_core_in[21+:12]),
      .core_apb_psel(small_core_in[33]),
      .core_apb_penable(small_core_in[34]),
      .core_apb_pwrite(small_core_in[35]),
      .core_apb_pwdata(small_core_in[36+:32]),
      .core_apb_pstrb(small_core_in[68+:4]),
      .core_apb_pprot(small_core_in[72+:3]),
      .core_apb_prdata(core_apb_prdata),
      .core_apb_pready(core_apb_pready),
      .core_apb_pslverr(core_apb_pslverr),
      .core_axi_awid(small_core_in[75+:4]),
      .core_axi_awaddr(small_core_in[79+:18]),
      .core_axi_awlen(small_core_in[97+:8]),
      .core_axi_awsize(small_core_in[105+:3]),
      .core_axi_awburst(small_core_in[108+:2]),
      .core_axi_awvalid(small_core_in[110]),
      .core_axi_awready(core_axi_awready),
      .core_axi_wdata(small_core_in[111+:64]),
      .core_axi_wstrb(small_core_in[175+:8]),
      .core_axi_wlast(small_core_in[183]),
      .core_axi_wvalid(small_core_in[184]),
      .core_axi_wready(core_axi_wready),
      .core_axi_bid(core_axi_bid),
      .core_axi_bresp(core_axi_bresp),
      .core_axi_bvalid(core_axi_bvalid),
      .core_axi_bready(small_core_in[185]),
      .core_axi_arid(small_core_in[186+:4]),
      .core_axi_araddr(small_core_in[190+:18]),
      .core_axi_arlen(small_core_in[208+:8]),
      .core_axi_arsize(small_core_in[216+:3]),
      .core_axi_arburst(small_core_in[219+:2]),
      .core_axi_arvalid(small_core_in[221]),
      .core_axi_arready(core_axi_arready),
      .core_axi_rid(core_axi_rid),
      .core_axi_rdata(core_axi_rdata),
      .core_axi_rresp(core_axi_rresp),
      .core_axi_rlast(core_axi_rlast),
      .core_axi_rvalid(core_axi_rvalid),
      .core_axi_rready(small_core_in[222]),
      .core_irq_error(core_irq_error),
      .core_irq_event(core_irq_event)
  );

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("tb_wrapper: %0t %s", $time, reason);
  endtask

  initial begin
    #(WATCHDOG_NS);
    $display("FAIL tb_wrapper: watchdog at %0t", $time);
    $fatal(1);
  end

  // Cell order, first cells from the table of the interface specification
  `define TB_PACK_IN(P) \
    v[0+:64] = P``pix_tdata; v[64+:8] = P``pix_tuser; v[72+:4] = P``pix_tlast; \
    v[76+:4] = P``pix_tvalid; v[80] = P``tlm_tready; v[81+:12] = P``apb_paddr; \
    v[93] = P``apb_psel; v[94] = P``apb_penable; v[95] = P``apb_pwrite; \
    v[96+:32] = P``apb_pwdata; v[128+:4] = P``apb_pstrb; v[132+:3] = P``apb_pprot; \
    v[135+:4] = P``axi_awid; v[139+:18] = P``axi_awaddr; v[157+:8] = P``axi_awlen; \
    v[165+:3] = P``axi_awsize; v[168+:2] = P``axi_awburst; v[170] = P``axi_awvalid; \
    v[171+:64] = P``axi_wdata; v[235+:8] = P``axi_wstrb; v[243] = P``axi_wlast; \
    v[244] = P``axi_wvalid; v[245] = P``axi_bready; v[246+:4] = P``axi_arid; \
    v[250+:18] = P``axi_araddr; v[268+:8] = P``axi_arlen; v[276+:3] = P``axi_arsize; \
    v[279+:2] = P``axi_arburst; v[281] = P``axi_arvalid; v[282] = P``axi_rready;

  `define TB_PACK_OUT(P) \
    v[0+:4] = P``pix_tready; v[4+:32] = P``tlm_tdata; v[36] = P``tlm_tlast; \
    v[37] = P``tlm_tuser; v[38] = P``tlm_tvalid; v[39+:32] = P``apb_prdata; \
    v[71] = P``apb_pready; v[72] = P``apb_pslverr; v[73] = P``axi_awready; \
    v[74] = P``axi_wready; v[75+:4] = P``axi_bid; v[79+:2] = P``axi_bresp; \
    v[81] = P``axi_bvalid; v[82] = P``axi_arready; v[83+:4] = P``axi_rid; \
    v[87+:64] = P``axi_rdata; v[151+:2] = P``axi_rresp; v[153] = P``axi_rlast; \
    v[154] = P``axi_rvalid; v[155] = P``irq_error; v[156] = P``irq_event;

  function automatic [IN_W-1:0] pin_in_vec();
    logic [IN_W-1:0] v;
    `TB_PACK_IN()
    return v;
  endfunction

  function automatic [IN_W-1:0] core_in_vec();
    logic [IN_W-1:0] v;
    `TB_PACK_IN(core_)
    return v;
  endfunction

  function automatic [OUT_W-1:0] core_out_vec();
    logic [OUT_W-1:0] v;
    `TB_PACK_OUT(core_)
    return v;
  endfunction

  function automatic [OUT_W-1:0] pin_out_vec();
    logic [OUT_W-1:0] v;
    `TB_PACK_OUT()
    return v;
  endfunction

  function automatic [IN_W-1:0] random_in();
    logic [IN_W-1:0] v;
    for (int i = 0; i < IN_W; i++) v[i] = 1'($urandom);
    return v;
  endfunction

  function automatic [OUT_W-1:0] random_out();
    logic [OUT_W-1:0] v;
    for (int i = 0; i < OUT_W; i++) v[i] = 1'($urandom);
    return v;
  endfunction

  task automatic randomize_ports();
    drive_ports(random_in(), random_out());
  endtask

  task automatic drive_ports(input logic [IN_W-1:0] pins, input logic [OUT_W-1:0] core);
    {axi_rready, axi_arvalid, axi_arburst, axi_arsize, axi_arlen, axi_araddr, axi_arid,
     axi_bready, axi_wvalid, axi_wlast, axi_wstrb, axi_wdata, axi_awvalid, axi_awburst,
     axi_awsize, axi_awlen, axi_awaddr, axi_awid, apb_pprot, apb_pstrb, apb_pwdata,
     apb_pwrite, apb_penable, apb_psel, apb_paddr, tlm_tready, pix_tvalid, pix_tlast,
     pix_tuser, pix_tdata} = pins;
    {core_irq_event, core_irq_error, core_axi_rvalid, core_axi_rlast, core_axi_rresp,
     core_axi_rdata, core_axi_rid, core_axi_arready, core_axi_bvalid, core_axi_bresp,
     core_axi_bid, core_axi_wready, core_axi_awready, core_apb_pslverr, core_apb_pready,
     core_apb_prdata, core_tlm_tvalid, core_tlm_tuser, core_tlm_tlast, core_tlm_tdata,
     core_pix_tready} = core;
  endtask

  // Functional pass-through, with the W_SAFE forcing where asked
  task automatic check_functional(input string where, input bit forced);
    logic [ IN_W-1:0] want_in;
    logic [OUT_W-1:0] want_out;
    #0.1;
    want_in  = pin_in_vec();
    want_out = core_out_vec();
    if (forced) begin
      want_in  = want_in & ~IN_HS;
      want_out = want_out & ~OUT_HS;
    end
    if (core_in_vec() !== want_in) begin
      fail($sformatf("%s: core inputs %h, expected %h", where, core_in_vec(), want_in));
    end
    if (pin_out_vec() !== want_out) begin
      fail($sformatf("%s: output pins %h, expected %h", where, pin_out_vec(), want_out));
    end
  endtask

  // Wrapper serial port: inputs change after the falling edge of wrck, and
  // the bit at wso is read there, before the rising edge that acts
  task automatic wr_cycle(input bit sel, input bit capture, input bit shift, input bit update,
                          input bit data_in, output bit data_out);
    @(negedge wrck);
    #2;
    selectwir = sel;
    capturewr = capture;
    shiftwr = shift;
    updatewr = update;
    wsi = data_in;
    data_out = wso;
    small_wso_bit = small_wso;
    @(posedge wrck);
    #2;
    capturewr = 1'b0;
    shiftwr   = 1'b0;
    updatewr  = 1'b0;
  endtask

  task automatic wr_idle(input bit sel, input int cycles);
    bit unused;
    repeat (cycles) wr_cycle(sel, 1'b0, 1'b0, 1'b0, 1'b0, unused);
  endtask

  // Load an instruction and read back the old one
  task automatic load_instr(input logic [2:0] opcode, output logic [2:0] old_opcode);
    bit out_bit;
    wr_cycle(1'b1, 1'b1, 1'b0, 1'b0, 1'b0, out_bit);
    for (int i = 0; i < 3; i++) begin
      wr_cycle(1'b1, 1'b0, 1'b1, 1'b0, opcode[i], out_bit);
      old_opcode[i] = out_bit;
    end
    shifted_opcode = opcode;
    wr_cycle(1'b1, 1'b0, 1'b0, 1'b1, 1'b0, out_bit);
    wr_idle(1'b0, 1);
  endtask

  task automatic set_instr(input logic [2:0] opcode, input logic [2:0] expected_old);
    logic [2:0] old_opcode;
    load_instr(opcode, old_opcode);
    if (old_opcode !== expected_old) begin
      fail($sformatf("WIR read back %b, expected %b", old_opcode, expected_old));
    end
  endtask

  // Shift the WBR: the bit for the last cell goes first
  task automatic shift_wbr(input logic [WBR_L-1:0] load, output logic [WBR_L-1:0] unload);
    bit out_bit;
    for (int k = 0; k < WBR_L; k++) begin
      wr_cycle(1'b0, 1'b0, 1'b1, 1'b0, load[WBR_L-1-k], out_bit);
      unload[WBR_L-1-k] = out_bit;
    end
  endtask

  task automatic capture_wbr();
    bit unused;
    wr_cycle(1'b0, 1'b1, 1'b0, 1'b0, 1'b0, unused);
  endtask

  task automatic update_wbr();
    bit unused;
    wr_cycle(1'b0, 1'b0, 1'b0, 1'b1, 1'b0, unused);
  endtask

  function automatic [WBR_L-1:0] random_wbr();
    logic [WBR_L-1:0] v;
    for (int i = 0; i < WBR_L; i++) v[i] = 1'($urandom);
    return v;
  endfunction

  // The small build's cells are the default build's without channels 1 to 3
  function automatic [SMALL_L-1:0] small_expected();
    logic [ IN_W-1:0] pins;
    logic [OUT_W-1:0] core;
    pins = pin_in_vec();
    core = core_out_vec();
    return {core[OUT_W-1:4], core[0], pins[IN_W-1:80], pins[76], pins[72], pins[65:64], pins[15:0]};
  endfunction

  task automatic shift_small(input logic [SMALL_L-1:0] load, output logic [SMALL_L-1:0] unload);
    bit unused;
    for (int k = 0; k < SMALL_L; k++) begin
      wr_cycle(1'b0, 1'b0, 1'b1, 1'b0, load[SMALL_L-1-k], unused);
      unload[SMALL_L-1-k] = small_wso_bit;
    end
  endtask

  // One-bit register between wsi and wso
  task automatic check_bypass(input string where);
    bit out_bit;
    bit previous;
    bit in_bit;
    wr_cycle(1'b0, 1'b1, 1'b0, 1'b0, 1'b0, out_bit);
    previous = 1'b0;
    for (int k = 0; k < 24; k++) begin
      in_bit = 1'($urandom);
      wr_cycle(1'b0, 1'b0, 1'b1, 1'b0, in_bit, out_bit);
      if (out_bit !== previous) fail($sformatf("%s: WBY bit %0d is %b", where, k, out_bit));
      previous = in_bit;
    end
  endtask

  // ---------------------------------------------------------------------
  // W_SAFE traffic. Every stream carries a sequence number on its data, so
  // a transfer seen on one side only shows up as a wrong number later.

  bit  traffic_on = 1'b0;
  bit  expect_safe_req = 1'b0;
  bit  expect_safe_meta = 1'b0;
  bit  expect_safe_sync = 1'b0;
  wire core_live = core_rst_n;
  wire expect_safe = expect_safe_sync || !core_live;

  // The stand-in core leaves reset through the same synchronizer as mlg_top
  // uses, which also feeds the wrapper
  mlg_reset_sync u_core_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(core_rst_n)
  );

  // W_SAFE timing rule: sampled at the first clk edge after the request
  // changes, in force after the second, and in force while the core is in
  // reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_safe_meta <= 1'b1;
      expect_safe_sync <= 1'b1;
    end else begin
      expect_safe_meta <= expect_safe_req;
      expect_safe_sync <= expect_safe_meta;
    end
  end

  always @(posedge wrck or negedge wrstn) begin
    if (!wrstn) expect_safe_req <= 1'b0;
    else if (selectwir && updatewr) expect_safe_req <= (shifted_opcode == OP_SAFE);
  end

  // Transfers per stream, counted at the sending and the receiving side
  int unsigned sent[NUM_STREAMS];
  int unsigned received[NUM_STREAMS];
  int unsigned transfers = 0;
  int unsigned safe_cycles = 0;
  int unsigned entries_under_traffic = 0;

  wire [NUM_STREAMS-1:0] pin_fire = {
    tlm_tvalid & tlm_tready,
    axi_awvalid & axi_awready,
    axi_wvalid & axi_wready,
    axi_bvalid & axi_bready,
    axi_arvalid & axi_arready,
    axi_rvalid & axi_rready,
    pix_tvalid & pix_tready
  };
  wire [NUM_STREAMS-1:0] core_fire = {
    core_tlm_tvalid & core_tlm_tready,
    core_axi_awvalid & core_axi_awready,
    core_axi_wvalid & core_axi_wready,
    core_axi_bvalid & core_axi_bready,
    core_axi_arvalid & core_axi_arready,
    core_axi_rvalid & core_axi_rready,
    core_pix_tvalid & core_pix_tready
  };
  bit [NUM_STREAMS-1:0] pin_fired = '0;
  bit [NUM_STREAMS-1:0] core_fired = '0;

  // Stream index: channels 0 to NC-1, then R, AR, B, W, AW and the downlink
  localparam S_TLM = NC + 5;
  localparam S_AW = NC + 4;
  localparam S_W = NC + 3;
  localparam S_B = NC + 2;
  localparam S_AR = NC + 1;
  localparam S_R = NC;

  function automatic bit pick(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  always @(posedge clk) begin
    if (traffic_on) begin
      // Receivers check the number of each transfer they see
      for (int c = 0; c < NC; c++) begin
        if (core_fire[c]) begin
          if (core_pix_tdata[16*c+:16] !== 16'(received[c])) begin
            fail($sformatf(
                 "pixel %0d: core got %0d, expected %0d", c, core_pix_tdata[16*c+:16], received[c]
                 ));
          end
          received[c]++;
        end
        if (pin_fire[c]) sent[c]++;
      end
      if (pin_fire[S_TLM]) begin
        if (tlm_tdata !== 32'(received[S_TLM])) fail("downlink: wrong word at the pins");
        received[S_TLM]++;
      end
      if (core_fire[S_TLM]) sent[S_TLM]++;
      if (core_fire[S_AW]) begin
        if (core_axi_awaddr !== 18'(received[S_AW])) fail("AW: wrong address at the core");
        received[S_AW]++;
      end
      if (pin_fire[S_AW]) sent[S_AW]++;
      if (core_fire[S_W]) begin
        if (core_axi_wdata !== 64'(received[S_W])) fail("W: wrong data at the core");
        received[S_W]++;
      end
      if (pin_fire[S_W]) sent[S_W]++;
      if (pin_fire[S_B]) begin
        if (axi_bid !== 4'(received[S_B])) fail("B: wrong ID at the pins");
        received[S_B]++;
      end
      if (core_fire[S_B]) sent[S_B]++;
      if (core_fire[S_AR]) begin
        if (core_axi_araddr !== 18'(received[S_AR])) fail("AR: wrong address at the core");
        received[S_AR]++;
      end
      if (pin_fire[S_AR]) sent[S_AR]++;
      if (pin_fire[S_R]) begin
        if (axi_rdata !== 64'(received[S_R])) fail("R: wrong data at the pins");
        received[S_R]++;
      end
      if (core_fire[S_R]) sent[S_R]++;
      pin_fired  = pin_fire;
      core_fired = core_fire;
      transfers += $countones(pin_fire);
      if (expect_safe) safe_cycles++;
      if (expect_safe_meta && !expect_safe && (pin_in_vec() & IN_HS) != '0) entries_under_traffic++;
    end
  end

  // Sources keep valid and data until their own side sees the handshake
  always @(negedge clk) begin
    if (traffic_on) begin
      for (int c = 0; c < NC; c++) begin
        if (!pix_tvalid[c] || pin_fired[c]) pix_tvalid[c] <= pick(60);
        pix_tdata[16*c+:16] <= 16'(sent[c]);
        core_pix_tready[c]  <= core_live && pick(70);
      end
      if (!core_tlm_tvalid || core_fired[S_TLM]) core_tlm_tvalid <= core_live && pick(60);
      if (!core_live) core_tlm_tvalid <= 1'b0;
      core_tlm_tdata <= 32'(sent[S_TLM]);
      tlm_tready <= pick(60);
      if (!axi_awvalid || pin_fired[S_AW]) axi_awvalid <= pick(50);
      axi_awaddr <= 18'(sent[S_AW]);
      core_axi_awready <= core_live && pick(50);
      if (!axi_wvalid || pin_fired[S_W]) axi_wvalid <= pick(60);
      axi_wdata <= 64'(sent[S_W]);
      core_axi_wready <= core_live && pick(60);
      if (!core_axi_bvalid || core_fired[S_B]) core_axi_bvalid <= core_live && pick(40);
      if (!core_live) core_axi_bvalid <= 1'b0;
      core_axi_bid <= 4'(sent[S_B]);
      axi_bready   <= pick(60);
      if (!axi_arvalid || pin_fired[S_AR]) axi_arvalid <= pick(50);
      axi_araddr <= 18'(sent[S_AR]);
      core_axi_arready <= core_live && pick(50);
      if (!core_axi_rvalid || core_fired[S_R]) core_axi_rvalid <= core_live && pick(60);
      if (!core_live) core_axi_rvalid <= 1'b0;
      core_axi_rdata <= 64'(sent[S_R]);
      axi_rready <= pick(60);
      core_irq_error <= core_live && pick(50);
      core_irq_event <= core_live && pick(50);
    end
  end

  // Forcing at both sides follows the rule exactly
  always @(negedge clk) begin
    if (traffic_on) begin
      #0.5;
      if (expect_safe) begin
        if ((core_in_vec() & IN_HS) !== '0) fail("W_SAFE: a valid or ready reaches the core");
        if ((pin_out_vec() & OUT_HS) !== '0) fail("W_SAFE: a valid or ready reaches the pins");
      end else begin
        if ((core_in_vec() & IN_HS) !== (pin_in_vec() & IN_HS)) begin
          fail("W_SAFE off: core inputs are forced");
        end
        if ((pin_out_vec() & OUT_HS) !== (core_out_vec() & OUT_HS)) begin
          fail("W_SAFE off: output pins are forced");
        end
      end
    end
  end

  // APB master at the pins: each access has a number, written as address
  // and data, and reads return the number's complement
  int unsigned apb_issued = 0;
  int unsigned apb_done = 0;
  int unsigned apb_replays = 0;
  bit apb_quiet = 1'b0;

  bit apb_fired = 1'b0;

  always @(posedge clk) begin
    apb_fired = traffic_on && apb_psel && apb_penable && apb_pready;
    if (apb_fired) begin
      if (!apb_pwrite && apb_prdata !== ~32'(apb_done)) fail("APB: wrong read data");
      if (apb_pslverr !== 1'b0) fail("APB: unexpected PSLVERR");
      apb_done++;
    end
    if (traffic_on && apb_psel && apb_penable && core_apb_psel && !core_apb_penable) apb_replays++;
  end

  always @(negedge clk) begin
    if (traffic_on) begin
      if (apb_fired) begin
        apb_psel <= 1'b0;
        apb_penable <= 1'b0;
      end else if (apb_psel && !apb_penable) begin
        apb_penable <= 1'b1;
      end else if (!apb_psel && !apb_quiet && core_live && pick(30)) begin
        apb_psel   <= 1'b1;
        apb_pwrite <= pick(50);
        apb_paddr  <= 12'(apb_issued);
        apb_pwdata <= 32'(apb_issued);
        apb_issued++;
      end
    end
  end

  // Stand-in APB slave: random wait states, and it must see a setup phase
  // before every access phase
  int unsigned slave_writes = 0;
  int unsigned slave_reads = 0;
  bit slave_setup = 1'b0;
  bit slave_open = 1'b0;
  int slave_wait = 0;

  always @(posedge clk) begin
    if (!core_live) begin
      slave_setup <= 1'b0;
      slave_open  <= 1'b0;
    end else if (traffic_on) begin
      if (core_apb_psel && !core_apb_penable) begin
        if (slave_open) fail("APB slave: setup phase inside an open access");
        slave_setup <= 1'b1;
        slave_open  <= 1'b1;
        if (core_apb_paddr !== 12'(slave_writes + slave_reads))
          fail("APB slave: access out of order");
      end else if (core_apb_psel && core_apb_penable) begin
        if (!slave_open) fail("APB slave: access phase without a setup phase");
        slave_setup <= 1'b0;
        if (core_apb_pready) begin
          slave_open <= 1'b0;
          if (core_apb_pwrite) begin
            if (core_apb_pwdata !== 32'(slave_writes + slave_reads))
              fail("APB slave: wrong write data");
            slave_writes++;
          end else begin
            slave_reads++;
          end
        end
      end else if (slave_open) begin
        fail("APB slave: PSEL dropped in an open access");
        slave_open <= 1'b0;
      end
    end
  end

  // PREADY answers the access phase of the current cycle, after the master
  // has moved at the falling edge
  always @(negedge clk) begin
    if (traffic_on) begin
      #1;
      if (core_live && core_apb_psel && core_apb_penable) begin
        core_apb_pready = (slave_wait == 0);
        if (slave_wait != 0) slave_wait--;
      end else begin
        // PREADY outside an access phase means nothing, and the pins must not see it
        core_apb_pready = core_live && pick(50);
        slave_wait = $urandom_range(0, 2);
      end
      core_apb_prdata  = ~32'(slave_writes + slave_reads);
      core_apb_pslverr = 1'b0;
    end
  end

  // Core reset: the stand-in core drops its valid and ready outputs at once
  // and keeps them low until it leaves reset
  task automatic core_reset();
    #2;
    rst_n = 1'b0;
    core_pix_tready = '0;
    core_tlm_tvalid = 1'b0;
    core_axi_awready = 1'b0;
    core_axi_wready = 1'b0;
    core_axi_bvalid = 1'b0;
    core_axi_arready = 1'b0;
    core_axi_rvalid = 1'b0;
    core_irq_error = 1'b0;
    core_irq_event = 1'b0;
    core_apb_pready = 1'b0;
    repeat ($urandom_range(1, 4)) @(negedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Test clocking: the controller stops clk and gives it single pulses
  task automatic stop_clk();
    @(negedge clk_free);
    clk_stopped = 1'b1;
  endtask

  task automatic start_clk();
    @(negedge clk_free);
    clk_stopped = 1'b0;
  endtask

  task automatic pulse_clk();
    #(CLK_HALF);
    clk_pulse = 1'b1;
    #(CLK_HALF);
    clk_pulse = 1'b0;
  endtask

  // WS_INTEST_RING with clk stopped: before each of the first pulses the
  // core sees the update stages, and each capture after a pulse holds what
  // the core drives, with nothing forced
  localparam [IN_W-1:0] IN_APB = (IN_W'(1) << 93) | (IN_W'(1) << 94);
  localparam [OUT_W-1:0] OUT_APB = OUT_W'(1) << 70;

  task automatic check_ring_pulses(input string where, input logic [WBR_L-1:0] stages);
    logic [WBR_L-1:0] seen;
    logic [WBR_L-1:0] want;
    for (int pulse = 1; pulse <= 3; pulse++) begin
      #1;
      if (core_in_vec() !== stages[IN_W-1:0]) begin
        fail($sformatf(
             "%s: core inputs %h before clk pulse %0d, update stages %h",
             where,
             core_in_vec(),
             pulse,
             stages[IN_W-1:0]
             ));
      end
      pulse_clk();
      capture_wbr();
      want = {core_out_vec(), pin_in_vec()};
      shift_wbr(stages, seen);
      if (seen !== want) begin
        fail($sformatf(
             "%s: capture after clk pulse %0d is %h, core outputs %h",
             where,
             pulse,
             seen[WBR_L-1:IN_W],
             want[WBR_L-1:IN_W]
             ));
      end
    end
  endtask

  // Core reset release with an APB access waiting at the pins. The monitor
  // counts edges from the release and checks that the core sees nothing of
  // the access before it leaves reset, and a setup phase before the access
  // phase.
  bit release_on = 1'b0;
  bit release_hold = 1'b0;
  bit release_setup = 1'b0;
  bit release_fired = 1'b0;
  int release_edge = 0;
  int release_done_edge = 0;
  int unsigned release_pin_done = 0;
  int unsigned release_core_done = 0;
  int unsigned release_rounds = 0;

  always @(posedge clk) begin
    if (release_on) begin
      release_edge = rst_n ? release_edge + 1 : 0;
      if (!core_live && core_apb_psel) fail("core reset release: APB reaches the core in reset");
      if (!core_live && (core_in_vec() & IN_HS) != '0)
        fail("core reset release: a valid or ready reaches the core in reset");
      if (release_hold && (core_apb_psel || (core_in_vec() & IN_HS) != '0))
        fail("core reset release: the W_SAFE forcing has a gap");
      if (core_live && core_apb_psel && !core_apb_penable) release_setup = 1'b1;
      if (core_live && core_apb_psel && core_apb_penable) begin
        if (!release_setup) fail("core reset release: APB access phase without a setup phase");
        if (core_apb_pready) begin
          release_setup = 1'b0;
          release_core_done++;
        end
      end
      release_fired = apb_psel && apb_penable && apb_pready;
      if (release_fired) begin
        if (!apb_pwrite && apb_prdata !== ~apb_pwdata) fail("core reset release: wrong read data");
        release_pin_done++;
        release_done_edge = release_edge;
      end
    end
  end

  // The master ends its access after the edge that completes it
  always @(negedge clk) begin
    if (release_on) begin
      if (release_fired) begin
        apb_psel = 1'b0;
        apb_penable = 1'b0;
        release_fired = 1'b0;
      end
      #1;
      core_apb_pready  = core_live && core_apb_psel && core_apb_penable;
      core_apb_prdata  = ~core_apb_pwdata;
      core_apb_pslverr = 1'b0;
    end
  end

  // late: 0 for a plain release, 1 when the core's reset synchronizer and 2
  // when the W_SAFE synchronizer resolves it one edge late. A forced first
  // stage stands in for the late resolution.
  task automatic release_apart(input int late, input bit in_safe, input bit write);
    int unsigned pins_before;
    int unsigned core_before;
    int cycles;
    pins_before = release_pin_done;
    core_before = release_core_done;
    if (in_safe) begin
      set_instr(OP_SAFE, OP_BYPASS);
      wr_idle(1'b0, 1);
    end
    @(negedge clk);
    rst_n = 1'b0;
    release_hold = in_safe;
    @(negedge clk);
    apb_psel   = 1'b1;
    apb_pwrite = write;
    apb_paddr  = 12'($urandom);
    apb_pwdata = $urandom;
    @(negedge clk);
    apb_penable = 1'b1;
    repeat (2) @(negedge clk);
    #2;
    rst_n = 1'b1;
    if (late == 1) force u_core_reset.rst_meta_r = 1'b0;
    if (late == 2) force u_dut.u_safe.u_safe_sync.sync_meta_r = 1'b1;
    @(posedge clk);
    #1;
    if (late == 1) release u_core_reset.rst_meta_r;
    if (late == 2) release u_dut.u_safe.u_safe_sync.sync_meta_r;
    if (in_safe) begin
      repeat (8) @(negedge clk);
      if (release_pin_done != pins_before) fail("core reset release: access completed in W_SAFE");
      release_hold = 1'b0;
      set_instr(OP_BYPASS, OP_SAFE);
    end
    cycles = 0;
    while (release_pin_done == pins_before && cycles < 40) begin
      @(negedge clk);
      cycles++;
    end
    repeat (2) @(negedge clk);
    if (release_pin_done != pins_before + 1 || release_core_done != core_before + 1) begin
      fail($sformatf(
           "core reset release %0d: %0d completions at the pins, %0d at the core",
           late,
           release_pin_done - pins_before,
           release_core_done - core_before
           ));
    end
    if (!in_safe && release_done_edge != (late == 0 ? 4 : 5)) begin
      fail($sformatf("core reset release %0d: done at edge %0d", late, release_done_edge));
    end
    release_rounds++;
  endtask

  // ---------------------------------------------------------------------

  logic [WBR_L-1:0] load_a;
  logic [WBR_L-1:0] load_b;
  logic [WBR_L-1:0] unload;
  logic [WBR_L-1:0] expected;
  logic [2:0] old_opcode;
  logic [SMALL_L-1:0] small_load;
  logic [SMALL_L-1:0] small_unload;
  logic [SMALL_L-1:0] small_expect;

  initial begin
    randomize_ports();
    #100;
    rst_n = 1'b1;
    wrstn = 1'b1;
    wr_idle(1'b0, 2);

    // Functional after reset
    for (int i = 0; i < 20; i++) begin
      randomize_ports();
      check_functional("WS_BYPASS after reset", 1'b0);
      #7;
    end
    check_bypass("WS_BYPASS");

    // WIR read back of every opcode
    set_instr(OP_PRELOAD, OP_BYPASS);
    set_instr(OP_CLAMP, OP_PRELOAD);
    set_instr(3'b110, OP_CLAMP);
    check_bypass("opcode 110");
    randomize_ports();
    check_functional("opcode 110", 1'b0);
    set_instr(3'b111, 3'b110);
    check_bypass("opcode 111");
    randomize_ports();
    check_functional("opcode 111", 1'b0);

    // WS_PRELOAD: the WBR is cleared by wrstn, a loaded pattern comes back
    // in cell order, capture does nothing and the pins stay functional
    set_instr(OP_PRELOAD, 3'b111);
    load_a = random_wbr();
    shift_wbr(load_a, unload);
    if (unload !== '0) fail("WS_PRELOAD: WBR not cleared by wrstn");
    randomize_ports();
    check_functional("WS_PRELOAD shift", 1'b0);
    capture_wbr();
    load_b = random_wbr();
    shift_wbr(load_b, unload);
    if (unload !== load_a) fail("WS_PRELOAD: WBR length or order wrong, or capture changed it");
    update_wbr();
    randomize_ports();
    check_functional("WS_PRELOAD update", 1'b0);

    // WS_EXTEST: output pins from the update stages, inputs captured at the
    // pins and core outputs captured
    set_instr(OP_EXTEST, OP_PRELOAD);
    randomize_ports();
    #1;
    if (pin_out_vec() !== load_b[WBR_L-1:IN_W]) fail("WS_EXTEST: output pins not from the WBR");
    if (core_in_vec() !== pin_in_vec()) fail("WS_EXTEST: core inputs not from the pins");
    capture_wbr();
    expected = {core_out_vec(), pin_in_vec()};
    load_a   = random_wbr();
    shift_wbr(load_a, unload);
    if (unload !== expected) fail("WS_EXTEST: capture wrong");
    if (pin_out_vec() !== load_b[WBR_L-1:IN_W]) fail("WS_EXTEST: pins changed before the update");
    update_wbr();
    #1;
    if (pin_out_vec() !== load_a[WBR_L-1:IN_W]) fail("WS_EXTEST: update did not reach the pins");
    load_b = random_wbr();
    shift_wbr(load_b, unload);
    capture_wbr();
    #1;
    if (pin_out_vec() !== load_a[WBR_L-1:IN_W])
      fail("WS_EXTEST: capture changed the update stages");
    expected = {core_out_vec(), pin_in_vec()};
    shift_wbr(load_a, unload);
    if (unload !== expected) fail("WS_EXTEST: second capture wrong");

    // W_CLAMP: WBY in the path, pins held, updates ignored
    set_instr(OP_CLAMP, OP_EXTEST);
    check_bypass("W_CLAMP");
    update_wbr();
    randomize_ports();
    #1;
    if (pin_out_vec() !== load_a[WBR_L-1:IN_W]) fail("W_CLAMP: output pins not held");
    if (core_in_vec() !== pin_in_vec()) fail("W_CLAMP: core inputs not from the pins");

    // WS_INTEST_RING: core inputs from the update stages, outputs captured
    set_instr(OP_INTEST, OP_CLAMP);
    randomize_ports();
    #1;
    if (core_in_vec() !== load_a[IN_W-1:0]) fail("WS_INTEST_RING: core inputs not from the WBR");
    if (pin_out_vec() !== core_out_vec()) fail("WS_INTEST_RING: pins do not follow the core");
    capture_wbr();
    expected = {core_out_vec(), pin_in_vec()};
    load_b   = random_wbr();
    shift_wbr(load_b, unload);
    if (unload !== expected) fail("WS_INTEST_RING: capture wrong");
    update_wbr();
    #1;
    if (core_in_vec() !== load_b[IN_W-1:0]) fail("WS_INTEST_RING: update did not reach the core");

    // wrstn returns a test instruction to functional mode at once
    set_instr(OP_EXTEST, OP_INTEST);
    #1;
    if (pin_out_vec() !== load_b[WBR_L-1:IN_W]) fail("WS_EXTEST again: pins not from the WBR");
    @(negedge wrck);
    #3;
    wrstn = 1'b0;
    randomize_ports();
    check_functional("wrstn in WS_EXTEST", 1'b0);
    #50;
    wrstn = 1'b1;
    wr_idle(1'b0, 1);
    set_instr(OP_PRELOAD, OP_BYPASS);
    shift_wbr(load_a, unload);
    if (unload !== '0) fail("wrstn: WBR not cleared");

    // Small build: order and capture in WS_EXTEST, the update at the pins,
    // WS_INTEST_RING at the core, and the length
    set_instr(OP_EXTEST, OP_PRELOAD);
    randomize_ports();
    capture_wbr();
    small_expect = small_expected();
    small_load   = ~small_expect;
    shift_small(small_load, small_unload);
    if (small_unload !== small_expect) fail("small build: WS_EXTEST capture or order wrong");
    update_wbr();
    #1;
    if (small_pin_out !== small_load[SMALL_L-1:SMALL_IN_W])
      fail("small build: WS_EXTEST pins wrong");
    set_instr(OP_INTEST, OP_EXTEST);
    #1;
    if (small_core_in !== small_load[SMALL_IN_W-1:0]) begin
      fail("small build: WS_INTEST_RING core inputs wrong");
    end
    set_instr(OP_PRELOAD, OP_INTEST);
    shift_small(small_expect, small_unload);
    shift_small(small_load, small_unload);
    if (small_unload !== small_expect) fail("small build: WBR length wrong");
    set_instr(OP_BYPASS, OP_PRELOAD);

    // W_SAFE entered and left under traffic
    pix_tvalid = '0;
    tlm_tready = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    axi_awvalid = 1'b0;
    axi_wvalid = 1'b0;
    axi_bready = 1'b0;
    axi_arvalid = 1'b0;
    axi_rready = 1'b0;
    core_pix_tready = '0;
    core_tlm_tvalid = 1'b0;
    core_apb_pready = 1'b0;
    core_axi_awready = 1'b0;
    core_axi_wready = 1'b0;
    core_axi_bvalid = 1'b0;
    core_axi_arready = 1'b0;
    core_axi_rvalid = 1'b0;
    @(negedge clk);
    traffic_on = 1'b1;
    for (int round = 0; round < SAFE_ROUNDS; round++) begin
      set_instr(OP_SAFE, OP_BYPASS);
      wr_idle(1'b0, $urandom_range(1, 12));
      if (round % 5 == 2) begin
        // Core reset in W_SAFE
        @(negedge clk);
        core_reset();
        wr_idle(1'b0, 1);
      end
      if (round % 5 == 4) begin
        // Wrapper reset ends W_SAFE through the synchronizer, also when the
        // pulse falls between two wrck edges
        @(negedge wrck);
        #7;
        wrstn = 1'b0;
        if (round % 10 == 4) begin
          #5;
          wrstn = 1'b1;
        end else begin
          wr_idle(1'b0, 2);
          wrstn = 1'b1;
        end
        wr_idle(1'b0, $urandom_range(1, 12));
      end else begin
        set_instr(OP_BYPASS, OP_SAFE);
        wr_idle(1'b0, $urandom_range(1, 12));
      end
      if (round % 5 == 1) begin
        // Core reset in functional mode
        @(negedge clk);
        core_reset();
      end
    end

    // Drain: every transfer offered on one side arrived on the other
    apb_quiet = 1'b1;
    repeat (200) @(negedge clk);
    traffic_on = 1'b0;
    @(negedge clk);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (sent[s] !== received[s]) begin
        fail($sformatf("stream %0d: %0d sent, %0d received", s, sent[s], received[s]));
      end
    end
    if (apb_done !== apb_issued) fail($sformatf("APB: %0d issued, %0d done", apb_issued, apb_done));
    if (slave_writes + slave_reads !== apb_done) begin
      fail($sformatf(
           "APB: %0d done at the pins, %0d at the core", apb_done, slave_writes + slave_reads));
    end
    if (transfers < 1000) fail($sformatf("only %0d transfers", transfers));
    if (safe_cycles < 200) fail($sformatf("only %0d cycles in W_SAFE", safe_cycles));
    if (apb_replays < 3) fail($sformatf("only %0d APB replays", apb_replays));
    if (entries_under_traffic < 10)
      fail($sformatf("only %0d entries under traffic", entries_under_traffic));
    $display(
        "tb_wrapper: %0d transfers, %0d APB accesses, %0d replays, %0d cycles in W_SAFE, %0d entries under traffic",
        transfers, apb_done, apb_replays, safe_cycles, entries_under_traffic);

    // W_SAFE, then a test instruction with clk stopped. Every handshake cell
    // and the APB select and enable are loaded high, so any forcing shows.
    set_instr(OP_SAFE, OP_BYPASS);
    wr_idle(1'b0, 2);
    drive_ports(random_in() | IN_HS | IN_APB, random_out() | OUT_HS | OUT_APB);
    #1;
    if ((core_in_vec() & IN_HS) !== '0) fail("W_SAFE not in force before the test instruction");
    stop_clk();
    set_instr(OP_PRELOAD, OP_SAFE);
    load_a = random_wbr() | {OUT_HS | OUT_APB, IN_HS | IN_APB};
    shift_wbr(load_a, unload);
    update_wbr();
    set_instr(OP_INTEST, OP_PRELOAD);
    check_ring_pulses("WS_INTEST_RING after W_SAFE", load_a);

    // A core reset in WS_INTEST_RING forces nothing either
    rst_n = 1'b0;
    #1;
    if (core_in_vec() !== load_a[IN_W-1:0])
      fail("WS_INTEST_RING: core inputs forced in a core reset");
    pulse_clk();
    #1;
    rst_n = 1'b1;
    check_ring_pulses("WS_INTEST_RING after a core reset", load_a);
    set_instr(OP_BYPASS, OP_INTEST);
    start_clk();
    core_reset();

    // Core reset release resolved one edge apart by the two synchronizers,
    // outside and inside W_SAFE, with an APB access waiting
    drive_ports((random_in() | IN_HS) & ~IN_APB, random_out() & ~(OUT_HS | OUT_APB));
    repeat (4) @(negedge clk);
    release_on = 1'b1;
    for (int round = 0; round < 12; round++) begin
      release_apart(round % 3, round >= 6, round[0]);
    end
    release_on = 1'b0;
    if (release_rounds != 12) fail($sformatf("only %0d core reset releases", release_rounds));
    $display("tb_wrapper: %0d core reset releases with an APB access waiting", release_rounds);

    if (errors == 0) begin
      $display("PASS tb_wrapper");
      $finish;
    end else begin
      $display("FAIL tb_wrapper: %0d mismatches", errors);
      $fatal(1);
    end
  end

endmodule
