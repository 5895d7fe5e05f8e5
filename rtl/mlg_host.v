// Host port: APB4 registers, AXI4 window, watchdogs and interrupts.
// The APB front end and global block sit in one part, each channel has its
// own register block with its watchdog and an encoder register block, and
// the AXI4 window talks to the memory's host ports. Nothing here holds
// pipeline data of the channels.
module mlg_host #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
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
    hst_req_valid,
    hst_req_ready,
    hst_req_write,
    hst_req_row,
    hst_req_wdata,
    hst_rsp_valid,
    hst_rsp_data,
    hst_rsp_corrected,
    hst_rsp_uncorrectable,
    cfg_enable,
    cfg_width_tiles,
    cfg_height_tiles,
    cfg_sat_level,
    cfg_fill,
    cfg_dead_table,
    cfg_frame_cfg,
    cfg_hash_seed,
    cfg_bands,
    cfg_kcode,
    cfg_part_base,
    cfg_part_size,
    cfg_token_rate,
    cfg_token_depth,
    cfg_apid,
    hst_conv1_kernels,
    hst_conv1_thresh,
    hst_weight_seed,
    hst_wcmd_write,
    hst_wcmd_read,
    hst_wcmd_fill,
    hst_wrow,
    hst_wdata,
    cfg_slot_table,
    cfg_scrub_interval,
    cfg_scrub_en,
    hst_clear_start,
    hst_wdg_fire,
    hst_degraded,
    ing_err_valid,
    ing_err_kind,
    ing_sof_taken,
    ing_in_frame,
    ing_pix_accepted,
    enc_overrun,
    enc_busy,
    enc_wread_done,
    enc_wread_data,
    enc_wread_error,
    enc_weight_busy,
    enc_weight_error,
    enc_wcorrected_evt,
    enc_wuncorr_evt,
    enc_parity_evt,
    enc_tmr_fix,
    lrn_active_half,
    lrn_shadow_on,
    lrn_busy,
    lrn_insert,
    lrn_lookup_corr_cnt,
    lrn_lookup_unc_cnt,
    lrn_insert_corr_cnt,
    lrn_insert_unc_cnt,
    lrn_swap,
    lrn_swap_deferred,
    lrn_swap_pending,
    lrn_tmr_fix,
    sco_tile,
    sco_trigger,
    sco_trigger_rise,
    sco_max_latency,
    sco_tmr_fix,
    tlm_packet_sent,
    tlm_token_drop,
    tlm_bp_drop,
    tlm_frame_done,
    tlm_frame_aborted,
    scb_clear_busy,
    scb_degraded_set,
    mem_ch_busy,
    scb_init_done,
    scb_corrected,
    scb_uncorrectable,
    scb_pass_done
);

  `include "mlg_params.vh"
  `include "mlg_regs.vh"


  input wire clk;
  input wire rst_n;

  // APB4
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

  // AXI4 window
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

  // Interrupts
  output wire irq_error;
  output wire irq_event;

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

  // Channel configuration
  output wire [NUM_CHANNELS-1:0] cfg_enable;
  output wire [NUM_CHANNELS*FRAME_TILES_W-1:0] cfg_width_tiles;
  output wire [NUM_CHANNELS*FRAME_TILES_W-1:0] cfg_height_tiles;
  output wire [NUM_CHANNELS*PIX_W-1:0] cfg_sat_level;
  output wire [NUM_CHANNELS*PIX_W-1:0] cfg_fill;
  output wire [NUM_CHANNELS*DEAD_TABLE_W-1:0] cfg_dead_table;
  output wire [NUM_CHANNELS*FCFG_W-1:0] cfg_frame_cfg;
  output wire [NUM_CHANNELS*PRNG_SEED_W-1:0] cfg_hash_seed;
  output wire [NUM_CHANNELS*BAND_CNT_W-1:0] cfg_bands;
  output wire [NUM_CHANNELS*K_CODE_W-1:0] cfg_kcode;
  output wire [NUM_CHANNELS*PART_BASE_W-1:0] cfg_part_base;
  output wire [NUM_CHANNELS*PART_SIZE_W-1:0] cfg_part_size;
  output wire [NUM_CHANNELS*TOKEN_CFG_W-1:0] cfg_token_rate;
  output wire [NUM_CHANNELS*TOKEN_CFG_W-1:0] cfg_token_depth;
  output wire [NUM_CHANNELS*APID_W-1:0] cfg_apid;

  // Encoder configuration and weight memory commands
  output wire [NUM_CHANNELS*CONV1_KERNELS_W-1:0] hst_conv1_kernels;
  output wire [NUM_CHANNELS*CONV1_THRESH_W-1:0] hst_conv1_thresh;
  output wire [NUM_CHANNELS*PRNG_SEED_W-1:0] hst_weight_seed;
  output wire [NUM_CHANNELS-1:0] hst_wcmd_write;
  output wire [NUM_CHANNELS-1:0] hst_wcmd_read;
  output wire [NUM_CHANNELS-1:0] hst_wcmd_fill;
  output wire [NUM_CHANNELS*WEIGHT_ROW_SEL_W-1:0] hst_wrow;
  output wire [NUM_CHANNELS*WEIGHT_ROW_W-1:0] hst_wdata;

  // Global configuration
  output wire [SLOT_TABLE_W-1:0] cfg_slot_table;
  output wire [SCRUB_INTERVAL_W-1:0] cfg_scrub_interval;
  output wire cfg_scrub_en;

  // Channel control
  output wire [NUM_CHANNELS-1:0] hst_clear_start;
  output wire [NUM_CHANNELS-1:0] hst_wdg_fire;
  output wire [NUM_CHANNELS-1:0] hst_degraded;

  // Unit events and state
  input wire [NUM_CHANNELS-1:0] ing_err_valid;
  input wire [NUM_CHANNELS*MAL_W-1:0] ing_err_kind;
  input wire [NUM_CHANNELS-1:0] ing_sof_taken;
  input wire [NUM_CHANNELS-1:0] ing_in_frame;
  input wire [NUM_CHANNELS-1:0] ing_pix_accepted;
  input wire [NUM_CHANNELS-1:0] enc_overrun;
  input wire [NUM_CHANNELS-1:0] enc_busy;
  input wire [NUM_CHANNELS-1:0] enc_wread_done;
  input wire [NUM_CHANNELS*WEIGHT_ROW_W-1:0] enc_wread_data;
  input wire [NUM_CHANNELS-1:0] enc_wread_error;
  input wire [NUM_CHANNELS-1:0] enc_weight_busy;
  input wire [NUM_CHANNELS-1:0] enc_weight_error;
  input wire [NUM_CHANNELS-1:0] enc_wcorrected_evt;
  input wire [NUM_CHANNELS-1:0] enc_wuncorr_evt;
  input wire [NUM_CHANNELS-1:0] enc_parity_evt;
  input wire [NUM_CHANNELS-1:0] enc_tmr_fix;
  input wire [NUM_CHANNELS-1:0] lrn_active_half;
  input wire [NUM_CHANNELS-1:0] lrn_shadow_on;
  input wire [NUM_CHANNELS-1:0] lrn_busy;
  input wire [NUM_CHANNELS-1:0] lrn_insert;
  input wire [NUM_CHANNELS*BAND_CNT_W-1:0] lrn_lookup_corr_cnt;
  input wire [NUM_CHANNELS*BAND_CNT_W-1:0] lrn_lookup_unc_cnt;
  input wire [NUM_CHANNELS*BAND_CNT_W-1:0] lrn_insert_corr_cnt;
  input wire [NUM_CHANNELS*BAND_CNT_W-1:0] lrn_insert_unc_cnt;
  input wire [NUM_CHANNELS-1:0] lrn_swap;
  input wire [NUM_CHANNELS-1:0] lrn_swap_deferred;
  input wire [NUM_CHANNELS-1:0] lrn_swap_pending;
  input wire [NUM_CHANNELS-1:0] lrn_tmr_fix;
  input wire [NUM_CHANNELS-1:0] sco_tile;
  input wire [NUM_CHANNELS-1:0] sco_trigger;
  input wire [NUM_CHANNELS-1:0] sco_trigger_rise;
  input wire [NUM_CHANNELS*LATENCY_W-1:0] sco_max_latency;
  input wire [NUM_CHANNELS-1:0] sco_tmr_fix;
  input wire [NUM_CHANNELS-1:0] tlm_packet_sent;
  input wire [NUM_CHANNELS-1:0] tlm_token_drop;
  input wire [NUM_CHANNELS-1:0] tlm_bp_drop;
  input wire [NUM_CHANNELS-1:0] tlm_frame_done;
  input wire [NUM_CHANNELS-1:0] tlm_frame_aborted;
  input wire [NUM_CHANNELS-1:0] scb_clear_busy;
  input wire [NUM_CHANNELS-1:0] scb_degraded_set;
  input wire [NUM_CHANNELS-1:0] mem_ch_busy;
  input wire scb_init_done;
  input wire scb_corrected;
  input wire scb_uncorrectable;
  input wire scb_pass_done;

  // Channel register blocks
  wire [NUM_CHANNELS-1:0] hst_ch_wr_en;
  wire [CH_BLOCK_SHIFT-1:0] hst_wr_offset;
  wire [REG_DATA_W-1:0] hst_wr_data;
  wire [CH_BLOCK_SHIFT-1:0] hst_rd_offset;
  wire [NUM_CHANNELS*REG_DATA_W-1:0] hst_ch_rd_data;
  wire [NUM_CHANNELS-1:0] hst_busy;
  wire [NUM_CHANNELS*CH_FIX_W-1:0] hst_ch_tmr_fix_cnt;
  wire [NUM_CHANNELS-1:0] hst_enc_wr_en;
  wire [NUM_CHANNELS*REG_DATA_W-1:0] hst_enc_rd_data;
  wire [NUM_CHANNELS-1:0] hst_weight_busy;
  wire [NUM_CHANNELS*CH_FIX_W-1:0] hst_enc_tmr_fix_cnt;

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : g_channel
      mlg_host_chregs #(
          .NUM_CHANNELS(NUM_CHANNELS),
          .BANK_DEPTH(BANK_DEPTH),
          .CHANNEL(ch)
      ) u_chregs (
          .clk(clk),
          .rst_n(rst_n),
          .hst_wr_en(hst_ch_wr_en[ch]),
          .hst_wr_offset(hst_wr_offset),
          .hst_wr_data(hst_wr_data),
          .hst_rd_offset(hst_rd_offset),
          .hst_rd_data(hst_ch_rd_data[ch*REG_DATA_W+:REG_DATA_W]),
          .hst_busy(hst_busy[ch]),
          .hst_weight_busy(hst_weight_busy[ch]),
          .hst_tmr_fix_cnt(hst_ch_tmr_fix_cnt[ch*CH_FIX_W+:CH_FIX_W]),
          .ing_err_valid(ing_err_valid[ch]),
          .ing_err_kind(ing_err_kind[ch*MAL_W+:MAL_W]),
          .ing_sof_taken(ing_sof_taken[ch]),
          .ing_in_frame(ing_in_frame[ch]),
          .ing_pix_accepted(ing_pix_accepted[ch]),
          .enc_overrun(enc_overrun[ch]),
          .enc_busy(enc_busy[ch]),
          .lrn_active_half(lrn_active_half[ch]),
          .lrn_shadow_on(lrn_shadow_on[ch]),
          .lrn_busy(lrn_busy[ch]),
          .lrn_insert(lrn_insert[ch]),
          .lrn_lookup_corr_cnt(lrn_lookup_corr_cnt[ch*BAND_CNT_W+:BAND_CNT_W]),
          .lrn_lookup_unc_cnt(lrn_lookup_unc_cnt[ch*BAND_CNT_W+:BAND_CNT_W]),
          .lrn_insert_corr_cnt(lrn_insert_corr_cnt[ch*BAND_CNT_W+:BAND_CNT_W]),
          .lrn_insert_unc_cnt(lrn_insert_unc_cnt[ch*BAND_CNT_W+:BAND_CNT_W]),
          .lrn_swap(lrn_swap[ch]),
          .lrn_swap_deferred(lrn_swap_deferred[ch]),
          .lrn_swap_pending(lrn_swap_pending[ch]),
          .sco_tile(sco_tile[ch]),
          .sco_trigger(sco_trigger[ch]),
          .sco_max_latency(sco_max_latency[ch*LATENCY_W+:LATENCY_W]),
          .tlm_packet_sent(tlm_packet_sent[ch]),
          .tlm_token_drop(tlm_token_drop[ch]),
          .tlm_bp_drop(tlm_bp_drop[ch]),
          .tlm_frame_done(tlm_frame_done[ch]),
          .tlm_frame_aborted(tlm_frame_aborted[ch]),
          .scb_clear_busy(scb_clear_busy[ch]),
          .scb_degraded_set(scb_degraded_set[ch]),
          .mem_ch_busy(mem_ch_busy[ch]),
          .cfg_enable(cfg_enable[ch]),
          .cfg_width_tiles(cfg_width_tiles[ch*FRAME_TILES_W+:FRAME_TILES_W]),
          .cfg_height_tiles(cfg_height_tiles[ch*FRAME_TILES_W+:FRAME_TILES_W]),
          .cfg_sat_level(cfg_sat_level[ch*PIX_W+:PIX_W]),
          .cfg_fill(cfg_fill[ch*PIX_W+:PIX_W]),
          .cfg_dead_table(cfg_dead_table[ch*DEAD_TABLE_W+:DEAD_TABLE_W]),
          .cfg_frame_cfg(cfg_frame_cfg[ch*FCFG_W+:FCFG_W]),
          .cfg_hash_seed(cfg_hash_seed[ch*PRNG_SEED_W+:PRNG_SEED_W]),
          .cfg_bands(cfg_bands[ch*BAND_CNT_W+:BAND_CNT_W]),
          .cfg_kcode(cfg_kcode[ch*K_CODE_W+:K_CODE_W]),
          .cfg_part_base(cfg_part_base[ch*PART_BASE_W+:PART_BASE_W]),
          .cfg_part_size(cfg_part_size[ch*PART_SIZE_W+:PART_SIZE_W]),
          .cfg_token_rate(cfg_token_rate[ch*TOKEN_CFG_W+:TOKEN_CFG_W]),
          .cfg_token_depth(cfg_token_depth[ch*TOKEN_CFG_W+:TOKEN_CFG_W]),
          .cfg_apid(cfg_apid[ch*APID_W+:APID_W]),
          .hst_clear_start(hst_clear_start[ch]),
          .hst_wdg_fire(hst_wdg_fire[ch]),
          .hst_degraded(hst_degraded[ch])
      );

      mlg_host_encregs #(
          .NUM_CHANNELS(NUM_CHANNELS),
          .BANK_DEPTH(BANK_DEPTH),
          .CHANNEL(ch)
      ) u_encregs (
          .clk(clk),
          .rst_n(rst_n),
          .hst_wr_en(hst_enc_wr_en[ch]),
          .hst_wr_offset(hst_wr_offset),
          .hst_wr_data(hst_wr_data),
          .hst_rd_offset(hst_rd_offset),
          .hst_rd_data(hst_enc_rd_data[ch*REG_DATA_W+:REG_DATA_W]),
          .hst_weight_busy(hst_weight_busy[ch]),
          .hst_tmr_fix_cnt(hst_enc_tmr_fix_cnt[ch*CH_FIX_W+:CH_FIX_W]),
          .enc_wread_done(enc_wread_done[ch]),
          .enc_wread_data(enc_wread_data[ch*WEIGHT_ROW_W+:WEIGHT_ROW_W]),
          .enc_wread_error(enc_wread_error[ch]),
          .enc_weight_busy(enc_weight_busy[ch]),
          .enc_weight_error(enc_weight_error[ch]),
          .enc_wcorrected_evt(enc_wcorrected_evt[ch]),
          .enc_wuncorr_evt(enc_wuncorr_evt[ch]),
          .enc_parity_evt(enc_parity_evt[ch]),
          .hst_conv1_kernels(hst_conv1_kernels[ch*CONV1_KERNELS_W+:CONV1_KERNELS_W]),
          .hst_conv1_thresh(hst_conv1_thresh[ch*CONV1_THRESH_W+:CONV1_THRESH_W]),
          .hst_weight_seed(hst_weight_seed[ch*PRNG_SEED_W+:PRNG_SEED_W]),
          .hst_wcmd_write(hst_wcmd_write[ch]),
          .hst_wcmd_read(hst_wcmd_read[ch]),
          .hst_wcmd_fill(hst_wcmd_fill[ch]),
          .hst_wrow(hst_wrow[ch*WEIGHT_ROW_SEL_W+:WEIGHT_ROW_SEL_W]),
          .hst_wdata(hst_wdata[ch*WEIGHT_ROW_W+:WEIGHT_ROW_W])
      );
    end
  endgenerate

  // APB front end, global registers and interrupts
  wire hst_init_done;
  wire hst_axi_corrected;
  wire hst_axi_uncorrectable;
  wire hst_axi_wr_error;
  wire hst_axi_rd_error;

  mlg_host_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb_paddr(apb_paddr),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .hst_ch_wr_en(hst_ch_wr_en),
      .hst_wr_offset(hst_wr_offset),
      .hst_wr_data(hst_wr_data),
      .hst_rd_offset(hst_rd_offset),
      .hst_ch_rd_data(hst_ch_rd_data),
      .hst_enc_wr_en(hst_enc_wr_en),
      .hst_enc_rd_data(hst_enc_rd_data),
      .cfg_enable(cfg_enable),
      .hst_busy(hst_busy),
      .hst_weight_busy(hst_weight_busy),
      .cfg_part_base(cfg_part_base),
      .cfg_part_size(cfg_part_size),
      .hst_ch_tmr_fix_cnt(hst_ch_tmr_fix_cnt),
      .hst_enc_tmr_fix_cnt(hst_enc_tmr_fix_cnt),
      .ing_err_valid(ing_err_valid),
      .enc_overrun(enc_overrun),
      .hst_wdg_fire(hst_wdg_fire),
      .lrn_lookup_corr_cnt(lrn_lookup_corr_cnt),
      .lrn_lookup_unc_cnt(lrn_lookup_unc_cnt),
      .lrn_insert_corr_cnt(lrn_insert_corr_cnt),
      .lrn_insert_unc_cnt(lrn_insert_unc_cnt),
      .sco_trigger_rise(sco_trigger_rise),
      .tlm_token_drop(tlm_token_drop),
      .tlm_bp_drop(tlm_bp_drop),
      .scb_degraded_set(scb_degraded_set),
      .scb_init_done(scb_init_done),
      .scb_corrected(scb_corrected),
      .scb_uncorrectable(scb_uncorrectable),
      .scb_pass_done(scb_pass_done),
      .hst_axi_corrected(hst_axi_corrected),
      .hst_axi_uncorrectable(hst_axi_uncorrectable),
      .hst_axi_wr_error(hst_axi_wr_error),
      .hst_axi_rd_error(hst_axi_rd_error),
      .enc_wcorrected_evt(enc_wcorrected_evt),
      .enc_wuncorr_evt(enc_wuncorr_evt),
      .enc_parity_evt(enc_parity_evt),
      .enc_tmr_fix(enc_tmr_fix),
      .lrn_tmr_fix(lrn_tmr_fix),
      .sco_tmr_fix(sco_tmr_fix),
      .cfg_slot_table(cfg_slot_table),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_scrub_en(cfg_scrub_en),
      .hst_init_done(hst_init_done),
      .irq_error(irq_error),
      .irq_event(irq_event)
  );

  // AXI4 window
  mlg_host_axi #(
      .BANK_DEPTH(BANK_DEPTH)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .hst_init_done(hst_init_done),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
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
      .hst_req_valid(hst_req_valid),
      .hst_req_ready(hst_req_ready),
      .hst_req_write(hst_req_write),
      .hst_req_row(hst_req_row),
      .hst_req_wdata(hst_req_wdata),
      .hst_rsp_valid(hst_rsp_valid),
      .hst_rsp_data(hst_rsp_data),
      .hst_rsp_corrected(hst_rsp_corrected),
      .hst_rsp_uncorrectable(hst_rsp_uncorrectable),
      .hst_axi_corrected(hst_axi_corrected),
      .hst_axi_uncorrectable(hst_axi_uncorrectable),
      .hst_axi_wr_error(hst_axi_wr_error),
      .hst_axi_rd_error(hst_axi_rd_error)
  );

endmodule
