// Unit test of mlg_host against a register-level model written from the map
`ifndef TB_HOST_CHANNELS
`define TB_HOST_CHANNELS 4
`endif
`ifndef TB_HOST_DEPTH
`define TB_HOST_DEPTH 4096
`endif
`ifndef TB_HOST_NAME
`define TB_HOST_NAME "tb_host"
`endif

module tb;

  parameter NUM_CHANNELS = `TB_HOST_CHANNELS;
  parameter BANK_DEPTH = `TB_HOST_DEPTH;
  localparam string TB_NAME = `TB_HOST_NAME;

  // Shared widths and the per-frame settings layout
  `include "mlg_params.vh"

  localparam NC = NUM_CHANNELS;
  localparam NB = 8;
  localparam ROW_W = $clog2(BANK_DEPTH);
  localparam TOTAL_UNITS = TOTAL_WORDS / 1024;
  localparam MEM_LATENCY = 6;
  localparam CYCLE_LIMIT = 3_000_000;
  localparam int NUM_CH_COUNTERS = 12;
  localparam [63:0] UNC_PATTERN = 64'h0000_0100_0000_0001;

  // Register map, from the register table
  localparam [11:0] A_ID = 12'h000;
  localparam [11:0] A_BUILD = 12'h004;
  localparam [11:0] A_STATUS = 12'h008;
  localparam [11:0] A_SLOT0 = 12'h010;
  localparam [11:0] A_SLOT1 = 12'h014;
  localparam [11:0] A_SCRUB = 12'h018;
  localparam [11:0] A_ERR_ST = 12'h020;
  localparam [11:0] A_ERR_EN = 12'h024;
  localparam [11:0] A_EVT_ST = 12'h028;
  localparam [11:0] A_EVT_EN = 12'h02C;
  localparam [11:0] A_SCRUB_ECC = 12'h030;
  localparam [11:0] A_SCRUB_PASSES = 12'h034;
  localparam [11:0] A_TMR_FIXES = 12'h038;
  localparam [11:0] A_HOST_ECC = 12'h03C;
  localparam [11:0] A_AXI_ERRORS = 12'h040;
  localparam [63:0] SLOT_RESET = 64'h3210_5432_1054_3210;
  localparam int SLOT_SPACING = 3;
  localparam int CHANNEL_GAP = 6;
  localparam int HOST_SLOTS = 2;

  localparam [7:0] O_CTRL = 8'h00;
  localparam [7:0] O_STATUS = 8'h04;
  localparam [7:0] O_FRAME = 8'h08;
  localparam [7:0] O_PART = 8'h0C;
  localparam [7:0] O_UNUSED10 = 8'h10;
  localparam [7:0] O_HASH = 8'h14;
  localparam [7:0] O_HCFG = 8'h18;
  localparam [7:0] O_PIXEL = 8'h1C;
  localparam [7:0] O_LEARN = 8'h20;
  localparam [7:0] O_TLEVEL = 8'h24;
  localparam [7:0] O_TTHRESH = 8'h28;
  localparam [7:0] O_RATE = 8'h2C;
  localparam [7:0] O_DEPTH = 8'h30;
  localparam [7:0] O_APID = 8'h34;
  localparam [7:0] O_WDG = 8'h38;
  localparam [7:0] O_DEAD = 8'h40;
  localparam [7:0] O_COUNTERS = 8'h80;
  localparam [7:0] O_LATENCY = 8'hA8;

  // Encoder block of channel c at 0x800 + 0x100 * c
  localparam [11:0] ENC_BASE = 12'h800;
  localparam [7:0] EO_KERNEL = 8'h00;
  localparam [7:0] EO_THRESH = 8'h20;
  localparam [7:0] EO_SEED = 8'h60;
  localparam [7:0] EO_ROW = 8'h64;
  localparam [7:0] EO_DATA = 8'h68;
  localparam [7:0] EO_CMD = 8'h7C;
  localparam [7:0] EO_WSTATUS = 8'h80;
  localparam [7:0] EO_WECC = 8'h84;
  localparam [7:0] EO_ERRORS = 8'h88;
  localparam int KERNEL_REGS = 8;
  localparam int FILTERS = 16;
  localparam int DATA_REGS = 5;
  localparam int ROW_BITS = 152;
  localparam int CMD_MAX_CYCLES = 8;
  localparam int FILL_MAX_CYCLES = 80;
  // Reset kernels of filters 0 to 15, from the conv1 table
  localparam logic [8:0] KERNEL_RESET[FILTERS] = '{
      9'h007,
      9'h1C0,
      9'h049,
      9'h124,
      9'h038,
      9'h092,
      9'h111,
      9'h054,
      9'h010,
      9'h1EF,
      9'h01B,
      9'h1B0,
      9'h036,
      9'h0D8,
      9'h155,
      9'h0BA
  };
  localparam [31:0] WEIGHT_SEED_BASE = 32'h3B1D_0000;

  // Error causes
  localparam E_MALFORMED = 0;
  localparam E_OVERRUN = 1;
  localparam E_CORRECTED = 2;
  localparam E_UNCORRECTABLE = 3;
  localparam E_TMR = 4;
  localparam E_WATCHDOG = 5;
  localparam E_CONFIG = 6;
  localparam E_AXI = 7;
  localparam E_DROP = 8;
  localparam E_ENCODER = 9;
  localparam NUM_CAUSES = 10;
  localparam [31:0] ALL_CAUSES = (1 << NUM_CAUSES) - 1;

  // Counter registers of a channel, index = (offset - 0x80) / 4
  localparam C_ERR_LINE = 0;
  localparam C_ERR_FRAME = 1;
  localparam C_ERR_EOF = 2;
  localparam C_ERR_PIPE = 3;
  localparam C_FRAMES = 4;
  localparam C_TILES = 5;
  localparam C_PACKETS = 6;
  localparam C_BP_DROPS = 7;
  localparam C_ECC_LOOKUP = 8;
  localparam C_ECC_INSERT = 9;
  localparam C_AGING = 11;

  // ---------------------------------------------------------------------------
  // Ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [11:0] apb_paddr = '0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;

  logic [3:0] axi_awid = '0;
  logic [17:0] axi_awaddr = '0;
  logic [7:0] axi_awlen = '0;
  logic [2:0] axi_awsize = '0;
  logic [1:0] axi_awburst = '0;
  logic axi_awvalid = 1'b0;
  wire axi_awready;
  logic [63:0] axi_wdata = '0;
  logic [7:0] axi_wstrb = '0;
  logic axi_wlast = 1'b0;
  logic axi_wvalid = 1'b0;
  wire axi_wready;
  wire [3:0] axi_bid;
  wire [1:0] axi_bresp;
  wire axi_bvalid;
  logic axi_bready = 1'b0;
  logic [3:0] axi_arid = '0;
  logic [17:0] axi_araddr = '0;
  logic [7:0] axi_arlen = '0;
  logic [2:0] axi_arsize = '0;
  logic [1:0] axi_arburst = '0;
  logic axi_arvalid = 1'b0;
  wire axi_arready;
  wire [3:0] axi_rid;
  wire [63:0] axi_rdata;
  wire [1:0] axi_rresp;
  wire axi_rlast;
  wire axi_rvalid;
  logic axi_rready = 1'b0;
  wire irq_error;
  wire irq_event;

  wire [NB-1:0] hst_req_valid;
  logic [NB-1:0] hst_req_ready = '0;
  wire [NB-1:0] hst_req_write;
  wire [NB*ROW_W-1:0] hst_req_row;
  wire [NB*64-1:0] hst_req_wdata;
  logic [NB-1:0] hst_rsp_valid = '0;
  logic [NB*64-1:0] hst_rsp_data = '0;
  logic [NB-1:0] hst_rsp_corrected = '0;
  logic [NB-1:0] hst_rsp_uncorrectable = '0;

  wire [NC-1:0] cfg_enable;
  wire [NC*7-1:0] cfg_width_tiles;
  wire [NC*7-1:0] cfg_height_tiles;
  wire [NC*12-1:0] cfg_sat_level;
  wire [NC*12-1:0] cfg_fill;
  wire [NC*512-1:0] cfg_dead_table;
  wire [NC*FCFG_W-1:0] cfg_frame_cfg;
  wire [NC*32-1:0] cfg_hash_seed;
  wire [NC*4-1:0] cfg_bands;
  wire [NC*2-1:0] cfg_kcode;
  wire [NC*5-1:0] cfg_part_base;
  wire [NC*3-1:0] cfg_part_size;
  wire [NC*16-1:0] cfg_token_rate;
  wire [NC*16-1:0] cfg_token_depth;
  wire [NC*11-1:0] cfg_apid;
  wire [NC*144-1:0] hst_conv1_kernels;
  wire [NC*336-1:0] hst_conv1_thresh;
  wire [NC*32-1:0] hst_weight_seed;
  wire [NC-1:0] hst_wcmd_write;
  wire [NC-1:0] hst_wcmd_read;
  wire [NC-1:0] hst_wcmd_fill;
  wire [NC*6-1:0] hst_wrow;
  wire [NC*ROW_BITS-1:0] hst_wdata;
  wire [63:0] cfg_slot_table;
  wire [15:0] cfg_scrub_interval;
  wire cfg_scrub_en;
  wire [NC-1:0] hst_clear_start;
  wire [NC-1:0] hst_wdg_fire;
  wire [NC-1:0] hst_degraded;

  logic [NC-1:0] ing_err_valid = '0;
  logic [NC*3-1:0] ing_err_kind = '0;
  logic [NC-1:0] ing_sof_taken = '0;
  logic [NC-1:0] ing_in_frame = '0;
  logic [NC-1:0] ing_pix_accepted = '0;
  logic [NC-1:0] enc_overrun = '0;
  logic [NC-1:0] enc_busy = '0;
  logic [NC-1:0] enc_wread_done = '0;
  logic [NC*ROW_BITS-1:0] enc_wread_data = '0;
  logic [NC-1:0] enc_wread_error = '0;
  logic [NC-1:0] enc_weight_busy = '1;
  logic [NC-1:0] enc_weight_error = '0;
  logic [NC-1:0] enc_wcorrected_evt = '0;
  logic [NC-1:0] enc_wuncorr_evt = '0;
  logic [NC-1:0] enc_parity_evt = '0;
  logic [NC-1:0] enc_tmr_fix = '0;
  logic [NC-1:0] lrn_active_half = '0;
  logic [NC-1:0] lrn_shadow_on = '0;
  logic [NC-1:0] lrn_busy = '0;
  logic [NC-1:0] lrn_insert = '0;
  logic [NC*4-1:0] lrn_lookup_corr_cnt = '0;
  logic [NC*4-1:0] lrn_lookup_unc_cnt = '0;
  logic [NC*4-1:0] lrn_insert_corr_cnt = '0;
  logic [NC*4-1:0] lrn_insert_unc_cnt = '0;
  logic [NC-1:0] lrn_swap = '0;
  logic [NC-1:0] lrn_swap_deferred = '0;
  logic [NC-1:0] lrn_swap_pending = '0;
  logic [NC-1:0] lrn_tmr_fix = '0;
  logic [NC-1:0] sco_tile = '0;
  logic [NC-1:0] sco_trigger = '0;
  logic [NC-1:0] sco_trigger_rise = '0;
  logic [NC*16-1:0] sco_max_latency = '0;
  logic [NC-1:0] sco_tmr_fix = '0;
  logic [NC-1:0] tlm_packet_sent = '0;
  logic [NC-1:0] tlm_token_drop = '0;
  logic [NC-1:0] tlm_bp_drop = '0;
  logic [NC-1:0] tlm_frame_done = '0;
  logic [NC-1:0] tlm_frame_aborted = '0;
  logic [NC-1:0] scb_clear_busy = '0;
  logic [NC-1:0] scb_degraded_set = '0;
  logic [NC-1:0] mem_ch_busy = '0;
  logic scb_init_done = 1'b0;
  logic scb_corrected = 1'b0;
  logic scb_uncorrectable = 1'b0;
  logic scb_pass_done = 1'b0;

  always #5 clk = ~clk;

  mlg_host #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .apb_paddr            (apb_paddr),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .axi_awid             (axi_awid),
      .axi_awaddr           (axi_awaddr),
      .axi_awlen            (axi_awlen),
      .axi_awsize           (axi_awsize),
      .axi_awburst          (axi_awburst),
      .axi_awvalid          (axi_awvalid),
      .axi_awready          (axi_awready),
      .axi_wdata            (axi_wdata),
      .axi_wstrb            (axi_wstrb),
      .axi_wlast            (axi_wlast),
      .axi_wvalid           (axi_wvalid),
      .axi_wready           (axi_wready),
      .axi_bid              (axi_bid),
      .axi_bresp            (axi_bresp),
      .axi_bvalid           (axi_bvalid),
      .axi_bready           (axi_bready),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .irq_error            (irq_error),
      .irq_event            (irq_event),
      .hst_req_valid        (hst_req_valid),
      .hst_req_ready        (hst_req_ready),
      .hst_req_write        (hst_req_write),
      .hst_req_row          (hst_req_row),
      .hst_req_wdata        (hst_req_wdata),
      .hst_rsp_valid        (hst_rsp_valid),
      .hst_rsp_data         (hst_rsp_data),
      .hst_rsp_corrected    (hst_rsp_corrected),
      .hst_rsp_uncorrectable(hst_rsp_uncorrectable),
      .cfg_enable           (cfg_enable),
      .cfg_width_tiles      (cfg_width_tiles),
      .cfg_height_tiles     (cfg_height_tiles),
      .cfg_sat_level        (cfg_sat_level),
      .cfg_fill             (cfg_fill),
      .cfg_dead_table       (cfg_dead_table),
      .cfg_frame_cfg        (cfg_frame_cfg),
      .cfg_hash_seed        (cfg_hash_seed),
      .cfg_bands            (cfg_bands),
      .cfg_kcode            (cfg_kcode),
      .cfg_part_base        (cfg_part_base),
      .cfg_part_size        (cfg_part_size),
      .cfg_token_rate       (cfg_token_rate),
      .cfg_token_depth      (cfg_token_depth),
      .cfg_apid             (cfg_apid),
      .hst_conv1_kernels    (hst_conv1_kernels),
      .hst_conv1_thresh     (hst_conv1_thresh),
      .hst_weight_seed      (hst_weight_seed),
      .hst_wcmd_write       (hst_wcmd_write),
      .hst_wcmd_read        (hst_wcmd_read),
      .hst_wcmd_fill        (hst_wcmd_fill),
      .hst_wrow             (hst_wrow),
      .hst_wdata            (hst_wdata),
      .cfg_slot_table       (cfg_slot_table),
      .cfg_scrub_interval   (cfg_scrub_interval),
      .cfg_scrub_en         (cfg_scrub_en),
      .hst_clear_start      (hst_clear_start),
      .hst_wdg_fire         (hst_wdg_fire),
      .hst_degraded         (hst_degraded),
      .ing_err_valid        (ing_err_valid),
      .ing_err_kind         (ing_err_kind),
      .ing_sof_taken        (ing_sof_taken),
      .ing_in_frame         (ing_in_frame),
      .ing_pix_accepted     (ing_pix_accepted),
      .enc_overrun          (enc_overrun),
      .enc_busy             (enc_busy),
      .enc_wread_done       (enc_wread_done),
      .enc_wread_data       (enc_wread_data),
      .enc_wread_error      (enc_wread_error),
      .enc_weight_busy      (enc_weight_busy),
      .enc_weight_error     (enc_weight_error),
      .enc_wcorrected_evt   (enc_wcorrected_evt),
      .enc_wuncorr_evt      (enc_wuncorr_evt),
      .enc_parity_evt       (enc_parity_evt),
      .enc_tmr_fix          (enc_tmr_fix),
      .lrn_active_half      (lrn_active_half),
      .lrn_shadow_on        (lrn_shadow_on),
      .lrn_busy             (lrn_busy),
      .lrn_insert           (lrn_insert),
      .lrn_lookup_corr_cnt  (lrn_lookup_corr_cnt),
      .lrn_lookup_unc_cnt   (lrn_lookup_unc_cnt),
      .lrn_insert_corr_cnt  (lrn_insert_corr_cnt),
      .lrn_insert_unc_cnt   (lrn_insert_unc_cnt),
      .lrn_swap             (lrn_swap),
      .lrn_swap_deferred    (lrn_swap_deferred),
      .lrn_swap_pending     (lrn_swap_pending),
      .lrn_tmr_fix          (lrn_tmr_fix),
      .sco_tile             (sco_tile),
      .sco_trigger          (sco_trigger),
      .sco_trigger_rise     (sco_trigger_rise),
      .sco_max_latency      (sco_max_latency),
      .sco_tmr_fix          (sco_tmr_fix),
      .tlm_packet_sent      (tlm_packet_sent),
      .tlm_token_drop       (tlm_token_drop),
      .tlm_bp_drop          (tlm_bp_drop),
      .tlm_frame_done       (tlm_frame_done),
      .tlm_frame_aborted    (tlm_frame_aborted),
      .scb_clear_busy       (scb_clear_busy),
      .scb_degraded_set     (scb_degraded_set),
      .mem_ch_busy          (mem_ch_busy),
      .scb_init_done        (scb_init_done),
      .scb_corrected        (scb_corrected),
      .scb_uncorrectable    (scb_uncorrectable),
      .scb_pass_done        (scb_pass_done)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  int errors = 0;
  int cycles = 0;
  int apb_accesses = 0;
  int apb_refused = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("%s: %0t %s", TB_NAME, $time, reason);
  endtask

  always @(posedge clk) begin
    cycles++;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL %s: cycle watchdog after %0d cycles", TB_NAME, cycles);
      $fatal(1);
    end
  end

  function automatic int sat16(input int value);
    return (value > 16'hFFFF) ? 16'hFFFF : value;
  endfunction

  // ---------------------------------------------------------------------------
  // Register model
  logic [31:0] m_slot_next;
  logic [63:0] m_slot_table;
  logic [15:0] m_scrub_interval;
  logic m_scrub_en;
  logic [NUM_CAUSES-1:0] m_err_en;
  logic [NUM_CAUSES-1:0] m_err_st;
  logic [7:0] m_evt_en;
  logic [7:0] m_evt_st;
  int m_scrub_corr;
  int m_scrub_unc;
  int m_scrub_passes;
  int m_tmr_fixes;
  int m_host_corr;
  int m_host_unc;
  int m_axi_errors;
  logic m_init_done;

  logic m_enable[NC];
  logic m_learn[NC];
  logic m_aging[NC];
  logic m_swap[NC];
  logic m_degraded[NC];
  logic m_clear_pend[NC];
  logic m_clear_start[NC];
  logic [7:0] m_period[NC];
  logic [6:0] m_width[NC];
  logic [6:0] m_height[NC];
  logic [4:0] m_base[NC];
  logic [2:0] m_size[NC];
  logic [31:0] m_hash[NC];
  logic [3:0] m_bands[NC];
  logic [2:0] m_k[NC];
  logic [11:0] m_sat[NC];
  logic [11:0] m_fill[NC];
  logic [3:0] m_thresh[NC];
  logic [8:0] m_satlim[NC];
  logic [3:0] m_novelty[NC];
  logic [12:0] m_on[NC];
  logic [12:0] m_off[NC];
  logic [15:0] m_rate[NC];
  logic [15:0] m_depth[NC];
  logic [10:0] m_apid[NC];
  logic [23:0] m_wdg[NC];
  logic [31:0] m_dead[NC][16];
  int m_cnt[NC][NUM_CH_COUNTERS][2];
  int m_wdg_run[NC];
  logic m_fire[NC];
  int m_clear_starts[NC];

  // Encoder block
  logic [17:0] m_kernel[NC][KERNEL_REGS];
  logic [20:0] m_t1[NC][FILTERS];
  logic [31:0] m_wseed[NC];
  logic [5:0] m_wrow[NC];
  logic [31:0] m_wdata[NC][DATA_REGS];
  logic m_read_error[NC];
  logic m_wpend[NC];
  // Unit busy flags as the host registered them at the last edge
  logic m_pipe_busy_q[NC];
  logic m_enc_busy_q[NC];
  logic m_clear_busy_q[NC];
  logic m_wbusy_q[NC];
  logic m_enable_q[NC];
  logic [2:0] m_wcmd[NC];
  int m_wecc_corr[NC];
  int m_wecc_unc[NC];
  int m_parity[NC];
  int wcmd_pulses[NC];
  int wcmd_written[NC];

  // Causes raised by the AXI side of the testbench, folded in at the next edge
  logic [NUM_CAUSES-1:0] axi_err_set = '0;
  int injected_fixes = 0;

  // The TMR cause is set a few cycles after a correction, so a clear of it
  // written right after one leaves its state open until the next clear
  int cycles_since_fix = 100;
  bit tmr_cause_open = 1'b0;

  function automatic int part_size_reset();
    int s = 0;
    while ((2 << s) <= TOTAL_UNITS / NC) s++;
    return s;
  endfunction

  task automatic model_reset();
    m_slot_next = SLOT_RESET[31:0];
    m_slot_table = SLOT_RESET;
    m_scrub_interval = 16'd32;
    m_scrub_en = 1'b1;
    m_err_en = '0;
    m_err_st = '0;
    m_evt_en = '0;
    m_evt_st = '0;
    m_scrub_corr = 0;
    m_scrub_unc = 0;
    m_scrub_passes = 0;
    m_tmr_fixes = 0;
    m_host_corr = 0;
    m_host_unc = 0;
    m_axi_errors = 0;
    m_init_done = 1'b0;
    axi_err_set = '0;
    for (int c = 0; c < NC; c++) begin
      m_enable[c] = 1'b0;
      m_learn[c] = 1'b0;
      m_aging[c] = 1'b0;
      m_swap[c] = 1'b0;
      m_degraded[c] = 1'b0;
      m_clear_pend[c] = 1'b0;
      m_clear_start[c] = 1'b0;
      m_period[c] = '0;
      m_width[c] = 7'd16;
      m_height[c] = 7'd16;
      m_size[c] = part_size_reset();
      m_base[c] = c << part_size_reset();
      for (int i = 0; i < KERNEL_REGS; i++)
      m_kernel[c][i] = {KERNEL_RESET[2*i+1], KERNEL_RESET[2*i]};
      for (int f = 0; f < FILTERS; f++) m_t1[c][f] = '0;
      m_wseed[c] = WEIGHT_SEED_BASE + c;
      m_wrow[c]  = '0;
      for (int i = 0; i < DATA_REGS; i++) m_wdata[c][i] = '0;
      m_read_error[c] = 1'b0;
      m_wpend[c] = 1'b0;
      m_pipe_busy_q[c] = 1'b0;
      m_enc_busy_q[c] = 1'b0;
      m_clear_busy_q[c] = 1'b0;
      m_wbusy_q[c] = 1'b1;
      m_enable_q[c] = 1'b0;
      m_wcmd[c] = '0;
      m_wecc_corr[c] = 0;
      m_wecc_unc[c] = 0;
      m_parity[c] = 0;
      m_hash[c] = 32'h4A5B_0000 + c;
      m_bands[c] = 4'd8;
      m_k[c] = 3'd4;
      m_sat[c] = 12'hFFF;
      m_fill[c] = '0;
      m_thresh[c] = 4'd9;
      m_satlim[c] = 9'd256;
      m_novelty[c] = 4'd8;
      m_on[c] = 13'd16;
      m_off[c] = 13'd8;
      m_rate[c] = 16'h0100;
      m_depth[c] = 16'd1024;
      m_apid[c] = 11'h100 + c;
      m_wdg[c] = 24'h10_0000;
      for (int i = 0; i < 16; i++) m_dead[c][i] = '0;
      for (int i = 0; i < NUM_CH_COUNTERS; i++) begin
        m_cnt[c][i][0] = 0;
        m_cnt[c][i][1] = 0;
      end
      m_wdg_run[c] = 0;
      m_fire[c] = 1'b0;
    end
  endtask

  // Lock state from the registered unit flags
  function automatic bit m_busy(input int c);
    return m_pipe_busy_q[c] | m_clear_busy_q[c] | m_clear_pend[c] | (m_enable_q[c] & ~m_enable[c]) |
        (m_enc_busy_q[c] & ~m_enable[c]);
  endfunction

  function automatic bit m_blocked(input int c);
    return m_enable[c] | m_busy(c);
  endfunction

  // From the edge that ends a command write until the command is done
  function automatic bit m_weight_busy(input int c);
    return m_wbusy_q[c] | m_wpend[c];
  endfunction

  function automatic bit m_enc_locked(input int c);
    return m_blocked(c) | m_weight_busy(c);
  endfunction

  function automatic bit m_part_ok(input int c);
    int span = 1 << m_size[c];
    return (m_base[c] % span == 0) && (m_base[c] + span <= TOTAL_UNITS);
  endfunction

  function automatic bit m_overlap(input int c, input int d);
    int lo_c = m_base[c];
    int hi_c = m_base[c] + (1 << m_size[c]);
    int lo_d = m_base[d];
    int hi_d = m_base[d] + (1 << m_size[d]);
    return lo_c < hi_d && lo_d < hi_c;
  endfunction

  // Partition checks of ENABLE and CLEAR: misaligned, past the memory, or
  // overlapping a channel that is enabled or busy
  function automatic bit m_part_fault(input int c);
    if (!m_part_ok(c)) return 1;
    for (int d = 0; d < NC; d++) begin
      if (d != c && m_blocked(d) && m_overlap(c, d)) return 1;
    end
    return 0;
  endfunction

  // A CLEAR that only the partition checks refuse
  int clear_part_refusals = 0;

  function automatic bit clear_part_refusal(input logic [11:0] addr, input logic [31:0] data);
    int c = int'(addr[11:8]) - 1;
    if (addr[1:0] != 2'b00 || addr[7:0] != O_CTRL || c < 0 || c >= NC) return 0;
    if (!data[4] || data[0] || data[15:8] == 8'd1 || m_blocked(c)) return 0;
    return m_part_fault(c);
  endfunction

  function automatic bit is_locked(input logic [7:0] off);
    return off == O_FRAME || off == O_PART || off == O_HASH || off == O_HCFG ||
        off == O_PIXEL || off == O_APID || (off >= O_DEAD && off < O_COUNTERS);
  endfunction

  // Slot table rules, from the register description. Each rule broken sets
  // its bit, and only channels of the build, the scrubber and the host count.
  localparam int RULE_CHANNEL = 1;
  localparam int RULE_SCRUB = 2;
  localparam int RULE_HOST = 4;
  localparam int RULE_SPACING = 8;

  function automatic bit slot_requester(input logic [3:0] code);
    return code < NC || code == 4'd4 || code == 4'd5;
  endfunction

  function automatic int slot_table_faults(input logic [63:0] table_bits);
    logic [3:0] owner[16];
    int faults = 0;
    int scrub = 0;
    int host = 0;
    for (int s = 0; s < 16; s++) owner[s] = table_bits[4*s+:4];

    // largest step from one slot of a channel to its next, round the wheel
    for (int c = 0; c < NC; c++) begin
      int first = -1;
      int last = -1;
      int gap = 0;
      for (int s = 0; s < 16; s++) begin
        if (owner[s] == c) begin
          if (first < 0) first = s;
          else if (s - last > gap) gap = s - last;
          last = s;
        end
      end
      if (first < 0 || first + 16 - last > CHANNEL_GAP || gap > CHANNEL_GAP) faults |= RULE_CHANNEL;
    end

    for (int s = 0; s < 16; s++) begin
      if (owner[s] == 4'd4) scrub++;
      if (owner[s] == 4'd5) host++;
    end
    if (scrub == 0) faults |= RULE_SCRUB;
    if (host < 1 || host > HOST_SLOTS) faults |= RULE_HOST;

    for (int a = 0; a < 16; a++) begin
      for (int b = a + 1; b < 16; b++) begin
        int apart = b - a;
        if (16 - apart < apart) apart = 16 - apart;
        if (owner[a] == owner[b] && slot_requester(owner[a]) && apart < SLOT_SPACING)
          faults |= RULE_SPACING;
      end
    end
    return faults;
  endfunction

  function automatic bit slot_table_legal(input logic [63:0] table_bits);
    return slot_table_faults(table_bits) == 0;
  endfunction

  function automatic bit m_refuse(input logic [11:0] addr, input logic [31:0] data);
    int blk;
    int c;
    logic [7:0] off;
    if (addr[1:0] != 2'b00) return 0;
    blk = addr[11:8];
    off = addr[7:0];
    if (blk == 0) begin
      if (off == A_SLOT1[7:0]) return !slot_table_legal({data, m_slot_next});
      return off == A_SCRUB[7:0] && data[15:0] < 16'd8;
    end
    if (blk >= ENC_BASE[11:8]) begin
      c = blk - ENC_BASE[11:8];
      if (c >= NC || off > EO_ERRORS) return 0;
      if (off == EO_CMD && $countones(data[2:0]) > 1) return 1;
      return m_enc_locked(c);
    end
    if (blk > NC) return 0;
    c = blk - 1;
    if (is_locked(off) && m_blocked(c)) return 1;
    case (off)
      O_CTRL: begin
        if (data[15:8] == 8'd1) return 1;
        if (data[0] && !m_enable[c] && (!m_init_done || m_busy(
                c
            ) || m_weight_busy(
                c
            ) || m_part_fault(
                c
            )))
          return 1;
        if (data[4] && (m_blocked(c) || data[0] || m_part_fault(c))) return 1;
      end
      O_FRAME: if (data[6:0] < 1 || data[6:0] > 64 || data[22:16] < 1 || data[22:16] > 64) return 1;
      O_PART: if (data[10:8] > 5 || (1024 << data[10:8]) > TOTAL_WORDS) return 1;
      O_HCFG: if (data[3:0] < 1 || data[3:0] > 8 || data[10:8] < 1 || data[10:8] > 4) return 1;
      O_LEARN: if (data[3:0] > 9 || data[24:16] > 256) return 1;
      O_TLEVEL: if (data[3:0] > 8) return 1;
      O_TTHRESH: if (data[12:0] > 4096 || data[28:16] > 4096) return 1;
      O_DEPTH: if (data[15:0] < 104) return 1;
      default: ;
    endcase
    return 0;
  endfunction

  // Write effects, applied at the edge that ends the access phase
  logic [NUM_CAUSES-1:0] edge_err_clr;
  logic [7:0] edge_evt_clr;
  logic edge_swap_set[NC];
  logic edge_degraded_clr[NC];

  task automatic m_write(input logic [11:0] addr, input logic [31:0] data);
    int blk;
    int c;
    logic [7:0] off;
    if (addr[1:0] != 2'b00) return;
    blk = addr[11:8];
    off = addr[7:0];
    if (blk == 0) begin
      case (off)
        A_SLOT0[7:0]: m_slot_next = data;
        A_SLOT1[7:0]: m_slot_table = {data, m_slot_next};
        A_SCRUB[7:0]: begin
          m_scrub_interval = data[15:0];
          m_scrub_en = data[16];
        end
        A_ERR_ST[7:0]: edge_err_clr = data[NUM_CAUSES-1:0];
        A_ERR_EN[7:0]: m_err_en = data[NUM_CAUSES-1:0];
        A_EVT_ST[7:0]: edge_evt_clr = data[7:0];
        A_EVT_EN[7:0]: m_evt_en = data[7:0];
        default: ;
      endcase
      return;
    end
    if (blk >= ENC_BASE[11:8]) begin
      c = blk - ENC_BASE[11:8];
      if (c >= NC) return;
      if (off >= EO_KERNEL && off < EO_THRESH) begin
        m_kernel[c][(off-EO_KERNEL)/4] = {data[24:16], data[8:0]};
      end else if (off >= EO_THRESH && off < EO_SEED) begin
        m_t1[c][(off-EO_THRESH)/4] = data[20:0];
      end else if (off == EO_SEED) begin
        m_wseed[c] = data;
      end else if (off == EO_ROW) begin
        m_wrow[c] = data[5:0];
      end else if (off >= EO_DATA && off < EO_CMD) begin
        m_wdata[c][(off-EO_DATA)/4] = (off == EO_DATA + 16) ? data & 32'h00FF_FFFF : data;
      end else if (off == EO_CMD && data[2:0] != 3'b000) begin
        m_wcmd[c]  = data[2:0];
        m_wpend[c] = 1'b1;
        wcmd_written[c]++;
      end
      return;
    end
    if (blk > NC) return;
    c = blk - 1;
    if (off >= O_DEAD && off < O_COUNTERS) begin
      m_dead[c][(off-O_DEAD)/4] = data & 32'hC3FF_03FF;
      return;
    end
    case (off)
      O_CTRL: begin
        m_enable[c] = data[0];
        m_learn[c]  = data[1];
        m_aging[c]  = data[2];
        m_period[c] = data[15:8];
        if (data[3]) edge_swap_set[c] = 1'b1;
        if (data[4]) begin
          m_clear_start[c] = 1'b1;
          m_clear_pend[c]  = 1'b1;
          m_clear_starts[c]++;
        end
      end
      O_STATUS: if (data[3]) edge_degraded_clr[c] = 1'b1;
      O_FRAME: begin
        m_width[c]  = data[6:0];
        m_height[c] = data[22:16];
      end
      O_PART: begin
        m_base[c] = data[4:0];
        m_size[c] = data[10:8];
      end
      O_HASH: m_hash[c] = data;
      O_HCFG: begin
        m_bands[c] = data[3:0];
        m_k[c] = data[10:8];
      end
      O_PIXEL: begin
        m_sat[c]  = data[11:0];
        m_fill[c] = data[27:16];
      end
      O_LEARN: begin
        m_thresh[c] = data[3:0];
        m_satlim[c] = data[24:16];
      end
      O_TLEVEL: m_novelty[c] = data[3:0];
      O_TTHRESH: begin
        m_on[c]  = data[12:0];
        m_off[c] = data[28:16];
      end
      O_RATE: m_rate[c] = data[15:0];
      O_DEPTH: m_depth[c] = data[15:0];
      O_APID: m_apid[c] = data[10:0];
      O_WDG: m_wdg[c] = data[23:0];
      default: ;
    endcase
  endtask

  function automatic logic [31:0] m_read(input logic [11:0] addr);
    int blk;
    int c;
    logic [7:0] off;
    logic [31:0] value;
    if (addr[1:0] != 2'b00) return '0;
    blk   = addr[11:8];
    off   = addr[7:0];
    value = '0;
    if (blk == 0) begin
      case (off)
        A_ID[7:0]: value = 32'h4D4C_4741;
        A_BUILD[7:0]: value = {16'd1024, 4'd0, 4'(ROW_W), 5'd0, 3'(NC)};
        A_STATUS[7:0]: begin
          value[0] = m_init_done;
          for (int d = 0; d < NC; d++) begin
            value[4+d] = m_enable[d];
            value[8+d] = m_busy(d);
          end
        end
        A_SLOT0[7:0]: value = m_slot_next;
        A_SLOT1[7:0]: value = m_slot_table[63:32];
        A_SCRUB[7:0]: value = {15'd0, m_scrub_en, m_scrub_interval};
        A_ERR_ST[7:0]: value = 32'(m_err_st);
        A_ERR_EN[7:0]: value = 32'(m_err_en);
        A_EVT_ST[7:0]: value = 32'(m_evt_st);
        A_EVT_EN[7:0]: value = 32'(m_evt_en);
        A_SCRUB_ECC[7:0]: value = {16'(sat16(m_scrub_unc)), 16'(sat16(m_scrub_corr))};
        A_SCRUB_PASSES[7:0]: value = 32'(sat16(m_scrub_passes));
        A_TMR_FIXES[7:0]: value = 32'(sat16(m_tmr_fixes));
        A_HOST_ECC[7:0]: value = {16'(sat16(m_host_unc)), 16'(sat16(m_host_corr))};
        A_AXI_ERRORS[7:0]: value = 32'(sat16(m_axi_errors));
        default: value = '0;
      endcase
      return value;
    end
    if (blk >= ENC_BASE[11:8]) begin
      c = blk - ENC_BASE[11:8];
      if (c >= NC) return '0;
      if (off >= EO_KERNEL && off < EO_THRESH) begin
        logic [17:0] k = m_kernel[c][(off-EO_KERNEL)/4];
        return {7'd0, k[17:9], 7'd0, k[8:0]};
      end
      if (off >= EO_THRESH && off < EO_SEED) return {11'd0, m_t1[c][(off-EO_THRESH)/4]};
      if (off >= EO_DATA && off < EO_CMD) return m_wdata[c][(off-EO_DATA)/4];
      case (off)
        EO_SEED: return m_wseed[c];
        EO_ROW: return {26'd0, m_wrow[c]};
        EO_WSTATUS: return {30'd0, m_read_error[c], enc_weight_error[c]};
        EO_WECC: return {16'(m_wecc_unc[c]), 16'(m_wecc_corr[c])};
        EO_ERRORS: return {16'd0, 16'(m_parity[c])};
        default: return '0;
      endcase
    end
    if (blk > NC) return '0;
    c = blk - 1;
    if (off >= O_DEAD && off < O_COUNTERS) return m_dead[c][(off-O_DEAD)/4];
    if (off >= O_COUNTERS && off <= 8'hAC) begin
      if (off == O_LATENCY) return 32'(sco_max_latency[c*16+:16]);
      return {16'(m_cnt[c][(off-O_COUNTERS)/4][1]), 16'(m_cnt[c][(off-O_COUNTERS)/4][0])};
    end
    case (off)
      O_CTRL:
      value = {16'd0, m_period[c], 3'd0, 1'b0, m_swap[c], m_aging[c], m_learn[c], m_enable[c]};
      O_STATUS:
      value = {
        23'd0,
        m_weight_busy(c),
        m_swap[c] | lrn_swap_pending[c],
        lrn_shadow_on[c],
        m_clear_pend[c] | m_clear_busy_q[c],
        sco_trigger[c],
        m_degraded[c],
        lrn_active_half[c],
        m_busy(c),
        m_enable[c]
      };
      O_FRAME: value = {9'd0, m_height[c], 9'd0, m_width[c]};
      O_PART: value = {21'd0, m_size[c], 3'd0, m_base[c]};
      O_HASH: value = m_hash[c];
      O_HCFG: value = {21'd0, m_k[c], 4'd0, m_bands[c]};
      O_PIXEL: value = {4'd0, m_fill[c], 4'd0, m_sat[c]};
      O_LEARN: value = {7'd0, m_satlim[c], 12'd0, m_thresh[c]};
      O_TLEVEL: value = {28'd0, m_novelty[c]};
      O_TTHRESH: value = {3'd0, m_off[c], 3'd0, m_on[c]};
      O_RATE: value = {16'd0, m_rate[c]};
      O_DEPTH: value = {16'd0, m_depth[c]};
      O_APID: value = {21'd0, m_apid[c]};
      O_WDG: value = {8'd0, m_wdg[c]};
      default: value = '0;
    endcase
    return value;
  endfunction

  // Fields whose model value may trail the design by a few cycles while the
  // AXI side or the TMR correction pipeline is active
  function automatic logic [31:0] lag_mask(input logic [11:0] addr);
    case (addr)
      A_ERR_ST:
      return ~32'((1 << E_TMR) | (1 << E_AXI) | (1 << E_CORRECTED) | (1 << E_UNCORRECTABLE));
      A_TMR_FIXES, A_HOST_ECC, A_AXI_ERRORS: return '0;
      default: return '1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // APB driver, called at a falling edge
  logic apb_setup_flag = 1'b0;
  logic apb_access_flag = 1'b0;
  logic [31:0] m_rd_expected;
  logic m_wr_refused;
  bit quiet_reads = 1'b1;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    bit ready;
    bit reset_seen;
    reset_seen = !rst_n;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = write ? wdata : $urandom;
    apb_pstrb = $urandom;
    apb_pprot = $urandom;
    apb_setup_flag = 1'b1;
    @(negedge clk);
    reset_seen |= !rst_n;
    apb_setup_flag = 1'b0;
    apb_penable = 1'b1;
    apb_access_flag = 1'b1;
    @(posedge clk);
    reset_seen |= !rst_n;
    ready  = apb_pready;
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_access_flag = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    if (reset_seen) return;
    apb_accesses++;
    if (!ready) fail($sformatf("PREADY low in the access phase of %h", addr));
    if (write) begin
      if (slverr !== m_wr_refused) begin
        fail($sformatf("write %h = %h: PSLVERR %b, expected %b", addr, wdata, slverr, m_wr_refused
             ));
      end
      if (slverr) apb_refused++;
    end else begin
      logic [31:0] mask;
      mask = quiet_reads ? '1 : lag_mask(addr);
      if (addr == A_ERR_ST && tmr_cause_open) mask[E_TMR] = 1'b0;
      if (slverr !== 1'b0) fail($sformatf("read %h: PSLVERR", addr));
      if ((rdata & mask) !== (m_rd_expected & mask)) begin
        fail($sformatf("read %h: %h, expected %h", addr, rdata, m_rd_expected));
      end
    end
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit exp_err = 1'b0, input bit check_err = 1'b1);
    logic [31:0] rdata;
    bit slverr;
    apb_access(1'b1, addr, data, rdata, slverr);
    if (check_err && slverr !== exp_err) begin
      fail($sformatf("write %h = %h: PSLVERR %b, test expected %b", addr, data, slverr, exp_err));
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit slverr;
    apb_access(1'b0, addr, '0, rdata, slverr);
  endtask

  task automatic apb_check(input logic [11:0] addr);
    logic [31:0] rdata;
    apb_read(addr, rdata);
  endtask

  function automatic logic [11:0] ch_addr(input int c, input logic [7:0] off);
    return 12'h100 + 12'(c) * 12'h100 + 12'(off);
  endfunction

  function automatic logic [11:0] enc_addr(input int c, input logic [7:0] off);
    return ENC_BASE + 12'(c) * 12'h100 + 12'(off);
  endfunction

  // ---------------------------------------------------------------------------
  // Model update at every rising edge

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      logic [NUM_CAUSES-1:0] err_set;
      logic [7:0] evt_set;
      logic fire_now[NC];
      logic enable_before[NC];
      int fixes;

      edge_err_clr = '0;
      edge_evt_clr = '0;
      err_set = axi_err_set;
      axi_err_set = '0;
      evt_set = '0;
      for (int c = 0; c < NC; c++) begin
        edge_swap_set[c] = 1'b0;
        edge_degraded_clr[c] = 1'b0;
        fire_now[c] = m_fire[c];
        enable_before[c] = m_enable[c];
        m_wcmd[c] = '0;
      end

      // Read value captured in the setup phase
      if (apb_setup_flag) m_rd_expected = m_read(apb_paddr);

      // Watchdog, on the limit before any write of this edge
      for (int c = 0; c < NC; c++) begin
        m_fire[c] = 1'b0;
        if (ing_in_frame[c] && !ing_pix_accepted[c] && m_wdg[c] != 0) begin
          m_wdg_run[c]++;
          if (m_wdg_run[c] >= m_wdg[c]) begin
            m_fire[c] = 1'b1;
            m_wdg_run[c] = 0;
          end
        end else begin
          m_wdg_run[c] = 0;
        end
      end

      // APB write, checked at the end of its setup phase against the state
      // before this edge, and refused at the end of its access phase
      if (apb_setup_flag && apb_pwrite) begin
        m_wr_refused = m_refuse(apb_paddr, apb_pwdata);
        if (clear_part_refusal(apb_paddr, apb_pwdata)) clear_part_refusals++;
      end
      if (apb_access_flag && apb_pwrite && m_wr_refused) err_set[E_CONFIG] = 1'b1;

      // A clear stays pending until the clear engine reports busy, and a
      // weight command until the weight memory does
      for (int c = 0; c < NC; c++) begin
        m_clear_start[c] = 1'b0;
        if (scb_clear_busy[c]) m_clear_pend[c] = 1'b0;
        if (enc_weight_busy[c]) m_wpend[c] = 1'b0;
      end

      // A READ result replaces the staged row
      for (int c = 0; c < NC; c++) begin
        if (enc_wread_done[c]) begin
          for (int i = 0; i < DATA_REGS; i++) begin
            m_wdata[c][i] = (i == DATA_REGS - 1) ? {8'd0, enc_wread_data[c*ROW_BITS+32*i+:24]} :
                enc_wread_data[c*ROW_BITS+32*i+:32];
          end
          m_read_error[c] = enc_wread_error[c];
        end
      end
      if (apb_access_flag && apb_pwrite && !m_wr_refused) m_write(apb_paddr, apb_pwdata);

      // Channel events
      for (int c = 0; c < NC; c++) begin
        if (ing_err_valid[c]) begin
          err_set[E_MALFORMED] = 1'b1;
          case (ing_err_kind[c*3+:3])
            MAL_SHORT_LINE: m_cnt[c][C_ERR_LINE][0]++;
            MAL_LONG_LINE: m_cnt[c][C_ERR_LINE][1]++;
            MAL_MISSING_SOF: m_cnt[c][C_ERR_FRAME][0]++;
            MAL_SOF_IN_FRAME: m_cnt[c][C_ERR_FRAME][1]++;
            MAL_EARLY_EOF: m_cnt[c][C_ERR_EOF][0]++;
            MAL_LATE_EOF: m_cnt[c][C_ERR_EOF][1]++;
            default: ;
          endcase
        end
        if (enc_overrun[c]) begin
          m_cnt[c][C_ERR_PIPE][0]++;
          err_set[E_OVERRUN] = 1'b1;
        end
        if (fire_now[c]) begin
          m_cnt[c][C_ERR_PIPE][1]++;
          err_set[E_WATCHDOG] = 1'b1;
        end
        if (tlm_frame_done[c]) m_cnt[c][C_FRAMES][0]++;
        if (tlm_frame_done[c] && tlm_frame_aborted[c]) m_cnt[c][C_FRAMES][1]++;
        if (sco_tile[c]) m_cnt[c][C_TILES][0]++;
        if (lrn_insert[c]) m_cnt[c][C_TILES][1]++;
        if (tlm_packet_sent[c]) m_cnt[c][C_PACKETS][0]++;
        if (tlm_token_drop[c]) m_cnt[c][C_PACKETS][1]++;
        if (tlm_bp_drop[c]) m_cnt[c][C_BP_DROPS][0]++;
        if (tlm_token_drop[c] || tlm_bp_drop[c]) err_set[E_DROP] = 1'b1;
        m_cnt[c][C_ECC_LOOKUP][0] += lrn_lookup_corr_cnt[c*4+:4];
        m_cnt[c][C_ECC_LOOKUP][1] += lrn_lookup_unc_cnt[c*4+:4];
        m_cnt[c][C_ECC_INSERT][0] += lrn_insert_corr_cnt[c*4+:4];
        m_cnt[c][C_ECC_INSERT][1] += lrn_insert_unc_cnt[c*4+:4];
        if (lrn_lookup_corr_cnt[c*4+:4] != 0 || lrn_insert_corr_cnt[c*4+:4] != 0) begin
          err_set[E_CORRECTED] = 1'b1;
        end
        if (lrn_lookup_unc_cnt[c*4+:4] != 0 || lrn_insert_unc_cnt[c*4+:4] != 0) begin
          err_set[E_UNCORRECTABLE] = 1'b1;
        end
        if (enc_wcorrected_evt[c]) begin
          m_wecc_corr[c] = sat16(m_wecc_corr[c] + 1);
          err_set[E_CORRECTED] = 1'b1;
        end
        if (enc_wuncorr_evt[c]) m_wecc_unc[c] = sat16(m_wecc_unc[c] + 1);
        if (enc_parity_evt[c]) m_parity[c] = sat16(m_parity[c] + 1);
        if (enc_wuncorr_evt[c] || enc_parity_evt[c]) err_set[E_ENCODER] = 1'b1;
        if (lrn_swap[c]) m_cnt[c][C_AGING][0]++;
        if (lrn_swap_deferred[c]) m_cnt[c][C_AGING][1]++;
        if (sco_trigger_rise[c]) evt_set[c] = 1'b1;
        for (int i = 0; i < NUM_CH_COUNTERS; i++) begin
          m_cnt[c][i][0] = sat16(m_cnt[c][i][0]);
          m_cnt[c][i][1] = sat16(m_cnt[c][i][1]);
        end

        // Swap request and degraded state, a new setting wins
        if (ing_sof_taken[c]) m_swap[c] = 1'b0;
        if (edge_swap_set[c]) m_swap[c] = 1'b1;
        if (edge_degraded_clr[c]) m_degraded[c] = 1'b0;
        if (scb_degraded_set[c]) begin
          m_degraded[c] = 1'b1;
          evt_set[4+c]  = 1'b1;
        end
      end

      // Global events
      if (scb_corrected) begin
        m_scrub_corr = sat16(m_scrub_corr + 1);
        err_set[E_CORRECTED] = 1'b1;
      end
      if (scb_uncorrectable) begin
        m_scrub_unc = sat16(m_scrub_unc + 1);
        err_set[E_UNCORRECTABLE] = 1'b1;
      end
      if (scb_pass_done) m_scrub_passes = sat16(m_scrub_passes + 1);
      fixes = $countones(lrn_tmr_fix) + $countones(sco_tmr_fix) + $countones(enc_tmr_fix) +
          injected_fixes;
      injected_fixes = 0;
      if (fixes != 0) begin
        m_tmr_fixes = sat16(m_tmr_fixes + fixes);
        err_set[E_TMR] = 1'b1;
      end

      if (edge_err_clr[E_TMR] && cycles_since_fix < 4) tmr_cause_open = 1'b1;
      cycles_since_fix = (fixes != 0) ? 0 : cycles_since_fix + 1;
      m_err_st = (m_err_st & ~edge_err_clr) | err_set;
      m_evt_st = (m_evt_st & ~edge_evt_clr) | evt_set;
      m_init_done = scb_init_done;
      for (int c = 0; c < NC; c++) begin
        m_pipe_busy_q[c] = lrn_busy[c] | mem_ch_busy[c];
        m_enc_busy_q[c] = enc_busy[c];
        m_clear_busy_q[c] = scb_clear_busy[c];
        m_wbusy_q[c] = enc_weight_busy[c];
        m_enable_q[c] = enable_before[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output checks every cycle: configuration, control pulses, watchdog
  function automatic logic [FCFG_W-1:0] m_fcfg(input int c);
    logic [FCFG_W-1:0] f;
    f = '0;
    f[FCFG_LEARN] = m_learn[c];
    f[FCFG_AGING] = m_aging[c];
    f[FCFG_SWAP] = m_swap[c];
    f[FCFG_LTHRESH_LSB+:4] = m_thresh[c];
    f[FCFG_SATLIM_LSB+:9] = m_satlim[c];
    f[FCFG_NOVELTY_LSB+:4] = m_novelty[c];
    f[FCFG_TRIG_ON_LSB+:13] = m_on[c];
    f[FCFG_TRIG_OFF_LSB+:13] = m_off[c];
    f[FCFG_PERIOD_LSB+:8] = m_period[c];
    return f;
  endfunction

  int cfg_mismatches = 0;
  int clear_pulses[NC];

  // Staged row as the weight memory sees it
  function automatic logic [ROW_BITS-1:0] m_row(input int c);
    return {m_wdata[c][4][23:0], m_wdata[c][3], m_wdata[c][2], m_wdata[c][1], m_wdata[c][0]};
  endfunction

  task automatic cfg_fail(input string what);
    cfg_mismatches++;
    if (cfg_mismatches <= 10) fail($sformatf("output %s differs from the model", what));
    else errors++;
  endtask

  logic rst_n_seen = 1'b1;

  always @(negedge clk) begin
    rst_n_seen <= rst_n;
    if (rst_n) begin
      if (cfg_slot_table !== m_slot_table) cfg_fail("cfg_slot_table");
      if (cfg_scrub_interval !== m_scrub_interval) cfg_fail("cfg_scrub_interval");
      if (cfg_scrub_en !== m_scrub_en) cfg_fail("cfg_scrub_en");
      for (int c = 0; c < NC; c++) begin
        if (cfg_enable[c] !== m_enable[c]) cfg_fail($sformatf("cfg_enable[%0d]", c));
        if (cfg_width_tiles[c*7+:7] !== m_width[c]) cfg_fail($sformatf("cfg_width_tiles[%0d]", c));
        if (cfg_height_tiles[c*7+:7] !== m_height[c])
          cfg_fail($sformatf("cfg_height_tiles[%0d]", c));
        if (cfg_sat_level[c*12+:12] !== m_sat[c]) cfg_fail($sformatf("cfg_sat_level[%0d]", c));
        if (cfg_fill[c*12+:12] !== m_fill[c]) cfg_fail($sformatf("cfg_fill[%0d]", c));
        for (int i = 0; i < 16; i++) begin
          if (cfg_dead_table[c*512+i*32+:32] !== m_dead[c][i]) begin
            cfg_fail($sformatf("cfg_dead_table[%0d][%0d]", c, i));
          end
        end
        if (cfg_frame_cfg[c*FCFG_W+:FCFG_W] !== m_fcfg(c))
          cfg_fail($sformatf("cfg_frame_cfg[%0d]", c));
        if (cfg_hash_seed[c*32+:32] !== m_hash[c]) cfg_fail($sformatf("cfg_hash_seed[%0d]", c));
        if (cfg_bands[c*4+:4] !== m_bands[c]) cfg_fail($sformatf("cfg_bands[%0d]", c));
        if (cfg_kcode[c*2+:2] !== 2'(m_k[c] - 1)) cfg_fail($sformatf("cfg_kcode[%0d]", c));
        if (cfg_part_base[c*5+:5] !== m_base[c]) cfg_fail($sformatf("cfg_part_base[%0d]", c));
        if (cfg_part_size[c*3+:3] !== m_size[c]) cfg_fail($sformatf("cfg_part_size[%0d]", c));
        if (cfg_token_rate[c*16+:16] !== m_rate[c]) cfg_fail($sformatf("cfg_token_rate[%0d]", c));
        if (cfg_token_depth[c*16+:16] !== m_depth[c])
          cfg_fail($sformatf("cfg_token_depth[%0d]", c));
        if (cfg_apid[c*11+:11] !== m_apid[c]) cfg_fail($sformatf("cfg_apid[%0d]", c));
        if (hst_degraded[c] !== m_degraded[c]) cfg_fail($sformatf("hst_degraded[%0d]", c));
        if (hst_clear_start[c] !== m_clear_start[c]) cfg_fail($sformatf("hst_clear_start[%0d]", c));
        if (hst_wdg_fire[c] !== m_fire[c]) cfg_fail($sformatf("hst_wdg_fire[%0d]", c));
        if (hst_clear_start[c]) clear_pulses[c]++;
        for (int i = 0; i < KERNEL_REGS; i++) begin
          if (hst_conv1_kernels[c*144+i*18+:18] !== m_kernel[c][i]) begin
            cfg_fail($sformatf("hst_conv1_kernels[%0d] filters %0d, %0d", c, 2 * i, 2 * i + 1));
          end
        end
        for (int f = 0; f < FILTERS; f++) begin
          if (hst_conv1_thresh[c*336+f*21+:21] !== m_t1[c][f]) begin
            cfg_fail($sformatf("hst_conv1_thresh[%0d] filter %0d", c, f));
          end
        end
        if (hst_weight_seed[c*32+:32] !== m_wseed[c])
          cfg_fail($sformatf("hst_weight_seed[%0d]", c));
        if (hst_wrow[c*6+:6] !== m_wrow[c]) cfg_fail($sformatf("hst_wrow[%0d]", c));
        if (hst_wdata[c*ROW_BITS+:ROW_BITS] !== m_row(c)) cfg_fail($sformatf("hst_wdata[%0d]", c));
        if ({hst_wcmd_fill[c], hst_wcmd_read[c], hst_wcmd_write[c]} !== m_wcmd[c]) begin
          cfg_fail($sformatf("weight command pulses [%0d]", c));
        end
        if (hst_wcmd_fill[c] | hst_wcmd_read[c] | hst_wcmd_write[c]) wcmd_pulses[c]++;
      end
    end else if (!rst_n_seen) begin
      if (apb_pready !== 1'b0 || irq_error !== 1'b0 || irq_event !== 1'b0)
        fail("active output in reset");
      if (axi_awready !== 1'b0 || axi_arready !== 1'b0 || axi_wready !== 1'b0)
        fail("AXI ready in reset");
      if (axi_bvalid !== 1'b0 || axi_rvalid !== 1'b0 || hst_req_valid !== '0)
        fail("valid in reset");
    end
  end

  // Interrupt levels at quiet points
  task automatic check_irq(input string where);
    repeat (3) @(negedge clk);
    if (irq_error !== |(m_err_st & m_err_en)) begin
      fail($sformatf("%s: irq_error %b, status %h enable %h", where, irq_error, m_err_st, m_err_en
           ));
    end
    if (irq_event !== |(m_evt_st & m_evt_en)) begin
      fail($sformatf("%s: irq_event %b, status %h enable %h", where, irq_event, m_evt_st, m_evt_en
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clear engine stand-in: busy a little after each clear start
  bit clear_model_on = 1'b1;
  int clear_len_min = 4;
  int clear_delay[NC];
  int clear_left[NC];

  always @(negedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (!rst_n) begin
        clear_delay[c] = 0;
        clear_left[c]  = 0;
        if (clear_model_on) scb_clear_busy[c] = 1'b0;
      end else if (clear_model_on) begin
        if (hst_clear_start[c]) begin
          clear_delay[c] = $urandom_range(0, 3);
          clear_left[c]  = $urandom_range(clear_len_min, 40);
        end
        if (clear_delay[c] > 0) begin
          clear_delay[c]--;
        end else if (clear_left[c] > 0) begin
          scb_clear_busy[c] = 1'b1;
          clear_left[c]--;
        end else begin
          scb_clear_busy[c] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weight memory stand-in: the fill from the first cycle out of reset, and
  // each command after its pulse, with a short random start delay that the
  // host must cover. A READ returns its row in the last busy cycle.
  int wt_delay[NC];
  int wt_left[NC];
  logic [2:0] wt_cmd[NC];
  int wt_hold[NC];
  int wt_extend[NC];
  int wt_reads_done = 0;
  int wt_read_errors = 0;

  always @(negedge clk) begin
    for (int c = 0; c < NC; c++) begin
      enc_wread_done[c] = 1'b0;
      if (!rst_n) begin
        wt_delay[c] = 0;
        wt_left[c] = $urandom_range(30, FILL_MAX_CYCLES);
        wt_cmd[c] = 3'b100;
        wt_hold[c] = 0;
        wt_extend[c] = 0;
        enc_weight_busy[c] = 1'b1;
      end else begin
        if (hst_wcmd_write[c] || hst_wcmd_read[c] || hst_wcmd_fill[c]) begin
          if (enc_weight_busy[c] || wt_left[c] > 0)
            fail($sformatf("command to busy channel %0d", c));
          wt_cmd[c] = {hst_wcmd_fill[c], hst_wcmd_read[c], hst_wcmd_write[c]};
          wt_delay[c] = $urandom_range(0, 2);
          wt_left[c] = hst_wcmd_fill[c] ? $urandom_range(1, FILL_MAX_CYCLES - 2) :
              $urandom_range(1, CMD_MAX_CYCLES - 2);
          wt_left[c] += wt_extend[c];
          wt_extend[c] = 0;
        end
        if (wt_delay[c] > 0) begin
          wt_delay[c]--;
          enc_weight_busy[c] = 1'b0;
        end else if (wt_left[c] > 0) begin
          enc_weight_busy[c] = 1'b1;
          wt_left[c]--;
          if (wt_left[c] == 0 && wt_cmd[c] == 3'b010) begin
            enc_wread_done[c] = 1'b1;
            for (int i = 0; i < ROW_BITS; i += 32) enc_wread_data[c*ROW_BITS+i+:32] = $urandom;
            enc_wread_error[c] = chance(30);
            wt_reads_done++;
            if (enc_wread_error[c]) wt_read_errors++;
          end
        end else begin
          enc_weight_busy[c] = wt_hold[c] > 0;
          if (wt_hold[c] > 0) wt_hold[c]--;
        end
      end
    end
  end

  task automatic wait_weight_idle();
    for (int c = 0; c < NC; c++) begin
      while (enc_weight_busy[c] || m_wpend[c] || m_wbusy_q[c] || wt_left[c] > 0 || wt_delay[c] > 0)
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Unit event stimulus
  int ev_mode = 0;  // 0 directed, 1 random, 2 saturate
  int ev_density = 20;
  int sat_phase = 0;

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic events_quiet();
    ing_err_valid = '0;
    enc_overrun = '0;
    lrn_insert = '0;
    lrn_lookup_corr_cnt = '0;
    lrn_lookup_unc_cnt = '0;
    lrn_insert_corr_cnt = '0;
    lrn_insert_unc_cnt = '0;
    lrn_swap = '0;
    lrn_swap_deferred = '0;
    lrn_tmr_fix = '0;
    enc_wcorrected_evt = '0;
    enc_wuncorr_evt = '0;
    enc_parity_evt = '0;
    enc_tmr_fix = '0;
    sco_tile = '0;
    sco_trigger_rise = '0;
    sco_tmr_fix = '0;
    tlm_packet_sent = '0;
    tlm_token_drop = '0;
    tlm_bp_drop = '0;
    tlm_frame_done = '0;
    tlm_frame_aborted = '0;
    scb_degraded_set = '0;
    ing_sof_taken = '0;
    scb_corrected = 1'b0;
    scb_uncorrectable = 1'b0;
    scb_pass_done = 1'b0;
  endtask

  always @(negedge clk) begin
    if (ev_mode == 1) begin
      for (int c = 0; c < NC; c++) begin
        ing_err_valid[c] = chance(ev_density);
        ing_err_kind[c*3+:3] = $urandom_range(0, 5);
        enc_overrun[c] = chance(ev_density);
        lrn_insert[c] = chance(ev_density);
        lrn_lookup_corr_cnt[c*4+:4] = chance(ev_density) ? $urandom_range(0, 8) : 0;
        lrn_lookup_unc_cnt[c*4+:4] = chance(ev_density) ? $urandom_range(0, 8) : 0;
        lrn_insert_corr_cnt[c*4+:4] = chance(ev_density) ? $urandom_range(0, 8) : 0;
        lrn_insert_unc_cnt[c*4+:4] = chance(ev_density) ? $urandom_range(0, 8) : 0;
        lrn_swap[c] = chance(ev_density);
        lrn_swap_deferred[c] = chance(ev_density);
        lrn_tmr_fix[c] = chance(ev_density / 4);
        enc_wcorrected_evt[c] = chance(ev_density);
        enc_wuncorr_evt[c] = chance(ev_density);
        enc_parity_evt[c] = chance(ev_density);
        enc_tmr_fix[c] = chance(ev_density / 4);
        if (chance(10)) enc_weight_error[c] = ~enc_weight_error[c];
        sco_tile[c] = chance(ev_density);
        sco_trigger_rise[c] = chance(ev_density / 2);
        sco_tmr_fix[c] = chance(ev_density / 4);
        tlm_packet_sent[c] = chance(ev_density);
        tlm_token_drop[c] = chance(ev_density);
        tlm_bp_drop[c] = chance(ev_density);
        tlm_frame_done[c] = chance(ev_density);
        tlm_frame_aborted[c] = chance(50);
        scb_degraded_set[c] = chance(ev_density / 4);
        ing_sof_taken[c] = chance(ev_density);
        ing_in_frame[c] = chance(90);
        ing_pix_accepted[c] = chance(30);
        if (chance(5)) lrn_busy[c] = chance(20);
        if (chance(5)) mem_ch_busy[c] = chance(20);
        if (chance(5)) enc_busy[c] = chance(30);
        if (chance(10)) lrn_active_half[c] = ~lrn_active_half[c];
        if (chance(10)) lrn_shadow_on[c] = ~lrn_shadow_on[c];
        if (chance(10)) lrn_swap_pending[c] = ~lrn_swap_pending[c];
        if (chance(10)) sco_trigger[c] = ~sco_trigger[c];
        if (chance(10)) sco_max_latency[c*16+:16] = $urandom;
      end
      scb_corrected = chance(ev_density);
      scb_uncorrectable = chance(ev_density);
      scb_pass_done = chance(ev_density);
    end else if (ev_mode == 2) begin
      // Every event at its largest rate; the malformed kind walks round
      for (int c = 0; c < NC; c++) begin
        ing_err_valid[c] = 1'b1;
        ing_err_kind[c*3+:3] = 3'(sat_phase % 6);
        enc_overrun[c] = 1'b1;
        lrn_insert[c] = 1'b1;
        lrn_lookup_corr_cnt[c*4+:4] = 4'd8;
        lrn_lookup_unc_cnt[c*4+:4] = 4'd8;
        lrn_insert_corr_cnt[c*4+:4] = 4'd8;
        lrn_insert_unc_cnt[c*4+:4] = 4'd8;
        lrn_swap[c] = 1'b1;
        lrn_swap_deferred[c] = 1'b1;
        lrn_tmr_fix[c] = 1'b1;
        enc_wcorrected_evt[c] = 1'b1;
        enc_wuncorr_evt[c] = 1'b1;
        enc_parity_evt[c] = 1'b1;
        enc_tmr_fix[c] = 1'b1;
        sco_tile[c] = 1'b1;
        sco_tmr_fix[c] = 1'b1;
        tlm_packet_sent[c] = 1'b1;
        tlm_token_drop[c] = 1'b1;
        tlm_bp_drop[c] = 1'b1;
        tlm_frame_done[c] = 1'b1;
        tlm_frame_aborted[c] = 1'b1;
        ing_in_frame[c] = 1'b1;
        ing_pix_accepted[c] = 1'b0;
      end
      scb_corrected = 1'b1;
      scb_uncorrectable = 1'b1;
      scb_pass_done = 1'b1;
      sat_phase++;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory host ports: fixed latency, responses in grant order per bank
  typedef struct packed {
    logic valid;
    logic write;
    logic [31:0] word;
    logic [63:0] data;
  } mem_op_t;

  logic [63:0] mem_data[TOTAL_WORDS];
  logic [1:0] mem_flag[TOTAL_WORDS];  // 0 clean, 1 corrected, 2 uncorrectable
  logic [63:0] image[TOTAL_WORDS];
  mem_op_t mem_pipe[NB][MEM_LATENCY];
  int mem_ready_pct = 50;
  int mem_grants = 0;
  int mem_writes_landed = 0;

  task automatic memory_clear();
    for (int w = 0; w < TOTAL_WORDS; w++) begin
      mem_data[w] = '0;
      mem_flag[w] = 2'd0;
      image[w] = '0;
    end
  endtask

  always @(negedge clk) begin
    for (int b = 0; b < NB; b++) hst_req_ready[b] = rst_n && chance(mem_ready_pct);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NB; b++) begin
        for (int s = 0; s < MEM_LATENCY; s++) mem_pipe[b][s] = '0;
      end
      hst_rsp_valid <= '0;
      hst_rsp_corrected <= '0;
      hst_rsp_uncorrectable <= '0;
    end else begin
      for (int b = 0; b < NB; b++) begin
        mem_op_t done;
        mem_op_t granted;
        done = mem_pipe[b][MEM_LATENCY-1];
        for (int s = MEM_LATENCY - 1; s > 0; s--) mem_pipe[b][s] = mem_pipe[b][s-1];
        granted = '0;
        if (hst_req_valid[b] && hst_req_ready[b]) begin
          granted.valid = 1'b1;
          granted.write = hst_req_write[b];
          granted.word  = hst_req_row[b*ROW_W+:ROW_W] * NB + b;
          granted.data  = hst_req_wdata[b*64+:64];
          if (!granted.write) begin
            granted.data = mem_data[granted.word];
            if (mem_flag[granted.word] == 2'd2) granted.data = granted.data ^ UNC_PATTERN;
          end
          mem_grants++;
        end
        mem_pipe[b][0] = granted;

        hst_rsp_valid[b] <= done.valid;
        hst_rsp_data[b*64+:64] <= done.valid ? done.data : 64'hx;
        hst_rsp_corrected[b] <= done.valid && !done.write && mem_flag[done.word] == 2'd1;
        hst_rsp_uncorrectable[b] <= done.valid && !done.write && mem_flag[done.word] == 2'd2;
        if (done.valid && done.write) begin
          mem_data[done.word] = done.data;
          mem_flag[done.word] = 2'd0;
          mem_writes_landed++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI master
  int rready_pct = 70;
  int bready_pct = 70;
  logic [3:0] b_id_q[$];
  logic [1:0] b_resp_q[$];
  int b_landed_q[$];
  logic [3:0] r_id_q[$];
  logic [63:0] r_data_q[$];
  logic [1:0] r_resp_q[$];
  logic r_last_q[$];

  always @(negedge clk) begin
    axi_rready = chance(rready_pct);
    axi_bready = chance(bready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && axi_bvalid && axi_bready) begin
      b_id_q.push_back(axi_bid);
      b_resp_q.push_back(axi_bresp);
      b_landed_q.push_back(mem_writes_landed);
    end
    if (rst_n && axi_rvalid && axi_rready) begin
      r_id_q.push_back(axi_rid);
      r_data_q.push_back(axi_rdata);
      r_resp_q.push_back(axi_rresp);
      r_last_q.push_back(axi_rlast);
    end
  end

  // Address ranges in use by the open write and read bursts
  int wr_lo = -1;
  int wr_hi = -1;
  int rd_lo = -1;
  int rd_hi = -1;
  int axi_bursts = 0;
  int axi_slverr_bursts = 0;

  typedef enum int {
    BAD_NONE,
    BAD_BURST,
    BAD_SIZE,
    BAD_ALIGN,
    BAD_RANGE,
    BAD_STRB
  } bad_t;

  // Burst address and attributes for a kind of error, word address in range
  task automatic make_burst(input bad_t bad, input int len, output logic [17:0] addr,
                            output logic [2:0] size, output logic [1:0] burst,
                            output int first_word);
    size = 3'd3;
    burst = 2'b01;
    first_word = $urandom_range(0, TOTAL_WORDS - 1 - len);
    case (bad)
      BAD_BURST: burst = chance(50) ? 2'b00 : (chance(50) ? 2'b10 : 2'b11);
      BAD_SIZE: begin
        size = $urandom_range(0, 6);
        if (size >= 3'd3) size = size + 1;
      end
      BAD_RANGE: begin
        if (len == 0) first_word = TOTAL_WORDS + $urandom_range(0, (1 << 15) - 1 - TOTAL_WORDS);
        else first_word = TOTAL_WORDS - len + $urandom_range(0, len - 1);
      end
      default:   ;
    endcase
    addr = 18'(first_word * 8);
    if (bad == BAD_ALIGN) addr[2:0] = $urandom_range(1, 7);
    if (bad == BAD_RANGE && TOTAL_WORDS * 8 < (1 << 18) && chance(30)) begin
      first_word = $urandom_range(TOTAL_WORDS, (1 << 15) - 1);
      addr = 18'(first_word * 8);
    end
  endtask

  function automatic bit ranges_meet(input int lo_a, input int hi_a, input int lo_b,
                                     input int hi_b);
    return lo_a >= 0 && lo_b >= 0 && lo_a <= hi_b && lo_b <= hi_a;
  endfunction

  // One write burst; returns early if reset arrives
  task automatic axi_write_burst(input bad_t bad, input int len, input bit directed_idle = 1'b0,
                                 input int force_word = -1);
    logic [17:0] addr;
    logic [2:0] size;
    logic [1:0] burst;
    int first_word;
    logic [3:0] id;
    logic [63:0] data[];
    logic [7:0] strb[];
    bit strb_bad;
    int good_beats;
    int landed_before;
    int grants_before;
    logic [1:0] exp_resp;

    // Only bursts that reach the memory keep clear of the open read
    forever begin
      make_burst(bad, len, addr, size, burst, first_word);
      if (force_word >= 0) begin
        first_word = force_word;
        addr = 18'(first_word * 8);
      end
      if (!(bad inside {BAD_NONE, BAD_STRB}) || !ranges_meet(
              first_word, first_word + len, rd_lo, rd_hi
          ))
        break;
      @(negedge clk);
    end
    if (bad inside {BAD_NONE, BAD_STRB}) begin
      wr_lo = first_word;
      wr_hi = first_word + len;
    end
    id = $urandom;
    data = new[len + 1];
    strb = new[len + 1];
    strb_bad = 1'b0;
    good_beats = 0;
    for (int i = 0; i <= len; i++) begin
      data[i] = {$urandom, $urandom};
      strb[i] = 8'hFF;
      if (bad == BAD_STRB && (i == len / 2 || chance(20))) begin
        strb[i]  = $urandom_range(0, 254);
        strb_bad = 1'b1;
      end
      if (bad == BAD_NONE || (bad == BAD_STRB && strb[i] == 8'hFF)) good_beats++;
    end
    exp_resp = (bad == BAD_NONE) ? 2'b00 : 2'b10;
    landed_before = mem_writes_landed;
    grants_before = mem_grants;

    fork
      begin : aw_channel
        repeat ($urandom_range(0, 3)) @(negedge clk);
        axi_awvalid = 1'b1;
        axi_awid = id;
        axi_awaddr = addr;
        axi_awlen = 8'(len);
        axi_awsize = size;
        axi_awburst = burst;
        do @(posedge clk); while (rst_n && !axi_awready);
        @(negedge clk);
        axi_awvalid = 1'b0;
      end
      begin : w_channel
        for (int i = 0; i <= len && rst_n; i++) begin
          repeat (chance(40) ? $urandom_range(1, 3) : 0) @(negedge clk);
          axi_wvalid = 1'b1;
          axi_wdata  = data[i];
          axi_wstrb  = strb[i];
          axi_wlast  = (i == len);
          do @(posedge clk); while (rst_n && !axi_wready);
          @(negedge clk);
          axi_wvalid = 1'b0;
        end
      end
    join
    while (rst_n && b_id_q.size() == 0) @(negedge clk);
    if (!rst_n) return;

    begin
      logic [3:0] got_id;
      logic [1:0] got_resp;
      int landed_at_b;
      got_id = b_id_q.pop_front();
      got_resp = b_resp_q.pop_front();
      landed_at_b = b_landed_q.pop_front();
      axi_bursts++;
      if (got_id !== id) fail($sformatf("BID %h, expected %h", got_id, id));
      if (got_resp !== exp_resp) begin
        fail($sformatf(
             "BRESP %b, expected %b (case %s, len %0d)", got_resp, exp_resp, bad.name(), len));
      end
      if (landed_at_b - landed_before != good_beats) begin
        fail($sformatf("B after %0d of %0d writes landed", landed_at_b - landed_before, good_beats
             ));
      end
      if (bad != BAD_NONE && bad != BAD_STRB && mem_grants != grants_before && directed_idle) begin
        fail($sformatf("bad write burst (%s) reached the memory", bad.name()));
      end
      if (exp_resp != 2'b00) begin
        m_axi_errors++;
        axi_err_set[E_AXI] = 1'b1;
        axi_slverr_bursts++;
      end
      if (bad == BAD_NONE || bad == BAD_STRB) begin
        for (int i = 0; i <= len; i++) begin
          if (strb[i] == 8'hFF) image[first_word+i] = data[i];
          if (mem_data[first_word+i] !== image[first_word+i]) begin
            fail($sformatf(
                 "word %h holds %h, expected %h",
                 first_word + i,
                 mem_data[first_word+i],
                 image[first_word+i]
                 ));
          end
        end
      end
    end
    wr_lo = -1;
    wr_hi = -1;
  endtask

  // One read burst; returns early if reset arrives
  task automatic axi_read_burst(input bad_t bad, input int len, input bit directed_idle = 1'b0,
                                input int force_word = -1);
    logic [17:0] addr;
    logic [2:0] size;
    logic [1:0] burst;
    int first_word;
    logic [3:0] id;
    bit any_err;
    int grants_before;

    forever begin
      make_burst(bad, len, addr, size, burst, first_word);
      if (force_word >= 0) begin
        first_word = force_word;
        addr = 18'(first_word * 8);
      end
      if (bad != BAD_NONE || !ranges_meet(first_word, first_word + len, wr_lo, wr_hi)) break;
      @(negedge clk);
    end
    if (bad == BAD_NONE) begin
      rd_lo = first_word;
      rd_hi = first_word + len;
    end
    id = $urandom;
    grants_before = mem_grants;

    repeat ($urandom_range(0, 3)) @(negedge clk);
    axi_arvalid = 1'b1;
    axi_arid = id;
    axi_araddr = addr;
    axi_arlen = 8'(len);
    axi_arsize = size;
    axi_arburst = burst;
    do @(posedge clk); while (rst_n && !axi_arready);
    @(negedge clk);
    axi_arvalid = 1'b0;

    any_err = 1'b0;
    for (int i = 0; i <= len; i++) begin
      logic [63:0] exp_data;
      logic [1:0] exp_resp;
      logic [63:0] got_data;
      logic [1:0] got_resp;
      logic [3:0] got_id;
      logic got_last;
      while (rst_n && r_id_q.size() == 0) @(negedge clk);
      if (!rst_n) return;
      got_id   = r_id_q.pop_front();
      got_data = r_data_q.pop_front();
      got_resp = r_resp_q.pop_front();
      got_last = r_last_q.pop_front();
      if (bad != BAD_NONE) begin
        exp_data = '0;
        exp_resp = 2'b10;
      end else begin
        exp_data = image[first_word+i];
        exp_resp = 2'b00;
        case (mem_flag[first_word+i])
          2'd1: begin
            m_host_corr++;
            axi_err_set[E_CORRECTED] = 1'b1;
          end
          2'd2: begin
            exp_data = exp_data ^ UNC_PATTERN;
            exp_resp = 2'b10;
            m_host_unc++;
            axi_err_set[E_UNCORRECTABLE] = 1'b1;
          end
          default: ;
        endcase
      end
      if (exp_resp != 2'b00) any_err = 1'b1;
      if (got_id !== id) fail($sformatf("RID %h, expected %h", got_id, id));
      if (got_data !== exp_data || got_resp !== exp_resp) begin
        fail($sformatf(
             "read beat %0d of %0d (%s) at word %h: %h/%b, expected %h/%b",
             i,
             len + 1,
             bad.name(),
             first_word + i,
             got_data,
             got_resp,
             exp_data,
             exp_resp
             ));
      end
      if (got_last !== (i == len))
        fail($sformatf("RLAST %b on beat %0d of %0d", got_last, i, len + 1));
    end
    axi_bursts++;
    if (bad != BAD_NONE && mem_grants != grants_before && directed_idle) begin
      fail($sformatf("bad read burst (%s) reached the memory", bad.name()));
    end
    if (any_err) begin
      m_axi_errors++;
      axi_err_set[E_AXI] = 1'b1;
      axi_slverr_bursts++;
    end
    rd_lo = -1;
    rd_hi = -1;
  endtask

  function automatic bad_t random_bad(input bit write);
    int pick = $urandom_range(0, 99);
    if (pick < 70) return BAD_NONE;
    if (pick < 76) return BAD_BURST;
    if (pick < 82) return BAD_SIZE;
    if (pick < 88) return BAD_ALIGN;
    if (pick < 94 || !write) return BAD_RANGE;
    return BAD_STRB;
  endfunction

  function automatic int random_len(input bad_t bad);
    int len = $urandom_range(0, 15);
    if (bad == BAD_RANGE && len == 0 && TOTAL_WORDS * 8 == (1 << 18)) len = 1;
    return len;
  endfunction

  task automatic axi_random_traffic(input int bursts);
    fork
      begin
        for (int n = 0; n < bursts && rst_n; n++) begin
          bad_t bad = random_bad(1'b1);
          axi_write_burst(bad, random_len(bad));
          repeat ($urandom_range(0, 4)) @(negedge clk);
        end
      end
      begin
        for (int n = 0; n < bursts && rst_n; n++) begin
          bad_t bad = random_bad(1'b0);
          axi_read_burst(bad, random_len(bad));
          repeat ($urandom_range(0, 4)) @(negedge clk);
        end
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Test steps
  task automatic read_all_registers(input bit full_space);
    int top = full_space ? 12'hFFC : (12'h100 * (NC + 2)) - 4;
    for (int a = 0; a <= top; a += 4) apb_check(12'(a));
    if (!full_space) begin
      for (int a = ENC_BASE; a < ENC_BASE + 12'h100 * (NC + 1); a += 4) apb_check(12'(a));
    end
    for (int i = 0; i < 8; i++) apb_check(12'($urandom_range(0, 12'hFFF) | 1));
  endtask

  task automatic wait_quiet();
    repeat (8) @(negedge clk);
  endtask

  // Random value in a range, the end points half of the time
  function automatic int pick(input int low, input int high);
    int roll = $urandom_range(0, 3);
    if (roll == 0) return low;
    if (roll == 1) return high;
    return $urandom_range(low, high);
  endfunction

  // Random in-range value for a channel register
  function automatic logic [31:0] legal_value(input logic [7:0] off, input int c);
    logic [31:0] v = $urandom;
    case (off)
      O_CTRL: begin
        v = $urandom & 32'h0000_FF06;
        if (v[15:8] == 8'd1) v[15:8] = chance(50) ? 8'd0 : 8'd2;
        v[0] = m_enable[c];
      end
      O_FRAME: v = {9'd0, 7'(pick(1, 64)), 9'd0, 7'(pick(1, 64))};
      O_PART: begin
        int size = $urandom_range(0, 5);
        while ((1024 << size) > TOTAL_WORDS) size--;
        v = {21'd0, 3'(size), 3'd0, 5'($urandom_range(0, 31))};
      end
      O_HCFG: v = {21'd0, 3'(pick(1, 4)), 4'd0, 4'(pick(1, 8))};
      O_LEARN: v = {7'd0, 9'(pick(0, 256)), 12'd0, 4'(pick(0, 9))};
      O_TLEVEL: v = 32'(pick(0, 8));
      O_TTHRESH: v = {3'd0, 13'(pick(0, 4096)), 3'd0, 13'(pick(0, 4096))};
      O_DEPTH: v = 32'(pick(104, 65535));
      default: ;
    endcase
    return v;
  endfunction

  // Out-of-range value number variant for a register, the nearest illegal
  // values first; has_limit is cleared for registers that take every value
  // and for variants past the register's list
  localparam int NUM_ILLEGAL = 8;

  function automatic logic [31:0] illegal_value(input logic [7:0] off, input int variant,
                                                output bit has_limit);
    logic [31:0] v = '0;
    int max_size = 0;
    while ((2048 << max_size) <= TOTAL_WORDS && max_size < 5) max_size++;
    has_limit = 1'b1;
    case (off)
      O_CTRL:
      case (variant)
        0: v = 32'h0000_0100;
        1: v = 32'h0000_0106;
        2: v = 32'h0000_0011;
        3: v = {16'd0, 8'd1, 5'($urandom), 3'($urandom) & 3'b110};
        default: has_limit = 1'b0;
      endcase
      O_FRAME:
      case (variant)
        0: v = {9'd0, 7'd16, 9'd0, 7'd65};
        1: v = {9'd0, 7'd65, 9'd0, 7'd16};
        2: v = {9'd0, 7'd16, 9'd0, 7'd0};
        3: v = {9'd0, 7'd0, 9'd0, 7'd16};
        4: v = {9'd0, 7'd16, 9'd0, 7'($urandom_range(66, 127))};
        5: v = {9'd0, 7'($urandom_range(66, 127)), 9'd0, 7'd16};
        default: has_limit = 1'b0;
      endcase
      O_PART:
      case (variant)
        0: v = {21'd0, 3'(max_size + 1), 3'd0, 5'd0};
        1: v = {21'd0, 3'd7, 3'd0, 5'($urandom)};
        2: v = {21'd0, 3'($urandom_range(max_size + 1, 7)), 3'd0, 5'($urandom)};
        default: has_limit = 1'b0;
      endcase
      O_HCFG:
      case (variant)
        0: v = {21'd0, 3'd0, 4'd0, 4'd4};
        1: v = {21'd0, 3'd5, 4'd0, 4'd4};
        2: v = {21'd0, 3'd2, 4'd0, 4'd0};
        3: v = {21'd0, 3'd2, 4'd0, 4'd9};
        4: v = {21'd0, 3'($urandom_range(5, 7)), 4'd0, 4'($urandom_range(9, 15))};
        default: has_limit = 1'b0;
      endcase
      O_LEARN:
      case (variant)
        0: v = {7'd0, 9'd256, 12'd0, 4'd10};
        1: v = {7'd0, 9'd257, 12'd0, 4'd9};
        2: v = {7'd0, 9'($urandom_range(257, 511)), 12'd0, 4'($urandom_range(0, 15))};
        default: has_limit = 1'b0;
      endcase
      O_TLEVEL:
      case (variant)
        0: v = 32'd9;
        1: v = 32'($urandom_range(10, 15));
        default: has_limit = 1'b0;
      endcase
      O_TTHRESH:
      case (variant)
        0: v = {3'd0, 13'd0, 3'd0, 13'd4097};
        1: v = {3'd0, 13'd4097, 3'd0, 13'd4096};
        2: v = {3'd0, 13'($urandom_range(0, 8191)), 3'd0, 13'($urandom_range(4097, 8191))};
        default: has_limit = 1'b0;
      endcase
      O_DEPTH:
      case (variant)
        0: v = 32'd103;
        1: v = 32'd0;
        2: v = 32'($urandom_range(0, 103));
        default: has_limit = 1'b0;
      endcase
      default: has_limit = 1'b0;
    endcase
    return v;
  endfunction

  localparam int NUM_RW_OFFSETS = 14;
  localparam logic [7:0] RW_OFFSETS[NUM_RW_OFFSETS] = '{
      O_FRAME,
      O_PART,
      O_HASH,
      O_HCFG,
      O_PIXEL,
      O_LEARN,
      O_TLEVEL,
      O_TTHRESH,
      O_RATE,
      O_DEPTH,
      O_APID,
      O_WDG,
      O_CTRL,
      O_DEAD
  };

  task automatic test_register_access();
    bit has_limit;
    logic [31:0] v;

    // Global read-write registers
    repeat (4) begin
      apb_write(A_SLOT0, $urandom);
      apb_write(A_SLOT1, $urandom, 1'b0, 1'b0);
      apb_write(A_SCRUB, {15'd0, 1'($urandom), 16'(pick(8, 65535))});
      apb_write(A_SCRUB, {15'd0, 1'($urandom), 16'(pick(0, 7))}, 1'b1);
      apb_write(A_ERR_EN, $urandom);
      apb_write(A_EVT_EN, $urandom);
      apb_check(A_SLOT0);
      apb_check(A_SLOT1);
      apb_check(A_SCRUB);
      apb_check(A_ERR_EN);
      apb_check(A_EVT_EN);
    end

    // Read-only and counter registers ignore writes
    for (int a = 0; a <= 12'h44; a += 4) begin
      if (a != A_SLOT0 && a != A_SLOT1 && a != A_SCRUB && a != A_ERR_EN && a != A_EVT_EN &&
          a != A_ERR_ST && a != A_EVT_ST) begin
        apb_write(12'(a), $urandom);
        apb_check(12'(a));
      end
    end

    // Channel registers while disabled and idle
    for (int c = 0; c < NC; c++) begin
      for (int r = 0; r < 6; r++) begin
        for (int i = 0; i < NUM_RW_OFFSETS; i++) begin
          logic [7:0] off = RW_OFFSETS[i];
          if (off == O_DEAD) off = O_DEAD + 4 * $urandom_range(0, 15);
          apb_write(ch_addr(c, off), legal_value(off, c));
          apb_check(ch_addr(c, off));
          for (int variant = 0; variant < NUM_ILLEGAL; variant++) begin
            v = illegal_value(off, variant, has_limit);
            if (has_limit) begin
              apb_write(ch_addr(c, off), v, 1'b1);
              apb_check(ch_addr(c, off));
            end
          end
        end
      end
      for (int off = 8'h80; off <= 8'hAC; off += 4) begin
        apb_write(ch_addr(c, 8'(off)), $urandom);
        apb_check(ch_addr(c, 8'(off)));
      end
      apb_write(ch_addr(c, O_STATUS), $urandom & ~32'h8);
      apb_check(ch_addr(c, O_STATUS));
    end

    // Absent channels, unused offsets and unaligned addresses
    for (int i = 0; i < 40; i++) begin
      logic [11:0] a = $urandom;
      if (a[1:0] == 2'b00 && a[11:8] >= 1 && a[11:8] <= NC && a[7:0] < 8'hB0) a[1:0] = 2'b10;
      if (a[1:0] == 2'b00 && a[11:8] == 0 && a[7:0] <= 8'h40) a[1:0] = 2'b01;
      if (a[1:0] == 2'b00 && a[11:8] >= ENC_BASE[11:8] && a[11:8] < ENC_BASE[11:8] + NC &&
          a[7:0] <= EO_ERRORS)
        a[1:0] = 2'b11;
      apb_write(a, $urandom);
    end
    for (int c = NC; c < 7; c++) apb_write(ch_addr(c, O_CTRL), 32'h1);
    for (int c = NC; c < 8; c++) begin
      apb_write(enc_addr(c, EO_SEED), $urandom);
      apb_write(enc_addr(c, EO_CMD), 32'h7);
      apb_write(enc_addr(c, EO_CMD), 32'h1);
      apb_check(enc_addr(c, EO_SEED));
    end
    apb_write(12'h0C, $urandom);
    apb_write(12'h1C, $urandom);
    apb_write(ch_addr(0, 8'h3C), $urandom);
    apb_write(ch_addr(0, 8'hB0), $urandom);
    apb_write(ch_addr(0, O_UNUSED10), $urandom);
    apb_check(ch_addr(0, O_UNUSED10));
    apb_write(enc_addr(0, EO_ERRORS + 4), $urandom);
    apb_write(enc_addr(0, 8'hFC), $urandom);
    apb_write(A_SLOT0 | 12'h2, 32'hDEAD_BEEF);
    apb_write(ch_addr(0, O_FRAME) | 12'h1, 32'h0000_0000);
    read_all_registers(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Slot table register
  localparam int SLOT_SWEEP = 2000;
  localparam int NUM_SLOT_BASES = 6;
  // Legal tables in every build: the reset table, the host with one slot,
  // channels five apart with a spare scrubber slot, channel 0 four apart,
  // channel 0 with two slots three apart, scrubber and host three apart
  localparam logic [63:0] SLOT_BASES[NUM_SLOT_BASES] = '{
      64'h3210_5432_1054_3210,
      64'h3210_F432_1054_3210,
      64'hF432_1053_2104_3210,
      64'hF320_1530_2140_3210,
      64'hF321_0532_0143_0210,
      64'h3210_3251_0532_4104
  };
  int slot_accepted = 0;
  int slot_refused = 0;
  int slot_refused_alone[4];

  // A code that owns nothing: 15, or with varied set also 6 to 14 and the
  // channels that the build lacks
  function automatic logic [3:0] idle_code(input bit varied);
    int roll;
    if (!varied) return 4'd15;
    roll = $urandom_range(0, 9 + (4 - NC));
    if (roll <= 8) return 4'(6 + roll);
    if (roll == 9) return 4'd15;
    return 4'(NC + roll - 10);
  endfunction

  function automatic logic [3:0] requester_code(input int index);
    if (index < NC) return 4'(index);
    return (index == NC) ? 4'd4 : 4'd5;
  endfunction

  // Turned by shift slots, mirrored first if asked
  function automatic logic [63:0] slot_turn(input logic [63:0] t, input int shift,
                                            input bit mirror);
    logic [63:0] turned;
    for (int s = 0; s < 16; s++) begin
      int to = ((mirror ? 16 - s : s) + shift) % 16;
      turned[4*to+:4] = t[4*s+:4];
    end
    return turned;
  endfunction

  // Channel codes swapped at random and unowned slots given varied codes,
  // which keeps a legal table legal
  function automatic logic [63:0] slot_disguise(input logic [63:0] t);
    int map[4] = '{0, 1, 2, 3};
    map.shuffle();
    for (int s = 0; s < 16; s++) begin
      if (t[4*s+:4] < 4) t[4*s+:4] = 4'(map[t[4*s+:4]]);
      else if (t[4*s+:4] > 5) t[4*s+:4] = idle_code(1'b1);
    end
    return t;
  endfunction

  function automatic logic [63:0] random_legal_table();
    logic [63:0] t;
    t = SLOT_BASES[$urandom_range(0, NUM_SLOT_BASES-1)];
    return slot_disguise(slot_turn(t, $urandom_range(0, 15), 1'($urandom)));
  endfunction

  // A base table, turned and with its channel codes rotated, with owner
  // written at first and distance slots after it, such that the rules broken
  // are exactly faults. Where no base gives that, faults may come with
  // others, which is counted.
  int slot_pairs_mixed = 0;

  task automatic find_pair_table(input logic [3:0] owner, input int first, input int distance,
                                 input int faults, output logic [63:0] t);
    for (int pass = 0; pass < 2; pass++) begin
      for (int base = 0; base < NUM_SLOT_BASES; base++) begin
        for (int mirror = 0; mirror < 2; mirror++) begin
          for (int shift = 0; shift < 64; shift++) begin
            int found;
            t = slot_turn(SLOT_BASES[base], shift % 16, 1'(mirror));
            for (int s = 0; s < 16; s++) begin
              if (t[4*s+:4] < 4) t[4*s+:4] = 4'((t[4*s+:4] + shift / 16) % 4);
            end
            t[4*first+:4] = owner;
            t[4*((first+distance)%16)+:4] = owner;
            found = slot_table_faults(t);
            if (found == faults || (pass == 1 && faults != 0 && (found & faults) == faults)) begin
              if (pass == 1) slot_pairs_mixed++;
              return;
            end
          end
        end
      end
    end
    fail($sformatf(
         "stimulus: no table with owner %0d at slots %0d and %0d and faults %0d",
         owner,
         first,
         (first + distance) % 16,
         faults
         ));
    t = SLOT_RESET;
  endtask

  // Both halves, then the read-back and the table in use checked directly
  task automatic slot_write(input logic [63:0] t, input bit refused);
    logic [63:0] in_use;
    logic [31:0] rdata;
    int faults;
    in_use = cfg_slot_table;
    faults = slot_table_faults(t);
    if (refused != (faults != 0)) begin
      fail($sformatf("stimulus: table %h has faults %0d", t, faults));
    end
    apb_write(A_SLOT0, t[31:0]);
    if (cfg_slot_table !== in_use) fail("SLOT_TABLE0 write changed the table in use");
    apb_write(A_SLOT1, t[63:32], refused);
    if (refused && cfg_slot_table !== in_use) begin
      fail($sformatf("refused table %h changed the table in use to %h", t, cfg_slot_table));
    end
    if (!refused && cfg_slot_table !== t) begin
      fail($sformatf("accepted table %h, table in use %h", t, cfg_slot_table));
    end
    apb_read(A_SLOT0, rdata);
    if (rdata !== t[31:0]) fail($sformatf("SLOT_TABLE0 reads %h after %h", rdata, t[31:0]));
    apb_read(A_SLOT1, rdata);
    if (rdata !== (refused ? in_use[63:32] : t[63:32])) begin
      fail($sformatf("SLOT_TABLE1 reads %h after table %h", rdata, t));
    end
    if (refused) slot_refused++;
    else slot_accepted++;
    for (int rule = 0; rule < 4; rule++) if (faults == (1 << rule)) slot_refused_alone[rule]++;
  endtask

  task automatic test_slot_table();
    logic [31:0] rdata;
    logic [63:0] t;
    logic [63:0] in_use;
    logic [ 3:0] owner;

    for (int rule = 0; rule < 4; rule++) slot_refused_alone[rule] = 0;

    // Reset table in use, and legal when written back
    if (cfg_slot_table !== SLOT_RESET) fail("table in use after reset");
    apb_read(A_SLOT0, rdata);
    if (rdata !== SLOT_RESET[31:0]) fail($sformatf("SLOT_TABLE0 reads %h after reset", rdata));
    apb_read(A_SLOT1, rdata);
    if (rdata !== SLOT_RESET[63:32]) fail($sformatf("SLOT_TABLE1 reads %h after reset", rdata));
    slot_write(SLOT_RESET, 1'b0);

    // Channel 0 in slots 8 and 9: refused, CONFIG cause set, low half kept
    apb_write(A_ERR_ST, ALL_CAUSES);
    apb_read(A_ERR_ST, rdata);
    if (rdata[E_CONFIG]) fail("CONFIG cause set before the refused table");
    apb_write(A_SLOT0, 32'h1054_3210);
    apb_write(A_SLOT1, 32'h3210_5400, 1'b1);
    if (cfg_slot_table !== SLOT_RESET) fail("refused table reached the table in use");
    apb_read(A_SLOT0, rdata);
    if (rdata !== 32'h1054_3210) fail($sformatf("SLOT_TABLE0 reads %h after a refusal", rdata));
    apb_read(A_ERR_ST, rdata);
    if (!rdata[E_CONFIG]) fail("CONFIG cause not set by a refused table");
    apb_write(A_ERR_EN, 32'(1 << E_CONFIG));
    check_irq("refused slot table");
    apb_write(A_ERR_ST, 32'(1 << E_CONFIG));
    check_irq("refused slot table cleared");
    slot_write(SLOT_BASES[2], 1'b0);
    apb_read(A_ERR_ST, rdata);
    if (rdata[E_CONFIG]) fail("CONFIG cause set by an accepted table");
    apb_write(A_ERR_EN, 32'h0);

    // The example of the register description, refused only in builds that
    // have channel 2, whose step grows to twelve slots
    slot_write({32'h3210_5433, 32'h1054_3210}, NC >= 3);

    // A requester without a slot, the host with three slots
    for (int i = 0; i < NC + 2; i++) begin
      for (int varied = 0; varied < 2; varied++) begin
        t = SLOT_RESET;
        for (int s = 0; s < 16; s++) begin
          if (t[4*s+:4] == requester_code(i)) t[4*s+:4] = idle_code(varied);
        end
        slot_write(t, 1'b1);
      end
    end
    for (int base = 0; base < NUM_SLOT_BASES; base++) begin
      t = SLOT_BASES[base];
      for (int s = 0; s < 16; s++) if (t[4*s+:4] == 4'd4) t[4*s+:4] = idle_code(1'b1);
      slot_write(t, 1'b1);
    end
    t = SLOT_BASES[2];
    t[4*4+:4] = 4'd5;
    t[4*15+:4] = 4'd5;
    slot_write(t, 1'b1);
    if (slot_table_faults(t) != RULE_HOST) fail("stimulus: host table");

    // Channel 0 with a step of seven slots, then of six
    slot_write(64'h4320_1532_01F4_3210, 1'b1);
    if (slot_table_faults(64'h4320_1532_01F4_3210) != RULE_CHANNEL) begin
      fail("stimulus: channel step of seven");
    end
    slot_write(64'h4320_1532_10F4_3210, 1'b0);

    // Channels that the build lacks own nothing and may sit side by side
    for (int c = NC; c < 4; c++) begin
      find_pair_table(4'(c), 3, 1, 0, t);
      slot_write(t, 1'b0);
    end

    // Two slots of one requester: adjacent, two apart, across the halves
    // and across the wrap, then three apart
    for (int i = 0; i < NC + 2; i++) begin
      owner = requester_code(i);
      find_pair_table(owner, 0, 1, RULE_SPACING, t);
      slot_write(t, 1'b1);
      find_pair_table(owner, 7, 1, RULE_SPACING, t);
      slot_write(t, 1'b1);
      find_pair_table(owner, 4, 2, RULE_SPACING, t);
      slot_write(t, 1'b1);
      find_pair_table(owner, 7, 2, RULE_SPACING, t);
      slot_write(t, 1'b1);
      find_pair_table(owner, 15, 1, RULE_SPACING, t);
      slot_write(t, 1'b1);
      find_pair_table(owner, 15, 2, RULE_SPACING, t);
      slot_write(t, 1'b1);
      find_pair_table(owner, 14, 2, RULE_SPACING, t);
      slot_write(t, 1'b1);
      find_pair_table(owner, 14, 3, 0, t);
      slot_write(t, 1'b0);
      find_pair_table(owner, 15, 3, 0, t);
      slot_write(t, 1'b0);
    end

    // Legal tables other than the reset one
    for (int base = 1; base < NUM_SLOT_BASES; base++) slot_write(SLOT_BASES[base], 1'b0);

    // SLOT_TABLE0 alone changes nothing in use, for longer than a wheel
    in_use = cfg_slot_table;
    apb_write(A_SLOT0, SLOT_BASES[3][31:0]);
    repeat (40) @(negedge clk);
    if (cfg_slot_table !== in_use) fail("SLOT_TABLE0 alone changed the table in use");
    apb_check(A_SLOT0);
    apb_check(A_SLOT1);

    // SLOT_TABLE1 alone is checked with the stored low half
    apb_write(A_SLOT1, SLOT_BASES[3][63:32], 1'b0);
    if (cfg_slot_table !== SLOT_BASES[3]) fail("SLOT_TABLE1 alone not taken");
    apb_write(A_SLOT0, 32'h0000_0000);
    apb_write(A_SLOT1, SLOT_RESET[63:32], 1'b1);
    if (cfg_slot_table !== SLOT_BASES[3]) fail("refused SLOT_TABLE1 changed the table");
    apb_check(A_SLOT0);
    apb_check(A_SLOT1);

    // Random tables against the testbench rules: legal ones, legal ones with
    // one or two slots changed, and random words
    for (int n = 0; n < SLOT_SWEEP; n++) begin
      int kind = $urandom_range(0, 9);
      if (kind < 2) begin
        t = {$urandom, $urandom};
      end else begin
        t = random_legal_table();
        if (kind >= 5) begin
          repeat ($urandom_range(1, 2)) begin t[4*$urandom_range(0, 15)+:4] = chance(70) ?
              requester_code($urandom_range(0, NC + 1)) : 4'($urandom);
              end
        end
      end
      if (chance(10)) begin
        in_use = cfg_slot_table;
        apb_write(A_SLOT0, t[31:0]);
        if (cfg_slot_table !== in_use) fail("SLOT_TABLE0 alone changed the table in use");
      end else if (chance(10)) begin
        t[31:0] = m_slot_next;
        in_use  = cfg_slot_table;
        apb_write(A_SLOT1, t[63:32], !slot_table_legal(t));
        if (cfg_slot_table !== (slot_table_legal(t) ? t : in_use)) begin
          fail($sformatf("SLOT_TABLE1 alone: table in use %h after %h", cfg_slot_table, t));
        end
      end else begin
        slot_write(t, !slot_table_legal(t));
      end
    end
    $display("%s: slot tables %0d accepted, %0d refused, alone %0d %0d %0d %0d, pairs mixed %0d",
             TB_NAME, slot_accepted, slot_refused, slot_refused_alone[0], slot_refused_alone[1],
             slot_refused_alone[2], slot_refused_alone[3], slot_pairs_mixed);
    if (slot_accepted < SLOT_SWEEP / 5 || slot_refused < SLOT_SWEEP / 5) begin
      fail("slot table sweep too one-sided");
    end
    for (int rule = 0; rule < 4; rule++) begin
      if (slot_refused_alone[rule] < 5) fail($sformatf("rule %0d rarely broken alone", rule));
    end

    // Leave a legal table that is not the reset one
    slot_write(SLOT_BASES[3], 1'b0);
    apb_write(A_ERR_ST, ALL_CAUSES);
  endtask

  // Set the partition of a channel while it is idle
  // The channel stays locked in the first cycle after a disable
  task automatic set_partition(input int c, input int base, input int size);
    if (m_enable_q[c] && !m_enable[c]) @(negedge clk);
    apb_write(ch_addr(c, O_PART), {21'd0, 3'(size), 3'd0, 5'(base)});
  endtask

  task automatic test_locks();
    logic [31:0] v;
    int other;

    // Enabling before the initial clear is checked in the reset test. Here
    // every channel gets its reset partition back and is enabled.
    for (int c = 0; c < NC; c++) begin
      set_partition(c, c << part_size_reset(), part_size_reset());
      apb_write(ch_addr(c, O_CTRL), 32'h1);
    end
    read_all_registers(1'b0);

    // Locked fields refused while enabled, frame settings accepted
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < NUM_RW_OFFSETS; i++) begin
        logic [7:0] off = RW_OFFSETS[i];
        if (off == O_DEAD) off = O_DEAD + 4 * $urandom_range(0, 15);
        v = legal_value(off, c);
        apb_write(ch_addr(c, off), v, is_locked(off));
        apb_check(ch_addr(c, off));
      end
      // CTRL while enabled: rewrite keeps ENABLE, CLEAR refused, PERIOD 1 refused
      apb_write(ch_addr(c, O_CTRL), 32'h0000_0507);
      apb_write(ch_addr(c, O_CTRL), 32'h0000_0011, 1'b1);
      apb_write(ch_addr(c, O_CTRL), 32'h0000_0101, 1'b1);
      apb_write(ch_addr(c, O_CTRL), 32'h0000_0009);
      apb_check(ch_addr(c, O_CTRL));
    end

    // Disable channel 0 while another unit still holds work: busy keeps the lock
    @(negedge clk);
    lrn_busy[0] = 1'b1;
    apb_write(ch_addr(0, O_CTRL), 32'h0);
    apb_write(ch_addr(0, O_FRAME), {9'd0, 7'd8, 9'd0, 7'd8}, 1'b1);
    apb_write(ch_addr(0, O_CTRL), 32'h1, 1'b1);
    apb_write(ch_addr(0, O_CTRL), 32'h10, 1'b1);
    apb_check(ch_addr(0, O_STATUS));
    apb_check(A_STATUS);
    lrn_busy[0] = 1'b0;
    mem_ch_busy[0] = 1'b1;
    apb_write(ch_addr(0, O_HASH), $urandom, 1'b1);
    apb_write(ch_addr(0, O_CTRL), 32'h1, 1'b1);
    mem_ch_busy[0] = 1'b0;
    enc_busy[0] = 1'b1;
    apb_write(ch_addr(0, O_DEAD), $urandom, 1'b1);
    apb_check(ch_addr(0, O_STATUS));
    enc_busy[0] = 1'b0;
    @(negedge clk);
    apb_write(ch_addr(0, O_FRAME), {9'd0, 7'd8, 9'd0, 7'd8});

    // An enabled encoder alone does not make the channel read busy
    if (NC > 1) begin
      enc_busy[1] = 1'b1;
      apb_check(ch_addr(1, O_STATUS));
      enc_busy[1] = 1'b0;
    end

    // Partition checks on enable: misaligned, past the memory, overlapping
    set_partition(0, 1, 1);
    apb_write(ch_addr(0, O_CTRL), 32'h1, 1'b1);
    set_partition(0, 6, 2);
    apb_write(ch_addr(0, O_CTRL), 32'h1, 1'b1);
    if (TOTAL_UNITS < 32) begin
      set_partition(0, TOTAL_UNITS, 0);
      apb_write(ch_addr(0, O_CTRL), 32'h1, 1'b1);
    end
    set_partition(0, TOTAL_UNITS - 1, 0);
    apb_write(ch_addr(0, O_CTRL), 32'h1, 1'b0, 1'b0);
    apb_write(ch_addr(0, O_CTRL), 32'h0);
    if (NC > 1) begin
      // Overlap with a channel that is disabled but still busy
      apb_write(ch_addr(NC - 1, O_CTRL), 32'h0);
      set_partition(0, 0, 0);
      apb_write(ch_addr(0, O_CTRL), 32'h1);
      apb_write(ch_addr(0, O_CTRL), 32'h0);
      @(negedge clk);
      lrn_busy[NC-1] = 1'b1;
      set_partition(0, m_base[NC-1], 0);
      apb_write(ch_addr(0, O_CTRL), 32'h1, 1'b1);
      lrn_busy[NC-1] = 1'b0;
      @(negedge clk);
      apb_write(ch_addr(0, O_CTRL), 32'h1);
      // Now the other channel overlaps an enabled one
      apb_write(ch_addr(NC - 1, O_CTRL), 32'h1, 1'b1);
      apb_write(ch_addr(0, O_CTRL), 32'h0);
      set_partition(0, 0, 0);
      apb_write(ch_addr(NC - 1, O_CTRL), 32'h1);
    end
    set_partition(0, 0, 0);

    // Clear: accepted only while disabled and idle, busy until it ends
    clear_len_min = 30;
    apb_write(ch_addr(0, O_CTRL), 32'h11, 1'b1);
    apb_write(ch_addr(0, O_CTRL), 32'h10);
    apb_check(ch_addr(0, O_STATUS));
    apb_check(ch_addr(0, O_CTRL));
    apb_write(ch_addr(0, O_CTRL), 32'h10, 1'b1);
    apb_write(ch_addr(0, O_CTRL), 32'h1, 1'b1);
    apb_write(ch_addr(0, O_HASH), $urandom, 1'b1);
    while (scb_clear_busy[0] || m_clear_pend[0] || m_clear_busy_q[0]) @(negedge clk);
    clear_len_min = 4;
    apb_check(ch_addr(0, O_STATUS));
    apb_write(ch_addr(0, O_HASH), $urandom);
    if (clear_pulses[0] != m_clear_starts[0]) begin
      fail($sformatf("%0d clear starts, expected %0d", clear_pulses[0], m_clear_starts[0]));
    end

    // Swap requests: pending until a frame start takes them
    apb_write(ch_addr(0, O_CTRL), 32'h1);
    apb_write(ch_addr(0, O_CTRL), 32'h9);
    apb_check(ch_addr(0, O_CTRL));
    @(negedge clk);
    ing_sof_taken[0] = 1'b1;
    @(negedge clk);
    ing_sof_taken[0] = 1'b0;
    apb_check(ch_addr(0, O_CTRL));
    apb_write(ch_addr(0, O_CTRL), 32'h0);

    // Reads of the status words with every unit state bit
    for (int c = 0; c < NC; c++) begin
      lrn_active_half[c] = 1'b1;
      lrn_shadow_on[c] = 1'b1;
      sco_trigger[c] = 1'b1;
      lrn_swap_pending[c] = 1'b1;
      sco_max_latency[c*16+:16] = 16'hA5C3 + c;
      apb_check(ch_addr(c, O_STATUS));
      apb_check(ch_addr(c, O_CTRL));
      apb_check(ch_addr(c, O_LATENCY));
      lrn_active_half[c] = 1'b0;
      lrn_shadow_on[c] = 1'b0;
      sco_trigger[c] = 1'b0;
      lrn_swap_pending[c] = 1'b0;
    end
    read_all_registers(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // CTRL.CLEAR on the partition checks that ENABLE makes
  task automatic clear_write(input int c, input bit refused, input bit wait_done = 1'b1);
    apb_write(ch_addr(c, O_CTRL), 32'h10, refused);
    if (!refused && wait_done)
      while (scb_clear_busy[c] || m_clear_pend[c] || m_clear_busy_q[c]) @(negedge clk);
  endtask

  task automatic wait_clears();
    for (int c = 0; c < NC; c++) begin
      while (scb_clear_busy[c] || m_clear_pend[c] || m_clear_busy_q[c]) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // A busy flag that changes around a write. The write is checked at the end
  // of its setup phase against the flags as the host registered them at the
  // edge before, so a change in the cycle before the setup phase counts and
  // a change in the setup or access phase does not.
  localparam int LOCK_SOURCES = 5;
  localparam int WEIGHT_SOURCE = 4;

  task automatic lock_flag(input int c, input int source, input logic value);
    case (source)
      0: lrn_busy[c] = value;
      1: mem_ch_busy[c] = value;
      2: enc_busy[c] = value;
      3: scb_clear_busy[c] = value;
      default: wt_hold[c] = value ? 100000 : 0;
    endcase
  endtask

  task automatic test_lock_timing();
    logic [11:0] addr;
    logic [31:0] value;
    bit refused;
    int checked = 0;

    // A write right after a disable is refused, the next one accepted
    for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_CTRL), 32'h0);
    wait_clears();
    for (int c = 0; c < NC; c++) begin
      set_partition(c, c << part_size_reset(), part_size_reset());
    end
    for (int c = 0; c < NC; c++) begin
      apb_write(ch_addr(c, O_CTRL), 32'h1);
      apb_write(ch_addr(c, O_CTRL), 32'h0);
      apb_write(ch_addr(c, O_FRAME), {9'd0, 7'd2, 9'd0, 7'd3}, 1'b1);
      apb_write(ch_addr(c, O_FRAME), {9'd0, 7'd3, 9'd0, 7'd2});
      apb_check(ch_addr(c, O_FRAME));
    end

    for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_CTRL), 32'h0);
    wait_clears();
    wait_weight_idle();
    clear_model_on = 1'b0;
    for (int c = 0; c < NC; c++) begin
      for (int source = 0; source < LOCK_SOURCES; source++) begin
        for (int rise = 0; rise < 2; rise++) begin
          for (int change = -1; change <= 1; change++) begin
            // The weight stand-in drives its flag at the falling edge, so its
            // hold count is set at the rising edge before.
            if (source == WEIGHT_SOURCE) @(posedge clk);
            lock_flag(c, source, !rise);
            repeat (3) @(negedge clk);
            if (source == WEIGHT_SOURCE) begin
              addr  = enc_addr(c, EO_THRESH + 8'(4 * pick(0, 15)));
              value = $urandom & 32'h001F_FFFF;
            end else begin
              addr  = ch_addr(c, O_FRAME);
              value = {9'd0, 7'(pick(1, 64)), 9'd0, 7'(pick(1, 64))};
            end
            refused = (change < 0) ? rise : !rise;

            // The write's setup phase starts two falling edges from here,
            // and the flag changes change edges after that
            fork
              begin
                repeat (2) @(negedge clk);
                apb_write(addr, value, refused);
              end
              begin
                if (source == WEIGHT_SOURCE) begin
                  repeat (change + 2) @(posedge clk);
                end else begin
                  repeat (change + 2) @(negedge clk);
                end
                lock_flag(c, source, rise);
              end
            join
            apb_check(addr);
            if (source == WEIGHT_SOURCE) @(posedge clk);
            lock_flag(c, source, 1'b0);
            checked++;
          end
        end
      end
    end
    repeat (3) @(negedge clk);
    clear_model_on = 1'b1;
    $display("%s: %0d writes around a change of a busy flag", TB_NAME, checked);
  endtask

  localparam int CLEAR_SWEEP = 200;

  task automatic test_clear_checks();
    logic [31:0] rdata;
    int last = NC - 1;
    int span = 1 << part_size_reset();
    int refused_before;
    int starts_before = 0;
    int sweep_starts = 0;

    // Channel 0 disabled and idle, the others enabled at their reset partitions
    apb_write(A_ERR_ST, ALL_CAUSES);
    set_partition(0, 0, 0);
    clear_write(0, 1'b0);
    apb_read(A_ERR_ST, rdata);
    if (rdata[E_CONFIG]) fail("CONFIG cause set by an accepted clear");

    // Misaligned
    set_partition(0, 1, 1);
    clear_write(0, 1'b1);
    apb_read(A_ERR_ST, rdata);
    if (!rdata[E_CONFIG]) fail("CONFIG cause not set by a refused clear");
    apb_write(A_ERR_ST, 32'(1 << E_CONFIG));
    set_partition(0, 2, 2);
    clear_write(0, 1'b1);
    set_partition(0, 3, 1);
    clear_write(0, 1'b1);

    // Past the memory. In the default depth every aligned partition fits,
    // so the last unit is the only case, misaligned as well.
    set_partition(0, TOTAL_UNITS - 1, 1);
    clear_write(0, 1'b1);
    if (TOTAL_UNITS < 32) begin
      set_partition(0, TOTAL_UNITS, 0);
      clear_write(0, 1'b1);
    end

    // Other CTRL writes do not look at the partition
    apb_write(ch_addr(0, O_CTRL), 32'h0000_0406);
    apb_write(ch_addr(0, O_CTRL), 32'h0);

    if (NC > 1) begin
      // Overlap with an enabled channel: its first unit, its last one, a
      // partition round it, then the unit just below it
      set_partition(0, m_base[1], 0);
      clear_write(0, 1'b1);
      set_partition(0, m_base[1] + span - 1, 0);
      clear_write(0, 1'b1);
      set_partition(0, 0, part_size_reset() + 1);
      clear_write(0, 1'b1);
      set_partition(0, m_base[1] - 1, 0);
      clear_write(0, 1'b0);

      // Overlap with a disabled channel that is still busy, for each busy
      // source and for a clear of its own that is running
      apb_write(ch_addr(last, O_CTRL), 32'h0);
      set_partition(0, m_base[last] + 1, 0);
      for (int source = 0; source < 4; source++) begin
        @(negedge clk);
        case (source)
          0: lrn_busy[last] = 1'b1;
          1: mem_ch_busy[last] = 1'b1;
          2: enc_busy[last] = 1'b1;
          default: begin
            clear_len_min = 30;
            clear_write(last, 1'b0, 1'b0);
          end
        endcase
        // the host sees a unit's busy flag one edge later
        @(negedge clk);
        if (!m_busy(last)) fail($sformatf("stimulus: channel %0d not busy", last));
        clear_write(0, 1'b1);
        lrn_busy[last] = 1'b0;
        mem_ch_busy[last] = 1'b0;
        enc_busy[last] = 1'b0;
      end
      while (scb_clear_busy[last] || m_clear_pend[last] || m_clear_busy_q[last]) @(negedge clk);
      clear_len_min = 4;

      // The same partition with that channel idle, past the memory next to
      // it, and the last unit
      clear_write(0, 1'b0);
      set_partition(0, TOTAL_UNITS - 1, 1);
      clear_write(0, 1'b1);
      set_partition(0, TOTAL_UNITS - 1, 0);
      clear_write(0, 1'b0);

      // The other way round: channel 0 clearing blocks the overlapping channel
      clear_len_min = 30;
      clear_write(0, 1'b0, 1'b0);
      clear_write(last, 1'b1);
      apb_write(ch_addr(last, O_CTRL), 32'h1, 1'b1);
      while (scb_clear_busy[0] || m_clear_pend[0] || m_clear_busy_q[0]) @(negedge clk);
      clear_len_min = 4;

      set_partition(0, 0, 0);
      apb_write(ch_addr(last, O_CTRL), 32'h1);
    end else begin
      set_partition(0, TOTAL_UNITS - 1, 0);
      clear_write(0, 1'b0);
      set_partition(0, 0, 0);
    end

    // Random partitions and channel states, then CLEAR or ENABLE on one
    // channel, each write judged by the model
    refused_before = clear_part_refusals;
    for (int c = 0; c < NC; c++) starts_before += m_clear_starts[c];
    for (int n = 0; n < CLEAR_SWEEP; n++) begin
      int target = $urandom_range(0, NC - 1);
      for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_CTRL), 32'h0);
      for (int c = 0; c < NC; c++) begin
        apb_write(ch_addr(c, O_PART), {
                  21'd0, 3'($urandom_range(0, 5)), 3'd0, 5'($urandom_range(0, TOTAL_UNITS - 1))},
                  1'b0, 1'b0);
      end
      for (int c = 0; c < NC; c++) begin
        if (c != target && chance(50)) apb_write(ch_addr(c, O_CTRL), 32'h1, 1'b0, 1'b0);
      end
      @(negedge clk);
      for (int c = 0; c < NC; c++) if (c != target && chance(25)) lrn_busy[c] = 1'b1;
      apb_write(ch_addr(target, O_CTRL), chance(75) ? 32'h10 : 32'h1, 1'b0, 1'b0);
      lrn_busy = '0;
      wait_clears();
    end
    for (int c = 0; c < NC; c++) sweep_starts += m_clear_starts[c];
    sweep_starts -= starts_before;
    $display("%s: clear sweep %0d refused for the partition alone, %0d clears started", TB_NAME,
             clear_part_refusals - refused_before, sweep_starts);
    if (clear_part_refusals - refused_before < CLEAR_SWEEP / 10 || sweep_starts < CLEAR_SWEEP / 10) begin
      fail("clear sweep too one-sided");
    end

    // Back to channel 0 disabled at unit 0 and the others enabled
    for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_CTRL), 32'h0);
    wait_clears();
    for (int c = 0; c < NC; c++) set_partition(c, c << part_size_reset(), part_size_reset());
    set_partition(0, 0, 0);
    for (int c = 1; c < NC; c++) apb_write(ch_addr(c, O_CTRL), 32'h1);

    for (int c = 0; c < NC; c++) begin
      if (clear_pulses[c] != m_clear_starts[c]) begin
        fail($sformatf(
             "channel %0d: %0d clear starts, expected %0d", c, clear_pulses[c], m_clear_starts[c]));
      end
    end
    apb_write(A_ERR_ST, ALL_CAUSES);
    read_all_registers(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Encoder block: every field, refusals, commands, READ results and events
  localparam logic [31:0] MULTI_COMMANDS[6] = '{
      32'h3,
      32'h5,
      32'h6,
      32'h7,
      32'hFFFF_FFFF,
      32'h8000_0006
  };

  // A write value for an encoder register, often with the extremes of its
  // field and bits outside it set
  function automatic logic [31:0] enc_value(input logic [7:0] off);
    logic [31:0] v = $urandom;
    int roll = $urandom_range(0, 5);
    if (off >= EO_THRESH && off < EO_SEED) begin
      if (roll == 0) v = 32'h000F_FFFF;
      if (roll == 1) v = 32'h0010_0000;
      if (roll == 2) v = 32'hFFFF_FFFF;
      if (roll == 3) v = 32'h0000_0000;
    end else if (off < EO_THRESH || off == EO_ROW) begin
      if (roll == 0) v = 32'hFFFF_FFFF;
      if (roll == 1) v = 32'h0000_0000;
    end
    return v;
  endfunction

  // Every register of the block written and read back, commands left out
  task automatic enc_write_all(input int c, input bit refused);
    for (int off = 0; off <= EO_ERRORS; off += 4) begin
      if (off != EO_CMD) begin
        apb_write(enc_addr(c, 8'(off)), enc_value(8'(off)), refused);
        apb_check(enc_addr(c, 8'(off)));
      end
    end
  endtask

  task automatic enc_check_all(input int c);
    for (int off = 0; off <= 8'h8C; off += 4) apb_check(enc_addr(c, 8'(off)));
    apb_check(ch_addr(c, O_STATUS));
  endtask

  // One command with the weight memory held busy for a while after it, then
  // the refusals that weight busy brings and the result once it is done
  task automatic enc_command(input int c, input int command);
    logic [31:0] rdata;
    int written = wcmd_written[c];
    wt_extend[c] = 24;
    apb_write(enc_addr(c, EO_CMD), 32'(1 << command));
    if (wcmd_written[c] != written + 1) fail($sformatf("stimulus: command %0d not taken", command));

    // The next access sees WEIGHT_BUSY at once, whatever the weight memory's
    // start delay
    apb_read(ch_addr(c, O_STATUS), rdata);
    if (!rdata[8])
      fail($sformatf("channel %0d: WEIGHT_BUSY clear right after command %0d", c, command));
    if (rdata[1]) fail($sformatf("channel %0d: weight busy reads as BUSY", c));
    apb_write(enc_addr(c, EO_ROW), $urandom, 1'b1);
    apb_write(enc_addr(c, EO_CMD), 32'(1 << $urandom_range(0, 2)), 1'b1);
    apb_write(enc_addr(c, EO_DATA + 4 * $urandom_range(0, 4)), $urandom, 1'b1);
    apb_write(enc_addr(c, EO_CMD), 32'h0, 1'b1);
    apb_write(ch_addr(c, O_CTRL), 32'h1, 1'b1);

    // Other locked fields and the partition checks ignore weight busy
    apb_write(ch_addr(c, O_FRAME), legal_value(O_FRAME, c));
    apb_write(ch_addr(c, O_CTRL), 32'h0000_0206);
    apb_write(ch_addr(c, O_CTRL), 32'h0);
    enc_check_all(c);
    wait_weight_idle();
    enc_check_all(c);
  endtask

  task automatic test_encoder_block();
    logic [31:0] rdata;
    int reads_before;
    int last = NC - 1;

    apb_write(A_ERR_ST, ALL_CAUSES);
    for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_CTRL), 32'h0);
    wait_clears();
    wait_weight_idle();

    // Nothing has written the blocks since reset
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < KERNEL_REGS; i++) begin
        apb_read(enc_addr(c, EO_KERNEL + 4 * i), rdata);
        if (rdata !== {7'd0, KERNEL_RESET[2*i+1], 7'd0, KERNEL_RESET[2*i]}) begin
          fail($sformatf("channel %0d: CONV1_KERNEL[%0d] reads %h after reset", c, i, rdata));
        end
      end
      apb_read(enc_addr(c, EO_SEED), rdata);
      if (rdata !== WEIGHT_SEED_BASE + c) fail($sformatf("channel %0d: WEIGHT_SEED %h", c, rdata));
      enc_check_all(c);
    end

    // Every field while disabled and idle
    for (int c = 0; c < NC; c++) repeat (4) enc_write_all(c, 1'b0);

    // Command writes: no bit does nothing, more than one bit is refused
    for (int c = 0; c < NC; c++) begin
      int written = wcmd_written[c];
      apb_write(enc_addr(c, EO_CMD), 32'h0);
      apb_write(enc_addr(c, EO_CMD), 32'hFFFF_FFF8);
      apb_check(ch_addr(c, O_STATUS));
      apb_check(enc_addr(c, EO_CMD));
      if (wcmd_written[c] != written) fail("stimulus: empty command counted");
      apb_write(A_ERR_ST, ALL_CAUSES);
      foreach (MULTI_COMMANDS[i]) apb_write(enc_addr(c, EO_CMD), MULTI_COMMANDS[i], 1'b1);
      apb_read(A_ERR_ST, rdata);
      if (!rdata[E_CONFIG]) fail("CONFIG cause not set by a refused command");
      if (wcmd_written[c] != written) fail("stimulus: refused command counted");
      apb_write(A_ERR_ST, ALL_CAUSES);
    end

    // Each command, with the staged row and row number checked on its pulse
    reads_before = wt_reads_done;
    for (int c = 0; c < NC; c++) begin
      for (int n = 0; n < 12; n++) begin
        apb_write(enc_addr(c, EO_ROW), $urandom);
        if (chance(50)) apb_write(enc_addr(c, EO_DATA + 4 * $urandom_range(0, 4)), $urandom);
        enc_command(c, n % 3);
      end
    end
    // READ results with and without an uncorrectable row
    for (int n = 0; n < 20; n++) begin
      int c = $urandom_range(0, NC - 1);
      enc_command(c, 1);
      apb_write(enc_addr(c, EO_DATA + 4 * $urandom_range(0, 4)), $urandom);
      apb_check(enc_addr(c, EO_WSTATUS));
    end
    if (wt_reads_done - reads_before < 20 || wt_read_errors == 0) fail("too few READ results");

    // Two channels: one weight busy does not lock the other
    if (NC > 1) begin
      wt_hold[last] = 40;
      apb_write(enc_addr(0, EO_SEED), $urandom);
      apb_write(enc_addr(last, EO_SEED), $urandom, 1'b1);
      set_partition(0, m_base[last], 0);
      apb_write(ch_addr(0, O_CTRL), 32'h1);
      apb_write(ch_addr(0, O_CTRL), 32'h0);
      set_partition(0, 0, 0);
      wait_weight_idle();
    end

    // Refused while enabled, while busy from each source and while weight busy
    for (int c = 0; c < NC; c++) begin
      apb_write(ch_addr(c, O_CTRL), 32'h1);
      enc_write_all(c, 1'b1);
      apb_write(enc_addr(c, EO_CMD), 32'(1 << $urandom_range(0, 2)), 1'b1);
      apb_write(enc_addr(c, EO_CMD), 32'h0, 1'b1);
      apb_write(enc_addr(c, 8'h8C), $urandom);
      apb_write(ch_addr(c, O_CTRL), 32'h0);
      for (int source = 0; source < 5; source++) begin
        @(negedge clk);
        case (source)
          0: lrn_busy[c] = 1'b1;
          1: mem_ch_busy[c] = 1'b1;
          2: enc_busy[c] = 1'b1;
          3: wt_hold[c] = 30;
          default: begin
            clear_len_min = 30;
            apb_write(ch_addr(c, O_CTRL), 32'h10);
          end
        endcase
        repeat (2) @(negedge clk);
        if (!m_enc_locked(c)) fail($sformatf("stimulus: channel %0d not locked", c));
        apb_write(enc_addr(c, EO_KERNEL + 4 * $urandom_range(0, 7)), $urandom, 1'b1);
        apb_write(enc_addr(c, EO_THRESH + 4 * $urandom_range(0, 15)), $urandom, 1'b1);
        apb_write(enc_addr(c, EO_DATA + 4 * $urandom_range(0, 4)), $urandom, 1'b1);
        apb_write(enc_addr(c, EO_CMD), 32'(1 << $urandom_range(0, 2)), 1'b1);
        apb_write(enc_addr(c, EO_WECC), $urandom, 1'b1);
        apb_check(ch_addr(c, O_STATUS));
        lrn_busy[c] = 1'b0;
        mem_ch_busy[c] = 1'b0;
        enc_busy[c] = 1'b0;
        wait_clears();
        wait_weight_idle();
        clear_len_min = 4;
      end
      enc_write_all(c, 1'b0);
    end

    // Events: counters, causes and the error level
    for (int c = 0; c < NC; c++) begin
      for (int kind = 0; kind < 3; kind++) begin
        apb_write(A_ERR_ST, ALL_CAUSES);
        @(negedge clk);
        case (kind)
          0: enc_wcorrected_evt[c] = 1'b1;
          1: enc_wuncorr_evt[c] = 1'b1;
          default: enc_parity_evt[c] = 1'b1;
        endcase
        repeat ($urandom_range(1, 3)) @(negedge clk);
        events_quiet();
        wait_quiet();
        apb_read(A_ERR_ST, rdata);
        if (rdata[E_CORRECTED] !== (kind == 0) || rdata[E_ENCODER] !== (kind != 0)) begin
          fail($sformatf("channel %0d: event %0d set causes %h", c, kind, rdata));
        end
        apb_check(enc_addr(c, EO_WECC));
        apb_check(enc_addr(c, EO_ERRORS));
      end
      @(negedge clk);
      enc_weight_error[c] = 1'b1;
      apb_check(enc_addr(c, EO_WSTATUS));
      enc_weight_error[c] = 1'b0;
      apb_check(enc_addr(c, EO_WSTATUS));
    end
    apb_write(A_ERR_EN, 32'(1 << E_ENCODER));
    check_irq("encoder cause enabled");
    apb_write(A_ERR_ST, ALL_CAUSES);
    check_irq("encoder cause cleared");
    apb_write(A_ERR_EN, 32'h0);

    $display("%s: %0d weight commands, %0d READ results (%0d uncorrectable)", TB_NAME,
             wcmd_pulses.sum(), wt_reads_done, wt_read_errors);
    for (int c = 0; c < NC; c++) begin
      if (wcmd_pulses[c] != wcmd_written[c]) begin
        fail($sformatf(
             "channel %0d: %0d command pulses, %0d commands accepted",
             c,
             wcmd_pulses[c],
             wcmd_written[c]
             ));
      end
    end

    // Back to channel 0 disabled at unit 0 and the others enabled
    for (int c = 1; c < NC; c++) apb_write(ch_addr(c, O_CTRL), 32'h1);
    read_all_registers(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // The register block alone at the small depth, two channels and eight
  // partition units, where an aligned partition can run past the memory
  localparam int SMALL_CHANNELS = 2;
  localparam int SMALL_DEPTH = 1024;
  localparam int SMALL_UNITS = SMALL_DEPTH * NB / 1024;
  localparam int SMALL_SIZE_MAX = 3;

  logic [11:0] sm_paddr = '0;
  logic sm_psel = 1'b0;
  logic sm_penable = 1'b0;
  logic sm_pwrite = 1'b0;
  logic [31:0] sm_pwdata = '0;
  wire [31:0] sm_prdata;
  wire sm_pready;
  wire sm_pslverr;
  wire [SMALL_CHANNELS-1:0] sm_ch_wr_en;
  wire [7:0] sm_wr_offset;
  wire [31:0] sm_wr_data;
  wire [7:0] sm_rd_offset;
  logic [SMALL_CHANNELS-1:0] sm_enable = '0;
  logic [SMALL_CHANNELS-1:0] sm_busy = '0;
  logic [SMALL_CHANNELS-1:0] sm_weight_busy = '0;
  wire [SMALL_CHANNELS-1:0] sm_enc_wr_en;
  logic [SMALL_CHANNELS*5-1:0] sm_part_base = '0;
  logic [SMALL_CHANNELS*3-1:0] sm_part_size = '0;
  logic sm_init_done_in = 1'b1;
  wire [63:0] sm_slot_table;
  wire [15:0] sm_scrub_interval;
  wire sm_scrub_en;
  wire sm_init_done;
  wire sm_irq_error;
  wire sm_irq_event;

  mlg_host_regs #(
      .NUM_CHANNELS(SMALL_CHANNELS),
      .BANK_DEPTH  (SMALL_DEPTH)
  ) u_small_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .apb_paddr            (sm_paddr),
      .apb_psel             (sm_psel),
      .apb_penable          (sm_penable),
      .apb_pwrite           (sm_pwrite),
      .apb_pwdata           (sm_pwdata),
      .apb_prdata           (sm_prdata),
      .apb_pready           (sm_pready),
      .apb_pslverr          (sm_pslverr),
      .hst_ch_wr_en         (sm_ch_wr_en),
      .hst_wr_offset        (sm_wr_offset),
      .hst_wr_data          (sm_wr_data),
      .hst_rd_offset        (sm_rd_offset),
      .hst_ch_rd_data       ('0),
      .hst_enc_wr_en        (sm_enc_wr_en),
      .hst_enc_rd_data      ('0),
      .cfg_enable           (sm_enable),
      .hst_busy             (sm_busy),
      .hst_weight_busy      (sm_weight_busy),
      .cfg_part_base        (sm_part_base),
      .cfg_part_size        (sm_part_size),
      .hst_ch_tmr_fix_cnt   ('0),
      .hst_enc_tmr_fix_cnt  ('0),
      .ing_err_valid        ('0),
      .enc_overrun          ('0),
      .hst_wdg_fire         ('0),
      .lrn_lookup_corr_cnt  ('0),
      .lrn_lookup_unc_cnt   ('0),
      .lrn_insert_corr_cnt  ('0),
      .lrn_insert_unc_cnt   ('0),
      .sco_trigger_rise     ('0),
      .tlm_token_drop       ('0),
      .tlm_bp_drop          ('0),
      .scb_degraded_set     ('0),
      .scb_init_done        (sm_init_done_in),
      .scb_corrected        (1'b0),
      .scb_uncorrectable    (1'b0),
      .scb_pass_done        (1'b0),
      .hst_axi_corrected    (1'b0),
      .hst_axi_uncorrectable(1'b0),
      .hst_axi_wr_error     (1'b0),
      .hst_axi_rd_error     (1'b0),
      .enc_wcorrected_evt   ('0),
      .enc_wuncorr_evt      ('0),
      .enc_parity_evt       ('0),
      .enc_tmr_fix          ('0),
      .lrn_tmr_fix          ('0),
      .sco_tmr_fix          ('0),
      .cfg_slot_table       (sm_slot_table),
      .cfg_scrub_interval   (sm_scrub_interval),
      .cfg_scrub_en         (sm_scrub_en),
      .hst_init_done        (sm_init_done),
      .irq_error            (sm_irq_error),
      .irq_event            (sm_irq_event)
  );

  // Expected refusal of ENABLE or CLEAR on an idle, disabled channel
  function automatic bit small_part_fault(input int base, input int size, input int other_base,
                                          input int other_size, input bit other_blocked);
    int span = 1 << size;
    int other_span = 1 << other_size;
    if (base % span != 0 || base + span > SMALL_UNITS) return 1;
    return other_blocked && base < other_base + other_span && other_base < base + span;
  endfunction

  // One CTRL write of channel target with the partitions and states given,
  // which the channel registers would hold from before its setup phase
  task automatic small_ctrl_write(input int target, input logic [31:0] value, output bit slverr,
                                  output bit written);
    sm_psel = 1'b1;
    sm_penable = 1'b0;
    sm_pwrite = 1'b1;
    sm_paddr = 12'(12'h100 * (target + 1));
    sm_pwdata = value;
    @(negedge clk);
    sm_penable = 1'b1;
    #1;
    if (!sm_pready) fail("small depth: PREADY low in the access phase");
    slverr  = sm_pslverr;
    written = sm_ch_wr_en[target];
    if (sm_ch_wr_en & ~(SMALL_CHANNELS'(1) << target)) fail("small depth: other channel written");
    @(negedge clk);
    sm_psel = 1'b0;
    sm_penable = 1'b0;
    @(negedge clk);
  endtask

  // One write at any address, with the encoder block write strobe it raised
  task automatic small_write(input logic [11:0] addr, input logic [31:0] value, output bit slverr,
                             output bit written);
    sm_psel = 1'b1;
    sm_penable = 1'b0;
    sm_pwrite = 1'b1;
    sm_paddr = addr;
    sm_pwdata = value;
    @(negedge clk);
    sm_penable = 1'b1;
    #1;
    if (!sm_pready) fail("small depth: PREADY low in the access phase");
    slverr  = sm_pslverr;
    written = |sm_enc_wr_en;
    if (sm_ch_wr_en != '0) fail("small depth: channel block written by an encoder write");
    @(negedge clk);
    sm_psel = 1'b0;
    sm_penable = 1'b0;
    @(negedge clk);
  endtask

  task automatic test_small_depth();
    // Partitions of the other channel: every unit and the aligned sizes
    localparam int NUM_OTHER = 6;
    localparam int OTHER_BASE[NUM_OTHER] = '{0, 4, 6, 7, 0, 5};
    localparam int OTHER_SIZE[NUM_OTHER] = '{2, 2, 1, 0, 3, 0};
    int refused = 0;
    int accepted = 0;
    int misaligned_only = 0;
    int past_only = 0;
    int overlap_only = 0;
    bit slverr;
    bit written;
    bit expected;

    if (!sm_init_done) fail("small depth: initial clear not seen");
    for (int target = 0; target < SMALL_CHANNELS; target++) begin
      int other = 1 - target;
      // Other channel idle, enabled, busy, or both
      for (int state = 0; state < 4; state++) begin
        for (int o = 0; o < NUM_OTHER; o++) begin
          for (int base = 0; base < 32; base++) begin
            for (int size = 0; size <= SMALL_SIZE_MAX; size++) begin
              for (int command = 0; command < 2; command++) begin
                bit blocked = state != 0;
                bit misaligned = base % (1 << size) != 0;
                bit past = base + (1 << size) > SMALL_UNITS;
                sm_part_base[target*5+:5] = 5'(base);
                sm_part_size[target*3+:3] = 3'(size);
                sm_part_base[other*5+:5] = 5'(OTHER_BASE[o]);
                sm_part_size[other*3+:3] = 3'(OTHER_SIZE[o]);
                sm_enable = '0;
                sm_busy = '0;
                sm_enable[other] = state[0];
                sm_busy[other] = state[1];
                expected = small_part_fault(base, size, OTHER_BASE[o], OTHER_SIZE[o], blocked);
                small_ctrl_write(target, command ? 32'h1 : 32'h10, slverr, written);
                if (slverr !== expected || written === expected) begin
                  fail($sformatf(
                       "small depth: %s of channel %0d at %0d size %0d, other at %0d size %0d state %0d: PSLVERR %b, written %b",
                       command ? "ENABLE" : "CLEAR",
                       target,
                       base,
                       size,
                       OTHER_BASE[o],
                       OTHER_SIZE[o],
                       state,
                       slverr,
                       written
                       ));
                end
                if (expected) refused++;
                else accepted++;
                if (misaligned && !past) misaligned_only++;
                if (past && !misaligned) past_only++;
                if (expected && !misaligned && !past) overlap_only++;
              end
            end
          end
        end
      end
    end
    sm_enable = '0;
    sm_busy = '0;

    // The case the proof on the top level found: channel 1 at unit 8
    sm_part_base = {5'd8, 5'd0};
    sm_part_size = {3'd0, 3'd2};
    small_ctrl_write(1, 32'h10, slverr, written);
    if (!slverr || written) fail("small depth: CLEAR accepted at unit 8");
    past_only++;

    // Weight busy refuses the channel's own ENABLE and encoder writes, and
    // neither its CLEAR nor the partition checks of the other channel
    sm_part_base   = {5'd0, 5'd0};
    sm_part_size   = {3'd2, 3'd2};
    sm_weight_busy = 2'b01;
    small_ctrl_write(0, 32'h1, slverr, written);
    if (!slverr || written) fail("small depth: ENABLE accepted while weight busy");
    small_ctrl_write(0, 32'h10, slverr, written);
    if (slverr || !written) fail("small depth: CLEAR refused while weight busy");
    small_ctrl_write(1, 32'h1, slverr, written);
    if (slverr || !written) fail("small depth: other channel's weight busy refused ENABLE");
    for (int state = 0; state < 16; state++) begin
      for (int target = 0; target < SMALL_CHANNELS; target++) begin
        bit locked;
        sm_enable = state[1:0];
        sm_busy = state[3:2];
        sm_weight_busy = ~state[1:0];
        locked = sm_enable[target] | sm_busy[target] | sm_weight_busy[target];
        small_write(ENC_BASE + 12'h100 * target + 12'(EO_SEED), $urandom, slverr, written);
        if (slverr !== locked || written === locked) begin
          fail($sformatf(
               "small depth: encoder write of channel %0d in state %0d: PSLVERR %b, written %b",
               target,
               state,
               slverr,
               written
               ));
        end
        small_write(ENC_BASE + 12'h100 * target + 12'h8C, $urandom, slverr, written);
        if (slverr) fail("small depth: write of an unused encoder offset refused");
      end
    end
    small_write(ENC_BASE + 12'h200 + 12'(EO_SEED), $urandom, slverr, written);
    if (slverr || written) fail("small depth: absent encoder block written or refused");
    sm_enable = '0;
    sm_busy = '0;
    sm_weight_busy = '0;

    $display("%s: small depth %0d refused, %0d accepted, misaligned %0d, past %0d, overlap %0d",
             TB_NAME, refused, accepted, misaligned_only, past_only, overlap_only);
    if (misaligned_only == 0 || past_only < 2 || overlap_only == 0 || accepted == 0) begin
      fail("small depth: a refusal cause not reached");
    end
  endtask

  // One interrupt cause at a time, with and without its enable
  task automatic raise_cause(input int cause);
    @(negedge clk);
    case (cause)
      E_MALFORMED: ing_err_valid[0] = 1'b1;
      E_OVERRUN: enc_overrun[NC-1] = 1'b1;
      E_CORRECTED: lrn_insert_corr_cnt[0+:4] = 4'd3;
      E_UNCORRECTABLE: scb_uncorrectable = 1'b1;
      E_TMR: sco_tmr_fix[0] = 1'b1;
      E_WATCHDOG: ;
      E_CONFIG: ;
      E_AXI: ;
      E_DROP: tlm_bp_drop[NC-1] = 1'b1;
      E_ENCODER: enc_parity_evt[NC-1] = 1'b1;
      default: ;
    endcase
    @(negedge clk);
    events_quiet();
    case (cause)
      E_WATCHDOG: begin
        apb_write(ch_addr(0, O_WDG), 32'd5);
        ing_in_frame[0] = 1'b1;
        repeat (7) @(negedge clk);
        ing_in_frame[0] = 1'b0;
        apb_write(ch_addr(0, O_WDG), 32'h10_0000);
      end
      E_CONFIG: apb_write(ch_addr(0, O_TLEVEL), 32'd9, 1'b1);
      E_AXI: axi_read_burst(BAD_SIZE, 0, 1'b1);
      default: ;
    endcase
  endtask

  task automatic test_interrupts();
    apb_write(A_ERR_ST, ALL_CAUSES);
    apb_write(A_EVT_ST, 32'hFF);
    apb_write(A_ERR_EN, 32'h0);
    apb_write(A_EVT_EN, 32'h0);
    wait_quiet();
    apb_check(A_ERR_ST);
    check_irq("all clear");
    for (int cause = 0; cause < NUM_CAUSES; cause++) begin
      raise_cause(cause);
      wait_quiet();
      apb_check(A_ERR_ST);
      if (!m_err_st[cause]) fail($sformatf("cause %0d did not set", cause));
      check_irq($sformatf("cause %0d, no enable", cause));
      apb_write(A_ERR_EN, 32'(1 << cause));
      check_irq($sformatf("cause %0d, enabled", cause));
      apb_write(A_ERR_EN, ALL_CAUSES & ~(1 << cause));
      check_irq($sformatf("cause %0d, others enabled", cause));
      apb_write(A_ERR_EN, ALL_CAUSES);
      apb_write(A_ERR_ST, ALL_CAUSES & ~(1 << cause));
      apb_check(A_ERR_ST);
      check_irq($sformatf("cause %0d, others cleared", cause));
      apb_write(A_ERR_ST, 32'(1 << cause));
      apb_check(A_ERR_ST);
      check_irq($sformatf("cause %0d cleared", cause));
      apb_write(A_ERR_EN, 32'h0);
    end

    // Event causes: trigger rise and degraded per channel
    for (int c = 0; c < NC; c++) begin
      @(negedge clk);
      sco_trigger_rise[c] = 1'b1;
      @(negedge clk);
      sco_trigger_rise[c] = 1'b0;
      wait_quiet();
      apb_check(A_EVT_ST);
      check_irq("trigger, no enable");
      apb_write(A_EVT_EN, 32'(1 << c));
      check_irq("trigger enabled");
      apb_write(A_EVT_ST, 32'(1 << c));
      check_irq("trigger cleared");
      @(negedge clk);
      scb_degraded_set[c] = 1'b1;
      @(negedge clk);
      scb_degraded_set[c] = 1'b0;
      wait_quiet();
      apb_check(A_EVT_ST);
      apb_check(ch_addr(c, O_STATUS));
      apb_write(A_EVT_EN, 32'(1 << (4 + c)));
      check_irq("degraded enabled");
      apb_write(A_EVT_ST, 32'(1 << (4 + c)));
      check_irq("degraded cleared");
      apb_check(ch_addr(c, O_STATUS));
      apb_write(ch_addr(c, O_STATUS), 32'h8);
      apb_check(ch_addr(c, O_STATUS));
      apb_write(A_EVT_EN, 32'h0);
    end

    // A new cause in the cycle of its clear stays set
    apb_write(A_ERR_EN, ALL_CAUSES);
    @(negedge clk);
    fork
      apb_write(A_ERR_ST, ALL_CAUSES);
      begin
        @(negedge clk);
        ing_err_valid[0] = 1'b1;
        @(negedge clk);
        ing_err_valid[0] = 1'b0;
      end
    join
    wait_quiet();
    apb_check(A_ERR_ST);
    check_irq("set against clear");
    apb_write(A_ERR_ST, ALL_CAUSES);
    apb_write(A_ERR_EN, 32'h0);
    check_irq("end of interrupt test");
  endtask

  // Flip one bit of one copy; in round 0 each upset gets its own cycle, in
  // round 1 they all land in the same cycle and still count one each
  `define HOST_UPSET(path, round) \
    begin \
      if ((round) == 0) @(negedge clk); \
      path = path ^ (1 << $urandom_range(0, $bits(path) - 1)); \
      injected_fixes += 1; \
    end

  // Upsets in one copy of triplicated registers
  task automatic test_tmr();
    apb_write(A_ERR_ST, ALL_CAUSES);
    wait_quiet();
    apb_check(A_TMR_FIXES);

    @(negedge clk);
    dut.g_channel[0].u_chregs.u_frame_size.u_copy1.copy_q_r =
        dut.g_channel[0].u_chregs.u_frame_size.u_copy1.copy_q_r ^ 14'h0421;
    injected_fixes += 1;
    wait_quiet();
    apb_check(A_TMR_FIXES);
    apb_check(A_ERR_ST);
    apb_check(ch_addr(0, O_FRAME));

    // Two registers in one cycle count twice
    @(negedge clk);
    dut.u_regs.u_slot_next.u_copy2.copy_q_r = dut.u_regs.u_slot_next.u_copy2.copy_q_r ^ 32'h8000_0001;
    dut.g_channel[NC-1].u_chregs.u_ctrl.u_copy0.copy_q_r =
        dut.g_channel[NC-1].u_chregs.u_ctrl.u_copy0.copy_q_r ^ 11'h001;
    injected_fixes += 2;
    wait_quiet();
    apb_check(A_TMR_FIXES);

    // Same register, two bits in two copies: still one correction
    @(negedge clk);
    dut.g_channel[0].u_chregs.g_dead[5].u_dead.u_copy0.copy_q_r =
        dut.g_channel[0].u_chregs.g_dead[5].u_dead.u_copy0.copy_q_r ^ 22'h20_0000;
    dut.g_channel[0].u_chregs.g_dead[5].u_dead.u_copy2.copy_q_r =
        dut.g_channel[0].u_chregs.g_dead[5].u_dead.u_copy2.copy_q_r ^ 22'h00_0001;
    injected_fixes += 1;
    wait_quiet();
    apb_check(A_TMR_FIXES);

    // Control state: swap request and degraded state
    @(negedge clk);
    dut.g_channel[0].u_chregs.u_swap.u_copy1.copy_q_r = ~dut.g_channel[0].u_chregs.u_swap.u_copy1.copy_q_r;
    injected_fixes += 1;
    @(negedge clk);
    dut.g_channel[0].u_chregs.u_degraded.u_copy2.copy_q_r =
        ~dut.g_channel[0].u_chregs.u_degraded.u_copy2.copy_q_r;
    injected_fixes += 1;
    @(negedge clk);
    dut.u_regs.u_scrub_ctrl.u_copy0.copy_q_r = dut.u_regs.u_scrub_ctrl.u_copy0.copy_q_r ^ 17'h1_0000;
    injected_fixes += 1;
    wait_quiet();
    apb_check(A_TMR_FIXES);
    apb_check(A_ERR_ST);
    apb_check(A_SCRUB);
    apb_check(ch_addr(0, O_CTRL));
    apb_check(ch_addr(0, O_STATUS));

    // Every triplicated register, one at a time, then all in one cycle
    for (int round = 0; round < 2; round++) begin
      `HOST_UPSET(dut.u_regs.u_slot_next.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.u_regs.u_slot_table.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.u_regs.u_scrub_ctrl.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.u_regs.u_err_enable.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.u_regs.u_evt_enable.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_ctrl.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_swap.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_degraded.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_frame_size.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_partition.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_hash_seed.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_hash_cfg.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_pixel.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_learn.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_trig_level.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_trig_thresh.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_token_rate.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_token_depth.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_apid.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.u_watchdog_limit.u_copy2.copy_q_r, round)
      if (NC > 1) `HOST_UPSET(dut.g_channel[NC-1].u_chregs.u_ctrl.u_copy1.copy_q_r, round)
      if (NC > 1) `HOST_UPSET(dut.g_channel[NC-1].u_chregs.u_partition.u_copy2.copy_q_r, round)
      if (NC > 1) `HOST_UPSET(dut.g_channel[NC-1].u_chregs.u_apid.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.g_dead[0].u_dead.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.g_dead[3].u_dead.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_chregs.g_dead[9].u_dead.u_copy2.copy_q_r, round)
      if (NC > 1)
        `HOST_UPSET(dut.g_channel[NC-1].u_chregs.g_dead[15].u_dead.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_kernel[0].u_kernel.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_kernel[1].u_kernel.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_kernel[2].u_kernel.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_kernel[3].u_kernel.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_kernel[4].u_kernel.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_kernel[5].u_kernel.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_kernel[6].u_kernel.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_kernel[7].u_kernel.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[0].u_thresh.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[1].u_thresh.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[2].u_thresh.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[3].u_thresh.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[4].u_thresh.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[5].u_thresh.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[6].u_thresh.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[7].u_thresh.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[8].u_thresh.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[9].u_thresh.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[10].u_thresh.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[11].u_thresh.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[12].u_thresh.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[13].u_thresh.u_copy2.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[14].u_thresh.u_copy0.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.g_thresh[15].u_thresh.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.u_weight_seed.u_copy1.copy_q_r, round)
      `HOST_UPSET(dut.g_channel[0].u_encregs.u_weight_row.u_copy2.copy_q_r, round)
      if (NC > 1)
        `HOST_UPSET(dut.g_channel[NC-1].u_encregs.g_kernel[3].u_kernel.u_copy0.copy_q_r, round)
      if (NC > 1) `HOST_UPSET(dut.g_channel[NC-1].u_encregs.u_weight_seed.u_copy2.copy_q_r, round)
      if (round == 0) begin
        wait_quiet();
        apb_check(A_TMR_FIXES);
      end
    end
    @(negedge clk);
    wait_quiet();
    apb_check(A_TMR_FIXES);
    read_all_registers(1'b0);

    // Corrections reported by the units
    @(negedge clk);
    lrn_tmr_fix = '1;
    sco_tmr_fix = '1;
    enc_tmr_fix = '1;
    @(negedge clk);
    lrn_tmr_fix = '0;
    sco_tmr_fix = '0;
    enc_tmr_fix = '0;
    wait_quiet();
    apb_check(A_TMR_FIXES);
    @(negedge clk);
    enc_tmr_fix[NC-1] = 1'b1;
    @(negedge clk);
    enc_tmr_fix = '0;
    wait_quiet();
    apb_check(A_TMR_FIXES);
    apb_write(A_ERR_EN, 32'(1 << E_TMR));
    check_irq("tmr enabled");
    apb_write(A_ERR_ST, ALL_CAUSES);
    apb_write(A_ERR_EN, 32'h0);
  endtask

  // Watchdog: exact firing checked every cycle by the output monitor
  task automatic test_watchdog();
    for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_WDG), 32'(3 + 2 * c));
    @(negedge clk);
    for (int n = 0; n < 400; n++) begin
      for (int c = 0; c < NC; c++) begin
        if (chance(10)) ing_in_frame[c] = ~ing_in_frame[c];
        ing_pix_accepted[c] = chance(15);
      end
      @(negedge clk);
    end
    // Long stall, limit 1 and limit 0
    ing_in_frame = '1;
    ing_pix_accepted = '0;
    repeat (30) @(negedge clk);
    apb_write(ch_addr(0, O_WDG), 32'd1);
    repeat (10) @(negedge clk);
    apb_write(ch_addr(0, O_WDG), 32'd0);
    repeat (40) @(negedge clk);
    // Lowering the limit below the running count fires at once
    apb_write(ch_addr(0, O_WDG), 32'd30);
    repeat (20) @(negedge clk);
    apb_write(ch_addr(0, O_WDG), 32'd4);
    repeat (10) @(negedge clk);
    ing_in_frame = '0;
    for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_WDG), 32'h10_0000);
    wait_quiet();
    for (int c = 0; c < NC; c++) apb_check(ch_addr(c, O_COUNTERS + 4 * C_ERR_PIPE));
    apb_check(A_ERR_ST);
  endtask

  // Random events with random register traffic
  task automatic test_random(input int rounds);
    quiet_reads = 1'b0;
    for (int r = 0; r < rounds; r++) begin
      ev_density = $urandom_range(2, 40);
      ev_mode = 1;
      for (int n = 0; n < 40; n++) begin
        int c = $urandom_range(0, NC - 1);
        int pick = $urandom_range(0, 99);
        logic [7:0] off;
        if (pick < 30) begin
          off = RW_OFFSETS[$urandom_range(0, NUM_RW_OFFSETS-1)];
          if (off == O_DEAD) off = O_DEAD + 4 * $urandom_range(0, 15);
          if (off == O_PART) begin
            apb_write(ch_addr(c, off), {
                      21'd0, 3'($urandom_range(0, 5)), 3'd0, 5'($urandom_range(0, TOTAL_UNITS - 1))
                      }, 1'b0, 1'b0);
          end else begin
            apb_write(ch_addr(c, off), chance(80) ? legal_value(off, c) : $urandom, 1'b0, 1'b0);
          end
        end else if (pick < 45) begin
          // Some writes disable the channel or ask for a clear alone, so that
          // clears meet idle channels with random partitions
          logic [31:0] ctrl = $urandom & 32'h0000_FF1F;
          if (chance(15)) ctrl = 32'h0;
          else if (chance(25)) ctrl = (ctrl & 32'h0000_FF0E) | 32'h10;
          apb_write(ch_addr(c, O_CTRL), ctrl, 1'b0, 1'b0);
        end else if (pick < 50) begin
          apb_write(ch_addr(c, O_STATUS), $urandom, 1'b0, 1'b0);
        end else if (pick < 55) begin
          apb_write(chance(50) ? A_ERR_ST : A_EVT_ST, $urandom, 1'b0, 1'b0);
        end else if (pick < 60) begin
          apb_write(chance(50) ? A_ERR_EN : A_EVT_EN, $urandom, 1'b0, 1'b0);
        end else if (pick < 63) begin
          apb_write(ch_addr(c, O_WDG), chance(50) ? $urandom_range(1, 12) : 0, 1'b0, 1'b0);
        end else if (pick < 66) begin
          logic [63:0] t = chance(50) ? random_legal_table() : {$urandom, $urandom};
          if (chance(80)) apb_write(A_SLOT0, t[31:0]);
          apb_write(A_SLOT1, t[63:32], 1'b0, 1'b0);
        end else if (pick < 74) begin
          logic [ 7:0] eoff = 8'($urandom_range(0, EO_ERRORS / 4) * 4);
          logic [31:0] v = $urandom;
          if (eoff == EO_CMD && chance(70)) v = 32'(1 << $urandom_range(0, 2));
          apb_write(enc_addr(c, eoff), v, 1'b0, 1'b0);
        end else if (pick < 85) begin
          if (chance(70)) apb_check(ch_addr(c, 8'($urandom_range(0, 8'hAC / 4) * 4)));
          else apb_check(enc_addr(c, 8'($urandom_range(0, 8'h8C / 4) * 4)));
        end else begin
          apb_check(12'($urandom_range(0, 8'h44 / 4) * 4));
        end
        if (chance(30)) repeat ($urandom_range(1, 5)) @(negedge clk);
      end
      ev_mode = 0;
      @(negedge clk);
      events_quiet();
      wait_quiet();
      quiet_reads = 1'b1;
      if (tmr_cause_open) begin
        apb_check(A_ERR_ST);
        apb_write(A_ERR_ST, 32'(1 << E_TMR));
        tmr_cause_open = 1'b0;
      end
      for (int c = 0; c < NC; c++) begin
        for (int off = 0; off <= 8'hAC; off += 4) apb_check(ch_addr(c, 8'(off)));
        for (int off = 0; off <= 8'h8C; off += 4) apb_check(enc_addr(c, 8'(off)));
      end
      for (int a = 0; a <= 8'h44; a += 4) apb_check(12'(a));
      check_irq($sformatf("random round %0d", r));
      quiet_reads = 1'b0;
    end
    quiet_reads = 1'b1;
    lrn_busy = '0;
    mem_ch_busy = '0;
    enc_busy = '0;
    ing_in_frame = '0;
    ing_pix_accepted = '0;
    while (scb_clear_busy != '0) @(negedge clk);
    wait_weight_idle();
    wait_quiet();
    for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_WDG), 32'h10_0000);
  endtask

  task automatic test_saturation();
    for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_WDG), 32'd1);
    @(negedge clk);
    ev_mode = 2;
    repeat (6 * 65540) @(negedge clk);
    ev_mode = 0;
    @(negedge clk);
    events_quiet();
    ing_in_frame = '0;
    for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_WDG), 32'h10_0000);
    wait_quiet();
    for (int c = 0; c < NC; c++) begin
      for (int off = 8'h80; off <= 8'hAC; off += 4) begin
        if (off != O_LATENCY && m_cnt[c][(off-8'h80)/4][0] != 16'hFFFF) begin
          fail($sformatf("counter %h of channel %0d not saturated in the model", off, c));
        end
        apb_check(ch_addr(c, 8'(off)));
      end
    end
    for (int c = 0; c < NC; c++) begin
      apb_check(enc_addr(c, EO_WECC));
      apb_check(enc_addr(c, EO_ERRORS));
      if (m_wecc_corr[c] != 16'hFFFF || m_wecc_unc[c] != 16'hFFFF || m_parity[c] != 16'hFFFF) begin
        fail($sformatf("encoder counters of channel %0d not saturated in the model", c));
      end
    end
    apb_check(A_SCRUB_ECC);
    apb_check(A_SCRUB_PASSES);
    apb_check(A_TMR_FIXES);
    if (m_tmr_fixes != 16'hFFFF) fail("TMR_FIXES not saturated in the model");
  endtask

  // Host ECC and AXI error counters up to saturation
  task automatic test_axi_saturation();
    int saved_ready = mem_ready_pct;
    mem_ready_pct = 100;
    rready_pct = 100;
    for (int w = 0; w < TOTAL_WORDS; w++) mem_flag[w] = 2'd1;
    for (int n = 0; n < 65536 / 256 + 1; n++) axi_read_burst(BAD_NONE, 255);
    for (int w = 0; w < TOTAL_WORDS; w++) mem_flag[w] = 2'd0;
    while (m_axi_errors < 65540) axi_read_burst(BAD_SIZE, 0);
    for (int w = 0; w < 256; w++) mem_flag[w] = 2'd2;
    for (int n = 0; n < 65540 / 256 + 1; n++) axi_read_burst(BAD_NONE, 255, 1'b0, 0);
    for (int w = 0; w < 256; w++) mem_flag[w] = 2'd0;
    mem_ready_pct = saved_ready;
    rready_pct = 70;
    wait_quiet();
    apb_check(A_HOST_ECC);
    apb_check(A_AXI_ERRORS);
    if (m_host_corr < 65535 || m_host_unc < 65535 || m_axi_errors < 65535) begin
      fail("AXI counters not driven to saturation");
    end
  endtask

  task automatic test_axi();
    bad_t cases[6] = '{BAD_NONE, BAD_BURST, BAD_SIZE, BAD_ALIGN, BAD_RANGE, BAD_STRB};

    // Directed: every error kind alone, write then read, nothing else running
    foreach (cases[i]) begin
      for (int len = 0; len < 16; len += 5) begin
        int l = (cases[i] == BAD_RANGE && len == 0 && TOTAL_WORDS * 8 == (1 << 18)) ? 1 : len;
        axi_write_burst(cases[i], l, 1'b1);
        if (cases[i] != BAD_STRB) axi_read_burst(cases[i], l, 1'b1);
      end
    end

    // Top of the window: the last word is still in range, one more is not
    axi_write_burst(BAD_NONE, 7, 1'b1, TOTAL_WORDS - 8);
    axi_read_burst(BAD_NONE, 7, 1'b1, TOTAL_WORDS - 8);
    axi_write_burst(BAD_RANGE, 7, 1'b1, TOTAL_WORDS - 7);
    axi_read_burst(BAD_RANGE, 7, 1'b1, TOTAL_WORDS - 7);
    check_memory_image("top of the window");

    // Every length with random handshakes
    for (int len = 0; len < 16; len++) begin
      axi_write_burst(BAD_NONE, len);
      axi_read_burst(BAD_NONE, len);
    end

    // Long bursts go past the per-bank queue depth
    axi_write_burst(BAD_NONE, 255);
    axi_read_burst(BAD_NONE, 255);

    // Corrected and uncorrectable words
    for (int w = 0; w < TOTAL_WORDS; w++) begin
      if (chance(3)) mem_flag[w] = 2'($urandom_range(1, 2));
    end
    repeat (20) axi_read_burst(BAD_NONE, $urandom_range(0, 15));

    // Reads and writes together, slow and fast memory and masters
    mem_ready_pct = 20;
    axi_random_traffic(60);
    mem_ready_pct = 90;
    rready_pct = 30;
    bready_pct = 30;
    axi_random_traffic(60);
    rready_pct = 95;
    bready_pct = 95;
    mem_ready_pct = 60;
    axi_random_traffic(100);
    rready_pct = 70;
    bready_pct = 70;
    wait_quiet();
    apb_check(A_HOST_ECC);
    apb_check(A_AXI_ERRORS);
    apb_check(A_ERR_ST);
  endtask

  task automatic check_memory_image(input string where);
    int bad_words = 0;
    for (int w = 0; w < TOTAL_WORDS; w++) begin
      if (mem_data[w] !== image[w]) begin
        bad_words++;
        if (bad_words <= 3)
          fail($sformatf("%s: word %h holds %h, expected %h", where, w, mem_data[w], image[w]));
      end
    end
  endtask

  // Reset: quiet ports in reset, APB at once after it, AXI only after the clear
  task automatic reset_and_first_access(input int init_delay);
    logic [31:0] rdata;
    bit slverr;
    bit aw_taken;
    bit ar_taken;

    // Requests waiting at the ports while the core is in reset
    apb_psel = 1'b1;
    apb_penable = 1'b1;
    apb_paddr = A_ID;
    axi_awvalid = 1'b1;
    axi_awaddr = 18'h40;
    axi_awlen = 8'd0;
    axi_awsize = 3'd3;
    axi_awburst = 2'b01;
    axi_awid = 4'h3;
    axi_arvalid = 1'b1;
    axi_araddr = 18'h80;
    axi_arlen = 8'd0;
    axi_arsize = 3'd3;
    axi_arburst = 2'b01;
    axi_arid = 4'h5;
    repeat (4) @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    // First cycle out of reset: an APB read completes in two cycles
    rst_n = 1'b1;
    apb_access(1'b0, A_ID, '0, rdata, slverr);
    if (rdata !== 32'h4D4C_4741) fail($sformatf("first access after reset read %h", rdata));
    apb_write(ch_addr(0, O_CTRL), 32'h1, 1'b1);

    // The fill after reset holds every channel weight busy
    apb_write(enc_addr(0, EO_ROW), 32'h15, 1'b1);
    apb_check(enc_addr(0, EO_ROW));
    for (int c = 0; c < NC; c++) begin
      apb_read(ch_addr(c, O_STATUS), rdata);
      if (!rdata[8]) fail($sformatf("channel %0d STATUS %h after reset", c, rdata));
    end
    apb_check(A_STATUS);

    // AXI requests wait for the initial clear
    aw_taken = 1'b0;
    ar_taken = 1'b0;
    for (int n = 0; n < init_delay; n++) begin
      @(posedge clk);
      if (axi_awready || axi_arready) fail("AXI address taken before the initial clear");
      @(negedge clk);
    end
    scb_init_done = 1'b1;
    fork
      begin
        do @(posedge clk); while (!axi_awready);
        @(negedge clk);
        axi_awvalid = 1'b0;
        axi_wvalid  = 1'b1;
        axi_wdata   = 64'h0123_4567_89AB_CDEF;
        axi_wstrb   = 8'hFF;
        axi_wlast   = 1'b1;
        do @(posedge clk); while (!axi_wready);
        @(negedge clk);
        axi_wvalid = 1'b0;
        while (b_id_q.size() == 0) @(negedge clk);
        if (b_id_q.pop_front() !== 4'h3 || b_resp_q.pop_front() !== 2'b00)
          fail("first write burst response");
        void'(b_landed_q.pop_front());
        image[8] = 64'h0123_4567_89AB_CDEF;
      end
      begin
        do @(posedge clk); while (!axi_arready);
        @(negedge clk);
        axi_arvalid = 1'b0;
        while (r_id_q.size() == 0) @(negedge clk);
        if (r_id_q.pop_front() !== 4'h5 || r_resp_q.pop_front() !== 2'b00 || r_last_q.pop_front() !== 1'b1) begin
          fail("first read burst response");
        end
        if (r_data_q.pop_front() !== image[16]) fail("first read burst data");
      end
    join
    axi_bursts += 2;
    wait_quiet();
    if (mem_data[8] !== 64'h0123_4567_89AB_CDEF) fail("first write burst did not land");

    // Once the fill is done the same write is taken
    wait_weight_idle();
    apb_write(enc_addr(0, EO_ROW), 32'h15);
    apb_check(enc_addr(0, EO_ROW));
    apb_write(enc_addr(0, EO_ROW), 32'h0);
  endtask

  task automatic drop_axi_queues();
    b_id_q.delete();
    b_resp_q.delete();
    b_landed_q.delete();
    r_id_q.delete();
    r_data_q.delete();
    r_resp_q.delete();
    r_last_q.delete();
    wr_lo = -1;
    wr_hi = -1;
    rd_lo = -1;
    rd_hi = -1;
    axi_awvalid = 1'b0;
    axi_wvalid = 1'b0;
    axi_arvalid = 1'b0;
  endtask

  // Reset in the middle of AXI, APB and event traffic
  task automatic test_reset_under_traffic();
    for (int c = 0; c < NC; c++) apb_write(ch_addr(c, O_WDG), 32'd7);
    mem_ready_pct = 30;
    fork
      axi_random_traffic(1000);
      begin
        ev_mode = 1;
        ev_density = 20;
        while (rst_n) begin
          logic [31:0] v;
          bit e;
          apb_access(1'b1, ch_addr($urandom_range(0, NC - 1), O_TTHRESH), $urandom, v, e);
        end
      end
      begin
        repeat (700) @(negedge clk);
        rst_n = 1'b0;
        scb_init_done = 1'b0;
        ev_mode = 0;
      end
    join
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_access_flag = 1'b0;
    apb_setup_flag = 1'b0;
    events_quiet();
    lrn_busy = '0;
    mem_ch_busy = '0;
    enc_busy = '0;
    ing_in_frame = '0;
    drop_axi_queues();
    memory_clear();
    mem_ready_pct = 50;
    reset_and_first_access(25);
    read_all_registers(1'b1);
    for (int c = 0; c < NC; c++) clear_pulses[c] = 0;
    for (int c = 0; c < NC; c++) m_clear_starts[c] = 0;
  endtask

  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(32'h4D4C_4741));
    #1 rst_n = 1'b0;
    model_reset();
    memory_clear();
    for (int c = 0; c < NC; c++) begin
      clear_pulses[c]   = 0;
      m_clear_starts[c] = 0;
    end
    repeat (3) @(negedge clk);

    // Power-on reset, enable refused before the initial clear
    reset_and_first_access(40);
    read_all_registers(1'b1);

    $display("%s: %0d cycles, slot table", TB_NAME, cycles);
    test_slot_table();
    $display("%s: %0d cycles, register access", TB_NAME, cycles);
    test_register_access();
    $display("%s: %0d cycles, locks", TB_NAME, cycles);
    test_locks();
    $display("%s: %0d cycles, clear checks", TB_NAME, cycles);
    test_clear_checks();
    $display("%s: %0d cycles, lock timing", TB_NAME, cycles);
    test_lock_timing();
    $display("%s: %0d cycles, encoder block", TB_NAME, cycles);
    test_encoder_block();
    $display("%s: %0d cycles, small depth", TB_NAME, cycles);
    test_small_depth();
    $display("%s: %0d cycles, interrupts", TB_NAME, cycles);
    test_interrupts();
    $display("%s: %0d cycles, tmr", TB_NAME, cycles);
    test_tmr();
    $display("%s: %0d cycles, watchdog", TB_NAME, cycles);
    test_watchdog();
    $display("%s: %0d cycles, random", TB_NAME, cycles);
    clear_part_refusals = 0;
    test_random(25);
    $display("%s: %0d random clears refused for their partition alone", TB_NAME,
             clear_part_refusals);
    $display("%s: %0d cycles, axi", TB_NAME, cycles);
    test_axi();
    check_memory_image("after AXI traffic");
    $display("%s: %0d cycles, reset under traffic", TB_NAME, cycles);
    test_reset_under_traffic();
    axi_random_traffic(30);
    check_memory_image("after reset");
    $display("%s: %0d cycles, saturation", TB_NAME, cycles);
    test_saturation();
    $display("%s: %0d cycles, axi saturation", TB_NAME, cycles);
    test_axi_saturation();
    read_all_registers(1'b1);

    if (apb_refused < 50) fail($sformatf("only %0d refused writes", apb_refused));
    if (axi_slverr_bursts < 20) fail($sformatf("only %0d SLVERR bursts", axi_slverr_bursts));
    $display("%s: %0d APB accesses (%0d refused), %0d AXI bursts (%0d SLVERR), %0d cycles",
             TB_NAME, apb_accesses, apb_refused, axi_bursts, axi_slverr_bursts, cycles);
    if (errors == 0) begin
      $display("PASS %s", TB_NAME);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", TB_NAME, errors);
      $fatal(1);
    end
  end

endmodule
