// Malegaon-AD core. Each channel runs ingest, encoder, hasher, learning
// control and scorer in its own pipeline; the channels meet only at the
// shared memory, the scrubber, telemetry and the host port. The reset
// arrives with its release already synchronized in mlg_top, which also hands
// it to the wrapper, and is fanned out to every unit.
module mlg_core #(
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
    irq_event
);

  `include "mlg_params.vh"
  `include "mlg_regs.vh"

  // Clock and reset
  input wire clk;
  input wire rst_n;

  // Pixel streams
  input wire [NUM_CHANNELS*PIX_BUS_W-1:0] pix_tdata;
  input wire [NUM_CHANNELS*PIX_USER_W-1:0] pix_tuser;
  input wire [NUM_CHANNELS-1:0] pix_tlast;
  input wire [NUM_CHANNELS-1:0] pix_tvalid;
  output wire [NUM_CHANNELS-1:0] pix_tready;

  // Downlink
  output wire [TLM_DATA_W-1:0] tlm_tdata;
  output wire tlm_tlast;
  output wire tlm_tuser;
  output wire tlm_tvalid;
  input wire tlm_tready;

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

  localparam NC = NUM_CHANNELS;
  localparam NCB = NUM_CHANNELS * NUM_BANKS;

  // Time base
  reg [STAMP_W-1:0] core_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_time <= {STAMP_W{1'b0}};
    else core_time <= core_time + 1'b1;
  end

  // Configuration from the host
  wire [NC-1:0] cfg_enable;
  wire [FRAME_TILES_W*NC-1:0] cfg_width_tiles;
  wire [FRAME_TILES_W*NC-1:0] cfg_height_tiles;
  wire [PIX_W*NC-1:0] cfg_sat_level;
  wire [PIX_W*NC-1:0] cfg_fill;
  wire [DEAD_TABLE_W*NC-1:0] cfg_dead_table;
  wire [FCFG_W*NC-1:0] cfg_frame_cfg;
  wire [PRNG_SEED_W*NC-1:0] cfg_hash_seed;
  wire [BAND_CNT_W*NC-1:0] cfg_bands;
  wire [K_CODE_W*NC-1:0] cfg_kcode;
  wire [PART_BASE_W*NC-1:0] cfg_part_base;
  wire [PART_SIZE_W*NC-1:0] cfg_part_size;
  wire [TOKEN_CFG_W*NC-1:0] cfg_token_rate;
  wire [TOKEN_CFG_W*NC-1:0] cfg_token_depth;
  wire [APID_W*NC-1:0] cfg_apid;
  wire [NUM_SLOTS*SLOT_OWNER_W-1:0] cfg_slot_table;
  wire [SCRUB_INTERVAL_W-1:0] cfg_scrub_interval;
  wire cfg_scrub_en;

  // Encoder configuration and weight commands from the host
  wire [CONV1_KERNELS_W*NC-1:0] hst_conv1_kernels;
  wire [CONV1_THRESH_W*NC-1:0] hst_conv1_thresh;
  wire [PRNG_SEED_W*NC-1:0] hst_weight_seed;
  wire [NC-1:0] hst_wcmd_write;
  wire [NC-1:0] hst_wcmd_read;
  wire [NC-1:0] hst_wcmd_fill;
  wire [WEIGHT_ROW_SEL_W*NC-1:0] hst_wrow;
  wire [WEIGHT_ROW_W*NC-1:0] hst_wdata;
  wire [NC-1:0] hst_clear_start;
  wire [NC-1:0] hst_wdg_fire;
  wire [NC-1:0] hst_degraded;

  // Channel events and status
  wire [NC-1:0] ing_err_valid;
  wire [MAL_W*NC-1:0] ing_err_kind;
  wire [NC-1:0] ing_sof_taken;
  wire [NC-1:0] ing_in_frame;
  wire [NC-1:0] ing_pix_accepted;
  wire [NC-1:0] ing_frame_end;
  wire [NC-1:0] ing_overload;
  wire [NC-1:0] enc_overrun;
  wire [NC-1:0] core_overrun;
  wire [NC-1:0] enc_busy;
  wire [NC-1:0] enc_wread_done;
  wire [WEIGHT_ROW_W*NC-1:0] enc_wread_data;
  wire [NC-1:0] enc_wread_error;
  wire [NC-1:0] enc_weight_busy;
  wire [NC-1:0] enc_weight_error;
  wire [NC-1:0] enc_wcorrected_evt;
  wire [NC-1:0] enc_wuncorr_evt;
  wire [NC-1:0] enc_parity_evt;
  wire [NC-1:0] enc_tmr_fix;
  wire [NC-1:0] lrn_active_half;
  wire [NC-1:0] lrn_shadow_on;
  wire [NC-1:0] lrn_busy;
  wire [NC-1:0] lrn_insert;
  wire [BAND_CNT_W*NC-1:0] lrn_lookup_corr_cnt;
  wire [BAND_CNT_W*NC-1:0] lrn_lookup_unc_cnt;
  wire [BAND_CNT_W*NC-1:0] lrn_insert_corr_cnt;
  wire [BAND_CNT_W*NC-1:0] lrn_insert_unc_cnt;
  wire [NC-1:0] lrn_swap;
  wire [NC-1:0] lrn_swap_deferred;
  wire [NC-1:0] lrn_swap_pending;
  wire [NC-1:0] lrn_tmr_fix;
  wire [NC-1:0] sco_tmr_fix;
  wire [NC-1:0] lrn_clear_start;
  wire [NC-1:0] lrn_clear_half;
  wire [NC-1:0] sco_tile;
  wire [NC-1:0] sco_trigger;
  wire [NC-1:0] sco_trigger_rise;
  wire [LATENCY_W*NC-1:0] sco_max_latency;
  wire [NC-1:0] sco_rec_valid;
  wire [NC-1:0] sco_rec_ready;
  wire [REC_W*NC-1:0] sco_rec;
  wire [NC-1:0] tlm_packet_sent;
  wire [NC-1:0] tlm_token_drop;
  wire [NC-1:0] tlm_bp_drop;
  wire [NC-1:0] tlm_frame_done;
  wire [NC-1:0] tlm_frame_aborted;

  // Scrubber
  wire scb_init_done;
  wire [NC-1:0] scb_clear_busy;
  wire scb_corrected;
  wire scb_uncorrectable;
  wire scb_pass_done;
  wire [NC-1:0] scb_degraded_set;

  // Memory ports
  wire [NCB-1:0] ch_req_valid;
  wire [NCB-1:0] ch_req_ready;
  wire [NCB-1:0] ch_req_rmw;
  wire [NCB*BANK_ADDR_W-1:0] ch_req_row;
  wire [NCB*POS_VEC_W-1:0] ch_req_pos;
  wire [NCB*K_CODE_W-1:0] ch_req_kcode;
  wire [NCB-1:0] ch_rsp_valid;
  wire [NCB*DATA_W-1:0] ch_rsp_data;
  wire [NCB-1:0] ch_rsp_corrected;
  wire [NCB-1:0] ch_rsp_uncorrectable;
  wire [NCB-1:0] clr_req_valid;
  wire [NCB-1:0] clr_req_ready;
  wire [NCB*BANK_ADDR_W-1:0] clr_req_row;
  wire [NUM_BANKS-1:0] scr_req_valid;
  wire [NUM_BANKS-1:0] scr_req_ready;
  wire [NUM_BANKS-1:0] scr_req_clear;
  wire [NUM_BANKS*BANK_ADDR_W-1:0] scr_req_row;
  wire [NUM_BANKS-1:0] scr_rsp_valid;
  wire [NUM_BANKS-1:0] scr_rsp_corrected;
  wire [NUM_BANKS-1:0] scr_rsp_uncorrectable;
  wire [NUM_BANKS-1:0] hst_req_valid;
  wire [NUM_BANKS-1:0] hst_req_ready;
  wire [NUM_BANKS-1:0] hst_req_write;
  wire [NUM_BANKS*BANK_ADDR_W-1:0] hst_req_row;
  wire [NUM_BANKS*DATA_W-1:0] hst_req_wdata;
  wire [NUM_BANKS-1:0] hst_rsp_valid;
  wire [NUM_BANKS*DATA_W-1:0] hst_rsp_data;
  wire [NUM_BANKS-1:0] hst_rsp_corrected;
  wire [NUM_BANKS-1:0] hst_rsp_uncorrectable;
  wire [NC-1:0] mem_ch_busy;

  // Channel pipelines
  genvar ch;
  generate
    for (ch = 0; ch < NC; ch = ch + 1) begin : gen_channel
      wire ing_pix_valid;
      wire [PIX_W-1:0] ing_pix_data;
      wire ing_pix_sat;
      wire ing_pix_sof;
      wire ing_pix_eol;
      wire ing_pix_eof;
      wire [FCFG_W-1:0] ing_frame_cfg;
      wire ing_abort;
      wire [FFLAG_W-1:0] ing_abort_flags;

      wire enc_out_valid;
      wire enc_out_ready;
      wire [KIND_W-1:0] enc_out_kind;
      wire [SIG_W-1:0] enc_out_sig;
      wire [BRIGHT_W-1:0] enc_out_bright;
      wire [SAT_COUNT_W-1:0] enc_out_satcnt;
      wire [TILE_COORD_W-1:0] enc_out_col;
      wire [TILE_COORD_W-1:0] enc_out_row;
      wire [FCFG_W-1:0] enc_out_cfg;
      wire [FFLAG_W-1:0] enc_out_flags;
      wire enc_out_invalid;

      wire hsh_out_valid;
      wire hsh_out_ready;
      wire [KIND_W-1:0] hsh_out_kind;
      wire [NUM_BANKS*HASH_IDX_W-1:0] hsh_out_idx;
      wire [NUM_BANKS*POS_VEC_W-1:0] hsh_out_pos;
      wire [BRIGHT_W-1:0] hsh_out_bright;
      wire [SAT_COUNT_W-1:0] hsh_out_satcnt;
      wire [TILE_COORD_W-1:0] hsh_out_col;
      wire [TILE_COORD_W-1:0] hsh_out_row;
      wire [FCFG_W-1:0] hsh_out_cfg;
      wire [FFLAG_W-1:0] hsh_out_flags;
      wire hsh_out_invalid;
      wire [STAMP_W-1:0] hsh_out_stamp;

      wire lrn_out_valid;
      wire lrn_out_ready;
      wire [KIND_W-1:0] lrn_out_kind;
      wire [SCORE_W-1:0] lrn_out_score;
      wire lrn_out_invalid;
      wire [BRIGHT_W-1:0] lrn_out_bright;
      wire [TILE_COORD_W-1:0] lrn_out_col;
      wire [TILE_COORD_W-1:0] lrn_out_row;
      wire [FCFG_W-1:0] lrn_out_cfg;
      wire [FFLAG_W-1:0] lrn_out_flags;
      wire [STAMP_W-1:0] lrn_out_stamp;

      mlg_ingest u_ingest (
          .clk             (clk),
          .rst_n           (rst_n),
          .pix_tdata       (pix_tdata[PIX_BUS_W*ch+:PIX_BUS_W]),
          .pix_tuser       (pix_tuser[PIX_USER_W*ch+:PIX_USER_W]),
          .pix_tlast       (pix_tlast[ch]),
          .pix_tvalid      (pix_tvalid[ch]),
          .pix_tready      (pix_tready[ch]),
          .cfg_enable      (cfg_enable[ch]),
          .cfg_width_tiles (cfg_width_tiles[FRAME_TILES_W*ch+:FRAME_TILES_W]),
          .cfg_height_tiles(cfg_height_tiles[FRAME_TILES_W*ch+:FRAME_TILES_W]),
          .cfg_sat_level   (cfg_sat_level[PIX_W*ch+:PIX_W]),
          .cfg_fill        (cfg_fill[PIX_W*ch+:PIX_W]),
          .cfg_dead_table  (cfg_dead_table[DEAD_TABLE_W*ch+:DEAD_TABLE_W]),
          .cfg_frame_cfg   (cfg_frame_cfg[FCFG_W*ch+:FCFG_W]),
          .hst_wdg_fire    (hst_wdg_fire[ch]),
          .tlm_frame_done  (tlm_frame_done[ch]),
          .ing_pix_valid   (ing_pix_valid),
          .ing_pix_data    (ing_pix_data),
          .ing_pix_sat     (ing_pix_sat),
          .ing_pix_sof     (ing_pix_sof),
          .ing_pix_eol     (ing_pix_eol),
          .ing_pix_eof     (ing_pix_eof),
          .ing_frame_cfg   (ing_frame_cfg),
          .ing_abort       (ing_abort),
          .ing_abort_flags (ing_abort_flags),
          .ing_frame_end   (ing_frame_end[ch]),
          .ing_err_valid   (ing_err_valid[ch]),
          .ing_err_kind    (ing_err_kind[MAL_W*ch+:MAL_W]),
          .ing_sof_taken   (ing_sof_taken[ch]),
          .ing_in_frame    (ing_in_frame[ch]),
          .ing_pix_accepted(ing_pix_accepted[ch]),
          .ing_overload    (ing_overload[ch])
      );

      mlg_encoder #(
          .NUM_CHANNELS(NUM_CHANNELS),
          .BANK_DEPTH  (BANK_DEPTH)
      ) u_encoder (
          .clk               (clk),
          .rst_n             (rst_n),
          .cfg_enable        (cfg_enable[ch]),
          .cfg_width_tiles   (cfg_width_tiles[FRAME_TILES_W*ch+:FRAME_TILES_W]),
          .cfg_conv1_kernels (hst_conv1_kernels[CONV1_KERNELS_W*ch+:CONV1_KERNELS_W]),
          .cfg_conv1_thresh  (hst_conv1_thresh[CONV1_THRESH_W*ch+:CONV1_THRESH_W]),
          .cfg_weight_seed   (hst_weight_seed[PRNG_SEED_W*ch+:PRNG_SEED_W]),
          .ing_pix_valid     (ing_pix_valid),
          .ing_pix_data      (ing_pix_data),
          .ing_pix_sat       (ing_pix_sat),
          .ing_pix_sof       (ing_pix_sof),
          .ing_pix_eol       (ing_pix_eol),
          .ing_pix_eof       (ing_pix_eof),
          .ing_frame_cfg     (ing_frame_cfg),
          .ing_abort         (ing_abort),
          .ing_abort_flags   (ing_abort_flags),
          .hst_wcmd_write    (hst_wcmd_write[ch]),
          .hst_wcmd_read     (hst_wcmd_read[ch]),
          .hst_wcmd_fill     (hst_wcmd_fill[ch]),
          .hst_wrow          (hst_wrow[WEIGHT_ROW_SEL_W*ch+:WEIGHT_ROW_SEL_W]),
          .hst_wdata         (hst_wdata[WEIGHT_ROW_W*ch+:WEIGHT_ROW_W]),
          .enc_out_valid     (enc_out_valid),
          .enc_out_ready     (enc_out_ready),
          .enc_out_kind      (enc_out_kind),
          .enc_out_sig       (enc_out_sig),
          .enc_out_bright    (enc_out_bright),
          .enc_out_satcnt    (enc_out_satcnt),
          .enc_out_col       (enc_out_col),
          .enc_out_row       (enc_out_row),
          .enc_out_cfg       (enc_out_cfg),
          .enc_out_flags     (enc_out_flags),
          .enc_out_invalid   (enc_out_invalid),
          .enc_overrun       (enc_overrun[ch]),
          .enc_busy          (enc_busy[ch]),
          .enc_wread_done    (enc_wread_done[ch]),
          .enc_wread_data    (enc_wread_data[WEIGHT_ROW_W*ch+:WEIGHT_ROW_W]),
          .enc_wread_error   (enc_wread_error[ch]),
          .enc_weight_busy   (enc_weight_busy[ch]),
          .enc_weight_error  (enc_weight_error[ch]),
          .enc_wcorrected_evt(enc_wcorrected_evt[ch]),
          .enc_wuncorr_evt   (enc_wuncorr_evt[ch]),
          .enc_parity_evt    (enc_parity_evt[ch]),
          .enc_tmr_fix       (enc_tmr_fix[ch])
      );

      mlg_hasher u_hasher (
          .clk            (clk),
          .rst_n          (rst_n),
          .cfg_enable     (cfg_enable[ch]),
          .cfg_hash_seed  (cfg_hash_seed[PRNG_SEED_W*ch+:PRNG_SEED_W]),
          .cfg_bands      (cfg_bands[BAND_CNT_W*ch+:BAND_CNT_W]),
          .cfg_part_size  (cfg_part_size[PART_SIZE_W*ch+:PART_SIZE_W]),
          .core_time      (core_time),
          .enc_out_valid  (enc_out_valid),
          .enc_out_ready  (enc_out_ready),
          .enc_out_kind   (enc_out_kind),
          .enc_out_sig    (enc_out_sig),
          .enc_out_bright (enc_out_bright),
          .enc_out_satcnt (enc_out_satcnt),
          .enc_out_col    (enc_out_col),
          .enc_out_row    (enc_out_row),
          .enc_out_cfg    (enc_out_cfg),
          .enc_out_flags  (enc_out_flags),
          .enc_out_invalid(enc_out_invalid),
          .hsh_out_valid  (hsh_out_valid),
          .hsh_out_ready  (hsh_out_ready),
          .hsh_out_kind   (hsh_out_kind),
          .hsh_out_idx    (hsh_out_idx),
          .hsh_out_pos    (hsh_out_pos),
          .hsh_out_bright (hsh_out_bright),
          .hsh_out_satcnt (hsh_out_satcnt),
          .hsh_out_col    (hsh_out_col),
          .hsh_out_row    (hsh_out_row),
          .hsh_out_cfg    (hsh_out_cfg),
          .hsh_out_flags  (hsh_out_flags),
          .hsh_out_invalid(hsh_out_invalid),
          .hsh_out_stamp  (hsh_out_stamp)
      );

      mlg_learn #(
          .BANK_DEPTH(BANK_DEPTH)
      ) u_learn (
          .clk                  (clk),
          .rst_n                (rst_n),
          .cfg_enable           (cfg_enable[ch]),
          .cfg_bands            (cfg_bands[BAND_CNT_W*ch+:BAND_CNT_W]),
          .cfg_kcode            (cfg_kcode[K_CODE_W*ch+:K_CODE_W]),
          .cfg_part_base        (cfg_part_base[PART_BASE_W*ch+:PART_BASE_W]),
          .cfg_part_size        (cfg_part_size[PART_SIZE_W*ch+:PART_SIZE_W]),
          .cfg_width_tiles      (cfg_width_tiles[FRAME_TILES_W*ch+:FRAME_TILES_W]),
          .cfg_height_tiles     (cfg_height_tiles[FRAME_TILES_W*ch+:FRAME_TILES_W]),
          .hsh_out_valid        (hsh_out_valid),
          .hsh_out_ready        (hsh_out_ready),
          .hsh_out_kind         (hsh_out_kind),
          .hsh_out_idx          (hsh_out_idx),
          .hsh_out_pos          (hsh_out_pos),
          .hsh_out_bright       (hsh_out_bright),
          .hsh_out_satcnt       (hsh_out_satcnt),
          .hsh_out_col          (hsh_out_col),
          .hsh_out_row          (hsh_out_row),
          .hsh_out_cfg          (hsh_out_cfg),
          .hsh_out_flags        (hsh_out_flags),
          .hsh_out_invalid      (hsh_out_invalid),
          .hsh_out_stamp        (hsh_out_stamp),
          .lrn_req_valid        (ch_req_valid[NUM_BANKS*ch+:NUM_BANKS]),
          .lrn_req_ready        (ch_req_ready[NUM_BANKS*ch+:NUM_BANKS]),
          .lrn_req_rmw          (ch_req_rmw[NUM_BANKS*ch+:NUM_BANKS]),
          .lrn_req_row          (ch_req_row[NUM_BANKS*BANK_ADDR_W*ch+:NUM_BANKS*BANK_ADDR_W]),
          .lrn_req_pos          (ch_req_pos[NUM_BANKS*POS_VEC_W*ch+:NUM_BANKS*POS_VEC_W]),
          .lrn_req_kcode        (ch_req_kcode[NUM_BANKS*K_CODE_W*ch+:NUM_BANKS*K_CODE_W]),
          .mem_rsp_valid        (ch_rsp_valid[NUM_BANKS*ch+:NUM_BANKS]),
          .mem_rsp_data         (ch_rsp_data[NUM_BANKS*DATA_W*ch+:NUM_BANKS*DATA_W]),
          .mem_rsp_corrected    (ch_rsp_corrected[NUM_BANKS*ch+:NUM_BANKS]),
          .mem_rsp_uncorrectable(ch_rsp_uncorrectable[NUM_BANKS*ch+:NUM_BANKS]),
          .mem_ch_busy          (mem_ch_busy[ch]),
          .lrn_clear_start      (lrn_clear_start[ch]),
          .lrn_clear_half       (lrn_clear_half[ch]),
          .scb_clear_busy       (scb_clear_busy[ch]),
          .lrn_out_valid        (lrn_out_valid),
          .lrn_out_ready        (lrn_out_ready),
          .lrn_out_kind         (lrn_out_kind),
          .lrn_out_score        (lrn_out_score),
          .lrn_out_invalid      (lrn_out_invalid),
          .lrn_out_bright       (lrn_out_bright),
          .lrn_out_col          (lrn_out_col),
          .lrn_out_row          (lrn_out_row),
          .lrn_out_cfg          (lrn_out_cfg),
          .lrn_out_flags        (lrn_out_flags),
          .lrn_out_stamp        (lrn_out_stamp),
          .lrn_active_half      (lrn_active_half[ch]),
          .lrn_shadow_on        (lrn_shadow_on[ch]),
          .lrn_busy             (lrn_busy[ch]),
          .lrn_insert           (lrn_insert[ch]),
          .lrn_lookup_corr_cnt  (lrn_lookup_corr_cnt[BAND_CNT_W*ch+:BAND_CNT_W]),
          .lrn_lookup_unc_cnt   (lrn_lookup_unc_cnt[BAND_CNT_W*ch+:BAND_CNT_W]),
          .lrn_insert_corr_cnt  (lrn_insert_corr_cnt[BAND_CNT_W*ch+:BAND_CNT_W]),
          .lrn_insert_unc_cnt   (lrn_insert_unc_cnt[BAND_CNT_W*ch+:BAND_CNT_W]),
          .lrn_swap             (lrn_swap[ch]),
          .lrn_swap_deferred    (lrn_swap_deferred[ch]),
          .lrn_swap_pending     (lrn_swap_pending[ch]),
          .lrn_tmr_fix          (lrn_tmr_fix[ch])
      );

      mlg_scorer u_scorer (
          .clk             (clk),
          .rst_n           (rst_n),
          .cfg_enable      (cfg_enable[ch]),
          .core_time       (core_time),
          .lrn_out_valid   (lrn_out_valid),
          .lrn_out_ready   (lrn_out_ready),
          .lrn_out_kind    (lrn_out_kind),
          .lrn_out_score   (lrn_out_score),
          .lrn_out_invalid (lrn_out_invalid),
          .lrn_out_bright  (lrn_out_bright),
          .lrn_out_col     (lrn_out_col),
          .lrn_out_row     (lrn_out_row),
          .lrn_out_cfg     (lrn_out_cfg),
          .lrn_out_flags   (lrn_out_flags),
          .lrn_out_stamp   (lrn_out_stamp),
          .sco_rec_valid   (sco_rec_valid[ch]),
          .sco_rec_ready   (sco_rec_ready[ch]),
          .sco_rec         (sco_rec[REC_W*ch+:REC_W]),
          .sco_tile        (sco_tile[ch]),
          .sco_trigger     (sco_trigger[ch]),
          .sco_trigger_rise(sco_trigger_rise[ch]),
          .sco_max_latency (sco_max_latency[LATENCY_W*ch+:LATENCY_W]),
          .sco_tmr_fix     (sco_tmr_fix[ch])
      );
    end
  endgenerate

  mlg_memory #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_memory (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mem_slot_table       (cfg_slot_table),
      .ch_req_valid         (ch_req_valid),
      .ch_req_ready         (ch_req_ready),
      .ch_req_rmw           (ch_req_rmw),
      .ch_req_row           (ch_req_row),
      .ch_req_pos           (ch_req_pos),
      .ch_req_kcode         (ch_req_kcode),
      .ch_rsp_valid         (ch_rsp_valid),
      .ch_rsp_data          (ch_rsp_data),
      .ch_rsp_corrected     (ch_rsp_corrected),
      .ch_rsp_uncorrectable (ch_rsp_uncorrectable),
      .clr_req_valid        (clr_req_valid),
      .clr_req_ready        (clr_req_ready),
      .clr_req_row          (clr_req_row),
      .scr_req_valid        (scr_req_valid),
      .scr_req_ready        (scr_req_ready),
      .scr_req_clear        (scr_req_clear),
      .scr_req_row          (scr_req_row),
      .scr_rsp_valid        (scr_rsp_valid),
      .scr_rsp_corrected    (scr_rsp_corrected),
      .scr_rsp_uncorrectable(scr_rsp_uncorrectable),
      .hst_req_valid        (hst_req_valid),
      .hst_req_ready        (hst_req_ready),
      .hst_req_write        (hst_req_write),
      .hst_req_row          (hst_req_row),
      .hst_req_wdata        (hst_req_wdata),
      .hst_rsp_valid        (hst_rsp_valid),
      .hst_rsp_data         (hst_rsp_data),
      .hst_rsp_corrected    (hst_rsp_corrected),
      .hst_rsp_uncorrectable(hst_rsp_uncorrectable),
      .mem_ch_busy          (mem_ch_busy)
  );

  mlg_scrubber #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_scrubber (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_scrub_en         (cfg_scrub_en),
      .cfg_scrub_interval   (cfg_scrub_interval),
      .cfg_enable           (cfg_enable),
      .cfg_part_base        (cfg_part_base),
      .cfg_part_size        (cfg_part_size),
      .lrn_clear_start      (lrn_clear_start),
      .lrn_clear_half       (lrn_clear_half),
      .hst_clear_start      (hst_clear_start),
      .scr_req_valid        (scr_req_valid),
      .scr_req_ready        (scr_req_ready),
      .scr_req_clear        (scr_req_clear),
      .scr_req_row          (scr_req_row),
      .scr_rsp_valid        (scr_rsp_valid),
      .scr_rsp_corrected    (scr_rsp_corrected),
      .scr_rsp_uncorrectable(scr_rsp_uncorrectable),
      .clr_req_valid        (clr_req_valid),
      .clr_req_ready        (clr_req_ready),
      .clr_req_row          (clr_req_row),
      .scb_init_done        (scb_init_done),
      .scb_clear_busy       (scb_clear_busy),
      .scb_corrected        (scb_corrected),
      .scb_uncorrectable    (scb_uncorrectable),
      .scb_pass_done        (scb_pass_done),
      .scb_degraded_set     (scb_degraded_set)
  );

  mlg_telemetry #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_telemetry (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_apid         (cfg_apid),
      .cfg_token_rate   (cfg_token_rate),
      .cfg_token_depth  (cfg_token_depth),
      .ing_frame_end    (ing_frame_end),
      .sco_rec_valid    (sco_rec_valid),
      .sco_rec_ready    (sco_rec_ready),
      .sco_rec          (sco_rec),
      .scb_degraded     (hst_degraded),
      .tlm_tdata        (tlm_tdata),
      .tlm_tlast        (tlm_tlast),
      .tlm_tuser        (tlm_tuser),
      .tlm_tvalid       (tlm_tvalid),
      .tlm_tready       (tlm_tready),
      .tlm_packet_sent  (tlm_packet_sent),
      .tlm_token_drop   (tlm_token_drop),
      .tlm_bp_drop      (tlm_bp_drop),
      .tlm_frame_done   (tlm_frame_done),
      .tlm_frame_aborted(tlm_frame_aborted)
  );

  // A frame that ingest drops at its frame limit counts as an overrun
  assign core_overrun = enc_overrun | ing_overload;

  mlg_host #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_host (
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
      .enc_overrun          (core_overrun),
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
      .sco_tmr_fix          (sco_tmr_fix),
      .sco_tile             (sco_tile),
      .sco_trigger          (sco_trigger),
      .sco_trigger_rise     (sco_trigger_rise),
      .sco_max_latency      (sco_max_latency),
      .tlm_packet_sent      (tlm_packet_sent),
      .tlm_token_drop       (tlm_token_drop),
      .tlm_bp_drop          (tlm_bp_drop),
      .tlm_frame_done       (tlm_frame_done),
      .tlm_frame_aborted    (tlm_frame_aborted),
      .scb_init_done        (scb_init_done),
      .scb_clear_busy       (scb_clear_busy),
      .scb_corrected        (scb_corrected),
      .scb_uncorrectable    (scb_uncorrectable),
      .scb_pass_done        (scb_pass_done),
      .scb_degraded_set     (scb_degraded_set),
      .mem_ch_busy          (mem_ch_busy)
  );

endmodule
