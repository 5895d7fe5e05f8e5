// Partition containment of mlg_top with the test wrapper in place
//
// Every pin of mlg_top is free after the first cycle, which holds the core
// reset. The host registers decide every partition, enable and clear, so a
// partition can move in mid-run through the APB pins or through the boundary
// register in WS_INTEST_RING. The checker taps the memory ports and the SRAM
// port of every bank.
module mlg_top_contain_fv #(
    parameter int NUM_CHANNELS = 2,
    parameter int BANK_DEPTH   = 1024
) (
    input logic clk,
    input logic rst_n,

    // Pixel streams and downlink
    input logic [NUM_CHANNELS*16-1:0] pix_tdata,
    input logic [ NUM_CHANNELS*2-1:0] pix_tuser,
    input logic [   NUM_CHANNELS-1:0] pix_tlast,
    input logic [   NUM_CHANNELS-1:0] pix_tvalid,
    input logic                       tlm_tready,

    // APB4
    input logic [11:0] apb_paddr,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,

    // AXI4 window
    input logic [ 3:0] axi_awid,
    input logic [17:0] axi_awaddr,
    input logic [ 7:0] axi_awlen,
    input logic [ 2:0] axi_awsize,
    input logic [ 1:0] axi_awburst,
    input logic        axi_awvalid,
    input logic [63:0] axi_wdata,
    input logic [ 7:0] axi_wstrb,
    input logic        axi_wlast,
    input logic        axi_wvalid,
    input logic        axi_bready,
    input logic [ 3:0] axi_arid,
    input logic [17:0] axi_araddr,
    input logic [ 7:0] axi_arlen,
    input logic [ 2:0] axi_arsize,
    input logic [ 1:0] axi_arburst,
    input logic        axi_arvalid,
    input logic        axi_rready,

    // Wrapper serial port
    input logic wrck,
    input logic wrstn,
    input logic wsi,
    input logic selectwir,
    input logic capturewr,
    input logic shiftwr,
    input logic updatewr
);

  localparam int NUM_BANKS = 8;
  localparam int ROW_W = (BANK_DEPTH > 1024) ? 12 : 10;

  mlg_top #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_top (
      .clk        (clk),
      .rst_n      (rst_n),
      .pix_tdata  (pix_tdata),
      .pix_tuser  (pix_tuser),
      .pix_tlast  (pix_tlast),
      .pix_tvalid (pix_tvalid),
      .pix_tready (),
      .tlm_tdata  (),
      .tlm_tlast  (),
      .tlm_tuser  (),
      .tlm_tvalid (),
      .tlm_tready (tlm_tready),
      .apb_paddr  (apb_paddr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (),
      .apb_pready (),
      .apb_pslverr(),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (),
      .axi_bid    (),
      .axi_bresp  (),
      .axi_bvalid (),
      .axi_bready (axi_bready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(),
      .axi_rid    (),
      .axi_rdata  (),
      .axi_rresp  (),
      .axi_rlast  (),
      .axi_rvalid (),
      .axi_rready (axi_rready),
      .irq_error  (),
      .irq_event  (),
      .wrck       (wrck),
      .wrstn      (wrstn),
      .wsi        (wsi),
      .wso        (),
      .selectwir  (selectwir),
      .capturewr  (capturewr),
      .shiftwr    (shiftwr),
      .updatewr   (updatewr)
  );

  // Reset in the first cycle
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb if (fv_first) assume (!rst_n);

  // APB at the core, whether the pins or the boundary register drive it. A
  // setup phase is followed by an access phase, an access phase lasts until
  // PREADY, and address, direction and write data hold through both. The
  // host registers check a write in its setup phase.
  logic apb_psel_q;
  logic apb_penable_q;
  logic apb_pready_q;
  logic [11:0] apb_paddr_q;
  logic apb_pwrite_q;
  logic [31:0] apb_pwdata_q;
  always_ff @(posedge clk) begin
    apb_psel_q    <= u_top.core_apb_psel;
    apb_penable_q <= u_top.core_apb_penable;
    apb_pready_q  <= u_top.core_apb_pready;
    apb_paddr_q   <= u_top.core_apb_paddr;
    apb_pwrite_q  <= u_top.core_apb_pwrite;
    apb_pwdata_q  <= u_top.core_apb_pwdata;
  end
  always_comb begin
    if (!fv_first) begin
      if (apb_psel_q && (!apb_penable_q || !apb_pready_q)) begin
        assume (u_top.core_apb_psel && u_top.core_apb_penable);
      end
      if (u_top.core_apb_psel && u_top.core_apb_penable) begin
        assume (apb_psel_q);
        assume (u_top.core_apb_paddr == apb_paddr_q);
        assume (u_top.core_apb_pwrite == apb_pwrite_q);
        assume (u_top.core_apb_pwdata == apb_pwdata_q);
      end
    end
  end

  localparam int UNITS = BANK_DEPTH * NUM_BANKS / 1024;

  // Induction helpers. Each one is proved with the property: a partition
  // that an enabled or working channel uses ends inside the memory, and
  // every row that learning control, a clear engine or a bank stage holds
  // for a channel lies in its partition.
  localparam int UNIT_ROWS = 1024 / NUM_BANKS;
  localparam int MAX_SIZE = $clog2(UNITS);
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_GATE = 3'd1;
  localparam logic [2:0] ST_LOOKUP = 3'd2;
  localparam logic [2:0] ST_INSERT = 3'd3;
  localparam logic [2:0] ST_DRAIN = 3'd4;

  logic core_live;
  assign core_live = u_top.u_core.rst_n;

  // In an access phase the setup decode held in the host registers matches
  // the address and data that APB holds. A write that its setup phase let
  // through is still allowed by the locks that guard the memory, because no
  // lock of a channel rises on its own while the channel is disabled; the
  // encoder's busy flags are left out, since the encoder is cut free here.
  logic [NUM_CHANNELS-1:0] mem_locked;
  logic [NUM_CHANNELS-1:0] part_bad;
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_lock
    assign mem_locked[c] = u_top.u_core.cfg_enable[c] |
        u_top.u_core.u_host.g_channel[c].u_chregs.hst_pipe_busy_r |
        u_top.u_core.u_host.g_channel[c].u_chregs.hst_clearing |
        u_top.u_core.u_host.g_channel[c].u_chregs.hst_disabling;
    assign part_bad[c] = u_top.u_core.u_host.u_regs.hst_part_bad[c];
  end

  logic access_write_ok;
  logic [NUM_CHANNELS-1:0] access_sel_ch;
  assign access_write_ok = core_live && u_top.u_core.u_host.u_regs.hst_pready_r &&
      u_top.core_apb_psel && u_top.core_apb_penable && u_top.core_apb_pwrite &&
      !u_top.u_core.u_host.u_regs.hst_pslverr_r;
  assign access_sel_ch = u_top.u_core.u_host.u_regs.hst_sel_ch;

  // A channel that the host sees disabled and idle has nothing in learning
  // control, the banks or its clear engine
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_idle
    always_comb begin
      if (core_live && !mem_locked[c]) begin
        assert (!u_top.u_core.lrn_busy[c]);
        assert (!u_top.u_core.mem_ch_busy[c]);
        assert (!u_top.u_core.scb_clear_busy[c]);
      end
    end
  end

  always_comb begin
    if (core_live && u_top.u_core.u_host.u_regs.hst_pready_r && u_top.core_apb_psel &&
        u_top.core_apb_penable) begin
      assert (u_top.u_core.u_host.u_regs.hst_offset_r == u_top.u_core.u_host.u_regs.hst_offset);
      assert (u_top.u_core.u_host.u_regs.hst_sel_ch_r == access_sel_ch);
    end
    if (access_write_ok && u_top.u_core.u_host.u_regs.hst_ch_locked) begin
      assert ((access_sel_ch & mem_locked) == '0);
    end
    if (access_write_ok && u_top.u_core.u_host.u_regs.hst_clear_set) begin
      assert ((access_sel_ch & (mem_locked | part_bad)) == '0);
    end
    if (access_write_ok && u_top.u_core.u_host.u_regs.hst_enable_set) begin
      assert ((access_sel_ch & part_bad) == '0);
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_help
    logic [4:0] base;
    logic [2:0] size;
    logic [15:0] first_row;
    logic [15:0] end_row;
    logic legal;
    logic [2:0] state;
    logic [NUM_BANKS-1:0] req_valid;
    logic swap_wait;

    assign base = u_top.u_core.cfg_part_base[c*5+:5];
    assign size = u_top.u_core.cfg_part_size[c*3+:3];
    assign first_row = 16'(base) * UNIT_ROWS;
    assign end_row = first_row + (16'(UNIT_ROWS) << size);
    assign legal = 9'(base) + (9'd1 << size) <= UNITS;
    assign state = u_top.u_core.gen_channel[c].u_learn.lrn_state_r;
    assign req_valid = u_top.u_core.gen_channel[c].u_learn.lrn_req_valid_r;
    assign swap_wait = u_top.u_core.gen_channel[c].u_learn.lrn_swap_wait;

    always_comb begin
      if (core_live) begin
        assert (size <= MAX_SIZE);
        if (u_top.u_core.cfg_enable[c]) assert (legal);
        if (state != ST_IDLE) assert (legal);
        if (req_valid != '0) assert (state == ST_LOOKUP || state == ST_INSERT);
        if (swap_wait) assert (state == ST_GATE || state == ST_DRAIN);
      end
    end

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_band
      logic [10:0] idx;
      logic [15:0] req_row;
      logic [15:0] clear_row;
      logic [15:0] clear_last;
      assign idx = u_top.u_core.gen_channel[c].u_learn.lrn_idx_s1[b*11+:11];
      assign req_row = 16'(u_top.u_core.gen_channel[c].u_learn.lrn_req_row_r[b*ROW_W+:ROW_W]);
      assign clear_row = 16'(u_top.u_core.u_scrubber.g_chan[c].u_clear.g_bank[b].scb_row_r);
      assign clear_last = 16'(u_top.u_core.u_scrubber.g_chan[c].u_clear.scb_last_row_r);

      always_comb begin
        if (core_live) begin
          if (state == ST_GATE || state == ST_LOOKUP || state == ST_INSERT) begin
            assert (16'(idx) < (16'd64 << size));
          end
          if (req_valid[b]) assert (req_row >= first_row && req_row < end_row);
          if (u_top.u_core.u_scrubber.g_chan[c].u_clear.scb_active_r[b]) begin
            assert (legal);
            assert (clear_row >= first_row && clear_row <= clear_last && clear_last < end_row);
          end
        end
      end
    end
  end

  // Bank stages that carry an access of a channel. The bank keeps no source
  // for its write stage, so it is rebuilt here from the stage before.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stage
    logic [6*3-1:0] src;
    logic [5:0] valid;
    logic [6*ROW_W-1:0] row;
    logic valid_s6;
    logic [2:0] src_s6;

    always_ff @(posedge clk or negedge core_live) begin
      if (!core_live) begin
        valid_s6 <= 1'b0;
        src_s6   <= 3'd7;
      end else begin
        valid_s6 <= u_top.u_core.u_memory.g_bank[b].u_bank.bnk_wr_valid |
            (u_top.u_core.u_memory.g_bank[b].u_bank.bnk_valid_s5 &
             u_top.u_core.u_memory.g_bank[b].u_bank.bnk_rmw_s5);
        src_s6 <= u_top.u_core.u_memory.g_bank[b].u_bank.bnk_wr_valid ?
            u_top.u_core.u_memory.g_bank[b].u_bank.bnk_wr_src :
            u_top.u_core.u_memory.g_bank[b].u_bank.bnk_src_s5;
      end
    end

    assign valid = {
      valid_s6,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_valid_s5,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_valid_s4,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_valid_s3,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_valid_s2,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_valid_s1
    };
    assign src = {
      src_s6,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_src_s5,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_src_s4,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_src_s3,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_src_s2,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_src_s1
    };
    assign row = {
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_row_s6,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_row_s5,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_row_s4,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_row_s3,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_row_s2,
      u_top.u_core.u_memory.g_bank[b].u_bank.bnk_row_s1
    };

    for (genvar s = 0; s < 6; s++) begin : g_each
      for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
        always_comb begin
          if (core_live && valid[s] && src[s*3+:3] == c) begin
            assert (16'(row[s*ROW_W+:ROW_W]) >= g_help[c].first_row &&
                    16'(row[s*ROW_W+:ROW_W]) < g_help[c].end_row);
          end
        end
      end
    end
  end

  // Bank ports, gathered per bank
  logic [     NUM_BANKS-1:0] ram_ce;
  logic [     NUM_BANKS-1:0] ram_we;
  logic [NUM_BANKS*ROW_W-1:0] ram_addr;
  logic [     NUM_BANKS-1:0] read_valid;
  logic [   NUM_BANKS*3-1:0] read_src;
  logic [   NUM_BANKS*3-1:0] write_src;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_tap
    assign ram_ce[b] = u_top.u_core.u_memory.g_bank[b].u_bank.bnk_ram_ce;
    assign ram_we[b] = u_top.u_core.u_memory.g_bank[b].u_bank.bnk_we_s6;
    assign ram_addr[b*ROW_W+:ROW_W] = u_top.u_core.u_memory.g_bank[b].u_bank.bnk_ram_addr;
    assign read_valid[b] = u_top.u_core.u_memory.g_bank[b].u_bank.bnk_valid_s1;
    assign read_src[b*3+:3] = u_top.u_core.u_memory.g_bank[b].u_bank.bnk_src_s1;
    assign write_src[b*3+:3] = g_stage[b].src_s6;
  end

  mlg_top_contain_chk #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_ADDR_W (ROW_W)
  ) u_chk (
      .clk          (clk),
      .rst_n        (u_top.u_core.rst_n),
      .cfg_part_base(u_top.u_core.cfg_part_base),
      .cfg_part_size(u_top.u_core.cfg_part_size),
      .ch_req_valid (u_top.u_core.ch_req_valid),
      .ch_req_ready (u_top.u_core.ch_req_ready),
      .ch_req_row   (u_top.u_core.ch_req_row),
      .clr_req_valid(u_top.u_core.clr_req_valid),
      .clr_req_ready(u_top.u_core.clr_req_ready),
      .clr_req_row  (u_top.u_core.clr_req_row),
      .ram_ce       (ram_ce),
      .ram_we       (ram_we),
      .ram_addr     (ram_addr),
      .read_valid   (read_valid),
      .read_src     (read_src),
      .write_src    (write_src)
  );

  // Reachability: a lookup and a clear write at the SRAM of a channel whose
  // partition has moved, an insert, a partition moved in mid-run beside a
  // working channel, and a partition written through the boundary register
  localparam int RESET_SIZE = $clog2(UNITS / NUM_CHANNELS);

  logic [NUM_CHANNELS-1:0] part_write;
  logic [NUM_CHANNELS-1:0] moved;
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_reach
    assign part_write[c] = u_top.u_core.u_host.u_regs.hst_ch_wr_en[c] &&
        u_top.u_core.u_host.u_regs.hst_wr_offset == 8'h0C;
    assign moved[c] = g_help[c].base != 5'(c << RESET_SIZE);
  end

  for (genvar b = NUM_BANKS - 1; b < NUM_BANKS; b++) begin : g_cover
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
      localparam int PORT = c * NUM_BANKS + b;
      always_comb begin
        if (core_live) begin
          cover (moved[c] && read_valid[b] && read_src[b*3+:3] == c);
          cover (moved[c] && ram_we[b] && write_src[b*3+:3] == c);
          cover (u_top.u_core.ch_req_valid[PORT] && u_top.u_core.ch_req_ready[PORT] &&
                 u_top.u_core.ch_req_rmw[PORT]);
        end
      end
    end
  end

  always_comb begin
    if (core_live) begin
      cover (part_write[1] && u_top.u_core.ch_req_valid[0]);
      cover (part_write != '0 && u_top.u_wrapper.wrp_in_test);
    end
  end

endmodule
