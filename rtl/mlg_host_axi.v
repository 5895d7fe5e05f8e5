// AXI4 slave window onto the filter memory, one 64-bit word per beat.
// One write burst and one read burst can be open at a time. Beats go to
// successive banks through per-bank queues, so a burst keeps all eight banks
// busy in parallel. A write burst is answered once every write has landed,
// and read beats are returned in address order from the per-bank data queues.
// Bursts that break the window rules never touch the memory and get SLVERR.
module mlg_host_axi #(
    parameter BANK_DEPTH = 4096
) (
    clk,
    rst_n,
    hst_init_done,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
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
    hst_req_valid,
    hst_req_ready,
    hst_req_write,
    hst_req_row,
    hst_req_wdata,
    hst_rsp_valid,
    hst_rsp_data,
    hst_rsp_corrected,
    hst_rsp_uncorrectable,
    hst_axi_corrected,
    hst_axi_uncorrectable,
    hst_axi_wr_error,
    hst_axi_rd_error
);

  `include "mlg_params.vh"

  input wire clk;
  input wire rst_n;
  input wire hst_init_done;

  // Write address
  input wire [AXI_ID_W-1:0] axi_awid;
  input wire [AXI_ADDR_W-1:0] axi_awaddr;
  input wire [AXI_LEN_W-1:0] axi_awlen;
  input wire [AXI_SIZE_W-1:0] axi_awsize;
  input wire [AXI_BURST_W-1:0] axi_awburst;
  input wire axi_awvalid;
  output wire axi_awready;

  // Write data
  input wire [AXI_DATA_W-1:0] axi_wdata;
  input wire [AXI_STRB_W-1:0] axi_wstrb;
  input wire axi_wvalid;
  output wire axi_wready;

  // Write response
  output wire [AXI_ID_W-1:0] axi_bid;
  output wire [AXI_RESP_W-1:0] axi_bresp;
  output wire axi_bvalid;
  input wire axi_bready;

  // Read address
  input wire [AXI_ID_W-1:0] axi_arid;
  input wire [AXI_ADDR_W-1:0] axi_araddr;
  input wire [AXI_LEN_W-1:0] axi_arlen;
  input wire [AXI_SIZE_W-1:0] axi_arsize;
  input wire [AXI_BURST_W-1:0] axi_arburst;
  input wire axi_arvalid;
  output wire axi_arready;

  // Read data
  output wire [AXI_ID_W-1:0] axi_rid;
  output wire [AXI_DATA_W-1:0] axi_rdata;
  output wire [AXI_RESP_W-1:0] axi_rresp;
  output wire axi_rlast;
  output wire axi_rvalid;
  input wire axi_rready;

  // Memory host ports, one per bank
  output wire [NUM_BANKS-1:0] hst_req_valid;
  input wire [NUM_BANKS-1:0] hst_req_ready;
  output wire [NUM_BANKS-1:0] hst_req_write;
  output wire [NUM_BANKS*BANK_ADDR_W-1:0] hst_req_row;
  output wire [NUM_BANKS*DATA_W-1:0] hst_req_wdata;
  input wire [NUM_BANKS-1:0] hst_rsp_valid;
  input wire [NUM_BANKS*DATA_W-1:0] hst_rsp_data;
  input wire [NUM_BANKS-1:0] hst_rsp_corrected;
  input wire [NUM_BANKS-1:0] hst_rsp_uncorrectable;

  // Events
  output wire hst_axi_corrected;
  output wire hst_axi_uncorrectable;
  output wire hst_axi_wr_error;
  output wire hst_axi_rd_error;

  localparam BYTE_SEL_W = 3;
  localparam BEATS_W = AXI_LEN_W + 1;
  localparam AXI_WORD_W = AXI_ADDR_W - BYTE_SEL_W + 1;
  localparam [AXI_BURST_W-1:0] BURST_INCR = 2'b01;
  localparam [AXI_SIZE_W-1:0] SIZE_WORD = 3'd3;
  localparam [AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam [AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;
  localparam [AXI_STRB_W-1:0] STRB_FULL = 8'hFF;
  localparam [AXI_WORD_W-1:0] WINDOW_WORDS = TOTAL_WORDS[AXI_WORD_W-1:0];

  // Bank queue interface
  wire [       NUM_BANKS-1:0] hst_wr_push;
  wire [       NUM_BANKS-1:0] hst_wr_space;
  wire [       NUM_BANKS-1:0] hst_wr_idle;
  wire [       NUM_BANKS-1:0] hst_rd_push;
  wire [       NUM_BANKS-1:0] hst_rd_space;
  wire [       NUM_BANKS-1:0] hst_rd_pop;
  wire [       NUM_BANKS-1:0] hst_rd_avail;
  wire [NUM_BANKS*DATA_W-1:0] hst_rd_data;
  wire [       NUM_BANKS-1:0] hst_rd_corrected;
  wire [       NUM_BANKS-1:0] hst_rd_uncorrectable;
  reg  [      AXI_WORD_W-1:0] hst_wr_word_r;
  reg  [      AXI_WORD_W-1:0] hst_rd_issue_word_r;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      mlg_host_axi_bank #(
          .ROW_W (BANK_ADDR_W),
          .DATA_W(DATA_W)
      ) u_bank (
          .clk                  (clk),
          .rst_n                (rst_n),
          .hst_wr_push          (hst_wr_push[bank]),
          .hst_wr_row           (hst_wr_word_r[BANK_SEL_W+:BANK_ADDR_W]),
          .hst_wr_data          (axi_wdata),
          .hst_wr_space         (hst_wr_space[bank]),
          .hst_wr_idle          (hst_wr_idle[bank]),
          .hst_rd_push          (hst_rd_push[bank]),
          .hst_rd_row           (hst_rd_issue_word_r[BANK_SEL_W+:BANK_ADDR_W]),
          .hst_rd_space         (hst_rd_space[bank]),
          .hst_rd_pop           (hst_rd_pop[bank]),
          .hst_rd_avail         (hst_rd_avail[bank]),
          .hst_rd_data          (hst_rd_data[bank*DATA_W+:DATA_W]),
          .hst_rd_corrected     (hst_rd_corrected[bank]),
          .hst_rd_uncorrectable (hst_rd_uncorrectable[bank]),
          .hst_req_valid        (hst_req_valid[bank]),
          .hst_req_ready        (hst_req_ready[bank]),
          .hst_req_write        (hst_req_write[bank]),
          .hst_req_row          (hst_req_row[bank*BANK_ADDR_W+:BANK_ADDR_W]),
          .hst_req_wdata        (hst_req_wdata[bank*DATA_W+:DATA_W]),
          .hst_rsp_valid        (hst_rsp_valid[bank]),
          .hst_rsp_data         (hst_rsp_data[bank*DATA_W+:DATA_W]),
          .hst_rsp_corrected    (hst_rsp_corrected[bank]),
          .hst_rsp_uncorrectable(hst_rsp_uncorrectable[bank])
      );
    end
  endgenerate

  // Burst checks
  function burst_bad;
    input [AXI_ADDR_W-1:0] addr;
    input [AXI_LEN_W-1:0] len;
    input [AXI_SIZE_W-1:0] size;
    input [AXI_BURST_W-1:0] burst;
    reg [AXI_WORD_W-1:0] last_word;
    begin
      last_word = {1'b0, addr[AXI_ADDR_W-1:BYTE_SEL_W]} + {{(AXI_WORD_W - AXI_LEN_W) {1'b0}}, len};
      burst_bad = (burst != BURST_INCR) | (size != SIZE_WORD) | (addr[BYTE_SEL_W-1:0] != 0) |
          (last_word >= WINDOW_WORDS);
    end
  endfunction

  // Write burst
  reg                   hst_wr_active_r;
  reg  [  AXI_ID_W-1:0] hst_wr_id_r;
  reg  [   BEATS_W-1:0] hst_wr_left_r;
  reg                   hst_wr_bad_r;
  reg                   hst_wr_strb_err_r;
  reg                   hst_bvalid_r;
  wire                  hst_aw_fire;
  wire                  hst_w_fire;
  wire                  hst_b_fire;
  wire [BANK_SEL_W-1:0] hst_wr_bank = hst_wr_word_r[BANK_SEL_W-1:0];
  wire                  hst_wr_room = hst_wr_space[hst_wr_bank];
  wire                  hst_wr_beat_ok = ~hst_wr_bad_r & (axi_wstrb == STRB_FULL);
  wire                  hst_wr_landed = &hst_wr_idle;

  assign axi_awready = hst_init_done & ~hst_wr_active_r;
  assign axi_wready  = hst_wr_active_r & (|hst_wr_left_r) & (hst_wr_bad_r | hst_wr_room);
  assign hst_aw_fire = axi_awvalid & axi_awready;
  assign hst_w_fire  = axi_wvalid & axi_wready;
  assign hst_b_fire  = hst_bvalid_r & axi_bready;
  assign hst_wr_push = {{(NUM_BANKS - 1) {1'b0}}, hst_w_fire & hst_wr_beat_ok} << hst_wr_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_wr_active_r   <= 1'b0;
      hst_wr_id_r       <= {AXI_ID_W{1'b0}};
      hst_wr_word_r     <= {AXI_WORD_W{1'b0}};
      hst_wr_left_r     <= {BEATS_W{1'b0}};
      hst_wr_bad_r      <= 1'b0;
      hst_wr_strb_err_r <= 1'b0;
      hst_bvalid_r      <= 1'b0;
    end else begin
      if (hst_aw_fire) begin
        hst_wr_active_r   <= 1'b1;
        hst_wr_id_r       <= axi_awid;
        hst_wr_word_r     <= {1'b0, axi_awaddr[AXI_ADDR_W-1:BYTE_SEL_W]};
        hst_wr_left_r     <= {1'b0, axi_awlen} + 1'b1;
        hst_wr_bad_r      <= burst_bad(axi_awaddr, axi_awlen, axi_awsize, axi_awburst);
        hst_wr_strb_err_r <= 1'b0;
      end else if (hst_b_fire) begin
        hst_wr_active_r <= 1'b0;
      end
      if (hst_w_fire) begin
        hst_wr_word_r <= hst_wr_word_r + 1'b1;
        hst_wr_left_r <= hst_wr_left_r - 1'b1;
        if (!hst_wr_bad_r && axi_wstrb != STRB_FULL) begin
          hst_wr_strb_err_r <= 1'b1;
        end
      end

      // Response once the last beat is in and every write has landed
      if (hst_b_fire) begin
        hst_bvalid_r <= 1'b0;
      end else if (hst_wr_active_r && hst_wr_left_r == {BEATS_W{1'b0}} && hst_wr_landed) begin
        hst_bvalid_r <= 1'b1;
      end
    end
  end

  wire hst_wr_slverr = hst_wr_bad_r | hst_wr_strb_err_r;

  assign axi_bvalid = hst_bvalid_r;
  assign axi_bid = hst_wr_id_r;
  assign axi_bresp = hst_wr_slverr ? RESP_SLVERR : RESP_OKAY;
  assign hst_axi_wr_error = hst_b_fire & hst_wr_slverr;

  // Read burst
  reg hst_rd_active_r;
  reg [AXI_ID_W-1:0] hst_rd_id_r;
  reg hst_rd_bad_r;
  reg [BEATS_W-1:0] hst_rd_issue_left_r;
  reg [AXI_WORD_W-1:0] hst_rd_ret_word_r;
  reg [BEATS_W-1:0] hst_rd_ret_left_r;
  reg hst_rd_err_r;
  wire hst_ar_fire;
  wire hst_r_fire;
  wire [BANK_SEL_W-1:0] hst_issue_bank = hst_rd_issue_word_r[BANK_SEL_W-1:0];
  wire [BANK_SEL_W-1:0] hst_ret_bank = hst_rd_ret_word_r[BANK_SEL_W-1:0];
  wire hst_issue = ~hst_rd_bad_r & (|hst_rd_issue_left_r) & hst_rd_space[hst_issue_bank];

  assign axi_arready = hst_init_done & ~hst_rd_active_r;
  assign hst_ar_fire = axi_arvalid & axi_arready;
  assign hst_rd_push = {{(NUM_BANKS - 1) {1'b0}}, hst_issue} << hst_issue_bank;

  // Read output stage
  reg               hst_rvalid_r;
  reg  [DATA_W-1:0] hst_rdata_r;
  reg               hst_rslverr_r;
  reg               hst_rlast_r;
  wire              hst_r_room = ~hst_rvalid_r | axi_rready;
  wire              hst_ret_ready = hst_rd_bad_r | hst_rd_avail[hst_ret_bank];
  wire              hst_ret_load = hst_r_room & (|hst_rd_ret_left_r) & hst_ret_ready;
  wire [DATA_W-1:0] hst_ret_data = hst_rd_data[hst_ret_bank*DATA_W+:DATA_W];
  wire              hst_ret_corrected = hst_rd_corrected[hst_ret_bank];
  wire              hst_ret_uncorrectable = hst_rd_uncorrectable[hst_ret_bank];
  wire              hst_ret_slverr = hst_rd_bad_r | hst_ret_uncorrectable;

  assign hst_r_fire = hst_rvalid_r & axi_rready;
  assign hst_rd_pop = {{(NUM_BANKS - 1) {1'b0}}, hst_ret_load & ~hst_rd_bad_r} << hst_ret_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_rd_active_r     <= 1'b0;
      hst_rd_id_r         <= {AXI_ID_W{1'b0}};
      hst_rd_bad_r        <= 1'b0;
      hst_rd_issue_word_r <= {AXI_WORD_W{1'b0}};
      hst_rd_issue_left_r <= {BEATS_W{1'b0}};
      hst_rd_ret_word_r   <= {AXI_WORD_W{1'b0}};
      hst_rd_ret_left_r   <= {BEATS_W{1'b0}};
      hst_rd_err_r        <= 1'b0;
      hst_rvalid_r        <= 1'b0;
      hst_rdata_r         <= {DATA_W{1'b0}};
      hst_rslverr_r       <= 1'b0;
      hst_rlast_r         <= 1'b0;
    end else begin
      if (hst_ar_fire) begin
        hst_rd_active_r     <= 1'b1;
        hst_rd_id_r         <= axi_arid;
        hst_rd_bad_r        <= burst_bad(axi_araddr, axi_arlen, axi_arsize, axi_arburst);
        hst_rd_issue_word_r <= {1'b0, axi_araddr[AXI_ADDR_W-1:BYTE_SEL_W]};
        hst_rd_issue_left_r <= {1'b0, axi_arlen} + 1'b1;
        hst_rd_ret_word_r   <= {1'b0, axi_araddr[AXI_ADDR_W-1:BYTE_SEL_W]};
        hst_rd_ret_left_r   <= {1'b0, axi_arlen} + 1'b1;
        hst_rd_err_r        <= 1'b0;
      end else if (hst_r_fire && hst_rlast_r) begin
        hst_rd_active_r <= 1'b0;
      end

      // Requests in address order
      if (hst_issue) begin
        hst_rd_issue_word_r <= hst_rd_issue_word_r + 1'b1;
        hst_rd_issue_left_r <= hst_rd_issue_left_r - 1'b1;
      end

      // Beats in address order
      if (hst_ret_load) begin
        hst_rd_ret_word_r <= hst_rd_ret_word_r + 1'b1;
        hst_rd_ret_left_r <= hst_rd_ret_left_r - 1'b1;
        hst_rdata_r       <= hst_rd_bad_r ? {DATA_W{1'b0}} : hst_ret_data;
        hst_rslverr_r     <= hst_ret_slverr;
        hst_rlast_r       <= hst_rd_ret_left_r == {{(BEATS_W - 1) {1'b0}}, 1'b1};
        if (hst_ret_slverr) begin
          hst_rd_err_r <= 1'b1;
        end
      end
      if (hst_ret_load) begin
        hst_rvalid_r <= 1'b1;
      end else if (hst_r_fire) begin
        hst_rvalid_r <= 1'b0;
      end
    end
  end

  assign axi_rvalid = hst_rvalid_r;
  assign axi_rid = hst_rd_id_r;
  assign axi_rdata = hst_rdata_r;
  assign axi_rresp = hst_rslverr_r ? RESP_SLVERR : RESP_OKAY;
  assign axi_rlast = hst_rlast_r;

  // Events
  assign hst_axi_rd_error = hst_r_fire & hst_rlast_r & hst_rd_err_r;
  wire hst_ret_checked = hst_ret_load & ~hst_rd_bad_r;

  assign hst_axi_corrected = hst_ret_checked & hst_ret_corrected & ~hst_ret_uncorrectable;
  assign hst_axi_uncorrectable = hst_ret_checked & hst_ret_uncorrectable;

endmodule
