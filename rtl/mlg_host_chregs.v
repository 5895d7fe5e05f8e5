// Register block of one channel: configuration, channel state and counters.
// Writes arrive already checked by the APB front end, so every write strobe
// here is applied as it comes. Configuration, the enable, the pending swap
// request and the degraded state are held in triplicated registers, and the
// corrections of this block are summed per cycle for the TMR_FIXES counter.
module mlg_host_chregs #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096,
    parameter CHANNEL      = 0
) (
    clk,
    rst_n,
    hst_wr_en,
    hst_wr_offset,
    hst_wr_data,
    hst_rd_offset,
    hst_rd_data,
    hst_busy,
    hst_weight_busy,
    hst_tmr_fix_cnt,
    ing_err_valid,
    ing_err_kind,
    ing_sof_taken,
    ing_in_frame,
    ing_pix_accepted,
    enc_overrun,
    enc_busy,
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
    sco_tile,
    sco_trigger,
    sco_max_latency,
    tlm_packet_sent,
    tlm_token_drop,
    tlm_bp_drop,
    tlm_frame_done,
    tlm_frame_aborted,
    scb_clear_busy,
    scb_degraded_set,
    mem_ch_busy,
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
    hst_clear_start,
    hst_wdg_fire,
    hst_degraded
);

  `include "mlg_params.vh"
  `include "mlg_regs.vh"

  input wire clk;
  input wire rst_n;

  // Register access
  input wire hst_wr_en;
  input wire [CH_BLOCK_SHIFT-1:0] hst_wr_offset;
  input wire [REG_DATA_W-1:0] hst_wr_data;
  input wire [CH_BLOCK_SHIFT-1:0] hst_rd_offset;
  output reg [REG_DATA_W-1:0] hst_rd_data;
  output wire hst_busy;
  input wire hst_weight_busy;
  output wire [CH_FIX_W-1:0] hst_tmr_fix_cnt;

  // Unit events and state
  input wire ing_err_valid;
  input wire [MAL_W-1:0] ing_err_kind;
  input wire ing_sof_taken;
  input wire ing_in_frame;
  input wire ing_pix_accepted;
  input wire enc_overrun;
  input wire enc_busy;
  input wire lrn_active_half;
  input wire lrn_shadow_on;
  input wire lrn_busy;
  input wire lrn_insert;
  input wire [BAND_CNT_W-1:0] lrn_lookup_corr_cnt;
  input wire [BAND_CNT_W-1:0] lrn_lookup_unc_cnt;
  input wire [BAND_CNT_W-1:0] lrn_insert_corr_cnt;
  input wire [BAND_CNT_W-1:0] lrn_insert_unc_cnt;
  input wire lrn_swap;
  input wire lrn_swap_deferred;
  input wire lrn_swap_pending;
  input wire sco_tile;
  input wire sco_trigger;
  input wire [LATENCY_W-1:0] sco_max_latency;
  input wire tlm_packet_sent;
  input wire tlm_token_drop;
  input wire tlm_bp_drop;
  input wire tlm_frame_done;
  input wire tlm_frame_aborted;
  input wire scb_clear_busy;
  input wire scb_degraded_set;
  input wire mem_ch_busy;

  // Configuration
  output wire cfg_enable;
  output wire [FRAME_TILES_W-1:0] cfg_width_tiles;
  output wire [FRAME_TILES_W-1:0] cfg_height_tiles;
  output wire [PIX_W-1:0] cfg_sat_level;
  output wire [PIX_W-1:0] cfg_fill;
  output wire [DEAD_TABLE_W-1:0] cfg_dead_table;
  output wire [FCFG_W-1:0] cfg_frame_cfg;
  output wire [PRNG_SEED_W-1:0] cfg_hash_seed;
  output wire [BAND_CNT_W-1:0] cfg_bands;
  output wire [K_CODE_W-1:0] cfg_kcode;
  output wire [PART_BASE_W-1:0] cfg_part_base;
  output wire [PART_SIZE_W-1:0] cfg_part_size;
  output wire [TOKEN_CFG_W-1:0] cfg_token_rate;
  output wire [TOKEN_CFG_W-1:0] cfg_token_depth;
  output wire [APID_W-1:0] cfg_apid;

  // Channel control
  output wire hst_clear_start;
  output wire hst_wdg_fire;
  output wire hst_degraded;

  // Reset partition: an equal power-of-two share for every channel
  function integer floor_log2;
    input integer value;
    integer result;
    begin
      result = 0;
      while ((2 << result) <= value) result = result + 1;
      floor_log2 = result;
    end
  endfunction

  localparam TOTAL_UNITS = TOTAL_WORDS / PART_UNIT_WORDS;
  localparam PART_SIZE_LOG2 = floor_log2(TOTAL_UNITS / NUM_CHANNELS);
  localparam [PART_SIZE_W-1:0] PART_SIZE_RESET = PART_SIZE_LOG2[PART_SIZE_W-1:0];
  localparam [PART_BASE_W-1:0] PART_BASE_RESET = CHANNEL << PART_SIZE_RESET;

  // Field layouts inside the triplicated registers
  localparam CTRL_W = 11;
  localparam CTRL_Q_ENABLE = 0;
  localparam CTRL_Q_LEARN = 1;
  localparam CTRL_Q_AGING = 2;
  localparam CTRL_Q_PERIOD_LSB = 3;
  localparam PERIOD_W = 8;
  localparam FRAME_SIZE_W = 2 * FRAME_TILES_W;
  localparam PARTITION_W = PART_BASE_W + PART_SIZE_W;
  localparam HASH_K_W = 3;
  localparam HASH_CFG_W = BAND_CNT_W + HASH_K_W;
  localparam PIXEL_CFG_W = 2 * PIX_W;
  localparam THRESH_W = 4;
  localparam LEARN_CFG_W = THRESH_W + SAT_COUNT_W;
  localparam NOVELTY_W = 4;
  localparam TRIG_W = 13;
  localparam TRIG_CFG_W = 2 * TRIG_W;
  localparam WDG_W = 24;
  localparam DEAD_COORD_W = PIX_COORD_W;
  localparam DEAD_CFG_W = 2 * DEAD_COORD_W + 2;
  localparam DEAD_REG_W = 32;

  localparam [LEARN_CFG_W-1:0] LEARN_CFG_RESET = {SAT_LIMIT_RESET, LEARN_THRESH_RESET};
  localparam [TRIG_CFG_W-1:0] TRIG_CFG_RESET = {TRIG_OFF_RESET, TRIG_ON_RESET};
  localparam [HASH_CFG_W-1:0] HASH_CFG_RESET = {K_RESET, BANDS_RESET};
  localparam [PIXEL_CFG_W-1:0] PIXEL_CFG_RESET = {{PIX_W{1'b0}}, SAT_LEVEL_RESET};
  localparam [FRAME_SIZE_W-1:0] FRAME_SIZE_RESET = {FRAME_TILES_RESET, FRAME_TILES_RESET};
  localparam [PARTITION_W-1:0] PARTITION_RESET = {PART_SIZE_RESET, PART_BASE_RESET};
  localparam [PRNG_SEED_W-1:0] HASH_SEED_CH_RESET = HASH_SEED_RESET + CHANNEL;
  localparam [APID_W-1:0] APID_CH_RESET = APID_BASE_RESET + CHANNEL;
  localparam [NOVELTY_W-1:0] NOVELTY_CFG_RESET = NOVELTY_RESET;

  // Counter slots, two per register where the register holds a pair
  localparam NUM_COUNTERS = 21;
  localparam INC_W = 4;
  localparam PAD_W = INC_W - 1;
  localparam CNT_SHORT = 0;
  localparam CNT_LONG = 1;
  localparam CNT_MISSING_SOF = 2;
  localparam CNT_SOF_IN_FRAME = 3;
  localparam CNT_EARLY_EOF = 4;
  localparam CNT_LATE_EOF = 5;
  localparam CNT_OVERRUN = 6;
  localparam CNT_WATCHDOG = 7;
  localparam CNT_RECORDS = 8;
  localparam CNT_ABORTED = 9;
  localparam CNT_SCORED = 10;
  localparam CNT_INSERTED = 11;
  localparam CNT_SENT = 12;
  localparam CNT_TOKEN_DROPS = 13;
  localparam CNT_BP_DROPS = 14;
  localparam CNT_LOOKUP_CORR = 15;
  localparam CNT_LOOKUP_UNC = 16;
  localparam CNT_INSERT_CORR = 17;
  localparam CNT_INSERT_UNC = 18;
  localparam CNT_SWAPS = 19;
  localparam CNT_DEFERRED = 20;

  localparam NUM_TMR = 31;
  localparam FIX_CNT_W = CH_FIX_W;
  localparam TMR_CTRL = 0;
  localparam TMR_SWAP = 1;
  localparam TMR_DEGRADED = 2;
  localparam TMR_FRAME_SIZE = 3;
  localparam TMR_PARTITION = 4;
  localparam TMR_HASH_SEED = 5;
  localparam TMR_HASH_CFG = 6;
  localparam TMR_PIXEL = 7;
  localparam TMR_LEARN = 8;
  localparam TMR_TRIG_LEVEL = 9;
  localparam TMR_TRIG_THRESH = 10;
  localparam TMR_TOKEN_RATE = 11;
  localparam TMR_TOKEN_DEPTH = 12;
  localparam TMR_APID = 13;
  localparam TMR_WATCHDOG = 14;
  localparam TMR_DEAD0 = 15;

  localparam DEAD_BLOCK_SEL = 2'b01;

  wire [  NUM_TMR-1:0] hst_tmr_fix;
  reg  [FIX_CNT_W-1:0] hst_tmr_fix_cnt_r;

  // Write decode
  wire                 hst_wr_ctrl = hst_wr_en & (hst_wr_offset == REG_CH_CTRL);
  wire                 hst_wr_status = hst_wr_en & (hst_wr_offset == REG_CH_STATUS);
  wire                 hst_wr_dead = hst_wr_en & (hst_wr_offset[7:6] == DEAD_BLOCK_SEL);

  // Control register
  wire [   CTRL_W-1:0] hst_ctrl_q;
  wire [   CTRL_W-1:0] hst_ctrl_d;
  wire                 hst_swap_q;
  wire                 hst_swap_set;
  wire                 hst_degraded_q;
  wire                 hst_degraded_clear;

  assign hst_ctrl_d = {
    hst_wr_data[CTRL_PERIOD_LSB+:PERIOD_W],
    hst_wr_data[CTRL_AGING_BIT],
    hst_wr_data[CTRL_LEARN_BIT],
    hst_wr_data[CTRL_ENABLE_BIT]
  };

  mlg_tmr_reg #(
      .WIDTH      (CTRL_W),
      .RESET_VALUE({CTRL_W{1'b0}})
  ) u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_ctrl),
      .tmr_wr_data(hst_ctrl_d),
      .tmr_q      (hst_ctrl_q),
      .tmr_fix    (hst_tmr_fix[TMR_CTRL])
  );

  // A swap request written in the same cycle as a frame start stays pending
  // for the next frame, because the frame took the earlier request.
  assign hst_swap_set = hst_wr_ctrl & hst_wr_data[CTRL_SWAP_BIT];

  mlg_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_swap (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_swap_set | ing_sof_taken),
      .tmr_wr_data(hst_swap_set),
      .tmr_q      (hst_swap_q),
      .tmr_fix    (hst_tmr_fix[TMR_SWAP])
  );

  // Degraded state, a new degradation wins over the host clearing it
  assign hst_degraded_clear = hst_wr_status & hst_wr_data[CHST_DEGRADED_BIT];

  mlg_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_degraded (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (scb_degraded_set | hst_degraded_clear),
      .tmr_wr_data(scb_degraded_set),
      .tmr_q      (hst_degraded_q),
      .tmr_fix    (hst_tmr_fix[TMR_DEGRADED])
  );

  // Locked and frame settings
  wire [FRAME_SIZE_W-1:0] hst_frame_size_q;
  wire [ PARTITION_W-1:0] hst_partition_q;
  wire [  HASH_CFG_W-1:0] hst_hash_cfg_q;
  wire [ PIXEL_CFG_W-1:0] hst_pixel_q;
  wire [ LEARN_CFG_W-1:0] hst_learn_q;
  wire [   NOVELTY_W-1:0] hst_novelty_q;
  wire [  TRIG_CFG_W-1:0] hst_trig_q;

  mlg_tmr_reg #(
      .WIDTH      (FRAME_SIZE_W),
      .RESET_VALUE(FRAME_SIZE_RESET)
  ) u_frame_size (
      .clk(clk),
      .rst_n(rst_n),
      .tmr_wr_en(hst_wr_en & (hst_wr_offset == REG_CH_FRAME_SIZE)),
      .tmr_wr_data({
        hst_wr_data[FRAME_HEIGHT_LSB+:FRAME_TILES_W], hst_wr_data[FRAME_WIDTH_LSB+:FRAME_TILES_W]
      }),
      .tmr_q(hst_frame_size_q),
      .tmr_fix(hst_tmr_fix[TMR_FRAME_SIZE])
  );

  mlg_tmr_reg #(
      .WIDTH      (PARTITION_W),
      .RESET_VALUE(PARTITION_RESET)
  ) u_partition (
      .clk(clk),
      .rst_n(rst_n),
      .tmr_wr_en(hst_wr_en & (hst_wr_offset == REG_CH_PARTITION)),
      .tmr_wr_data({
        hst_wr_data[PART_SIZE_LSB+:PART_SIZE_W], hst_wr_data[PART_BASE_LSB+:PART_BASE_W]
      }),
      .tmr_q(hst_partition_q),
      .tmr_fix(hst_tmr_fix[TMR_PARTITION])
  );

  mlg_tmr_reg #(
      .WIDTH      (PRNG_SEED_W),
      .RESET_VALUE(HASH_SEED_CH_RESET)
  ) u_hash_seed (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_en & (hst_wr_offset == REG_CH_HASH_SEED)),
      .tmr_wr_data(hst_wr_data),
      .tmr_q      (cfg_hash_seed),
      .tmr_fix    (hst_tmr_fix[TMR_HASH_SEED])
  );

  mlg_tmr_reg #(
      .WIDTH      (HASH_CFG_W),
      .RESET_VALUE(HASH_CFG_RESET)
  ) u_hash_cfg (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_en & (hst_wr_offset == REG_CH_HASH_CFG)),
      .tmr_wr_data({hst_wr_data[HASH_K_LSB+:HASH_K_W], hst_wr_data[HASH_BANDS_LSB+:BAND_CNT_W]}),
      .tmr_q      (hst_hash_cfg_q),
      .tmr_fix    (hst_tmr_fix[TMR_HASH_CFG])
  );

  mlg_tmr_reg #(
      .WIDTH      (PIXEL_CFG_W),
      .RESET_VALUE(PIXEL_CFG_RESET)
  ) u_pixel (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_en & (hst_wr_offset == REG_CH_PIXEL)),
      .tmr_wr_data({hst_wr_data[PIXEL_FILL_LSB+:PIX_W], hst_wr_data[PIXEL_SAT_LSB+:PIX_W]}),
      .tmr_q      (hst_pixel_q),
      .tmr_fix    (hst_tmr_fix[TMR_PIXEL])
  );

  mlg_tmr_reg #(
      .WIDTH      (LEARN_CFG_W),
      .RESET_VALUE(LEARN_CFG_RESET)
  ) u_learn (
      .clk(clk),
      .rst_n(rst_n),
      .tmr_wr_en(hst_wr_en & (hst_wr_offset == REG_CH_LEARN)),
      .tmr_wr_data({
        hst_wr_data[LEARN_SATLIM_LSB+:SAT_COUNT_W], hst_wr_data[LEARN_THRESH_LSB+:THRESH_W]
      }),
      .tmr_q(hst_learn_q),
      .tmr_fix(hst_tmr_fix[TMR_LEARN])
  );

  mlg_tmr_reg #(
      .WIDTH      (NOVELTY_W),
      .RESET_VALUE(NOVELTY_CFG_RESET)
  ) u_trig_level (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_en & (hst_wr_offset == REG_CH_TRIG_LEVEL)),
      .tmr_wr_data(hst_wr_data[NOVELTY_W-1:0]),
      .tmr_q      (hst_novelty_q),
      .tmr_fix    (hst_tmr_fix[TMR_TRIG_LEVEL])
  );

  mlg_tmr_reg #(
      .WIDTH      (TRIG_CFG_W),
      .RESET_VALUE(TRIG_CFG_RESET)
  ) u_trig_thresh (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_en & (hst_wr_offset == REG_CH_TRIG_THRESH)),
      .tmr_wr_data({hst_wr_data[TRIG_OFF_LSB+:TRIG_W], hst_wr_data[TRIG_ON_LSB+:TRIG_W]}),
      .tmr_q      (hst_trig_q),
      .tmr_fix    (hst_tmr_fix[TMR_TRIG_THRESH])
  );

  // Downlink and watchdog settings
  wire [WDG_W-1:0] hst_wdg_limit;

  mlg_tmr_reg #(
      .WIDTH      (TOKEN_CFG_W),
      .RESET_VALUE(TOKEN_RATE_RESET)
  ) u_token_rate (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_en & (hst_wr_offset == REG_CH_TOKEN_RATE)),
      .tmr_wr_data(hst_wr_data[TOKEN_CFG_W-1:0]),
      .tmr_q      (cfg_token_rate),
      .tmr_fix    (hst_tmr_fix[TMR_TOKEN_RATE])
  );

  mlg_tmr_reg #(
      .WIDTH      (TOKEN_CFG_W),
      .RESET_VALUE(TOKEN_DEPTH_RESET)
  ) u_token_depth (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_en & (hst_wr_offset == REG_CH_TOKEN_DEPTH)),
      .tmr_wr_data(hst_wr_data[TOKEN_CFG_W-1:0]),
      .tmr_q      (cfg_token_depth),
      .tmr_fix    (hst_tmr_fix[TMR_TOKEN_DEPTH])
  );

  mlg_tmr_reg #(
      .WIDTH      (APID_W),
      .RESET_VALUE(APID_CH_RESET)
  ) u_apid (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_en & (hst_wr_offset == REG_CH_APID)),
      .tmr_wr_data(hst_wr_data[APID_W-1:0]),
      .tmr_q      (cfg_apid),
      .tmr_fix    (hst_tmr_fix[TMR_APID])
  );

  mlg_tmr_reg #(
      .WIDTH      (WDG_W),
      .RESET_VALUE(WATCHDOG_RESET)
  ) u_watchdog_limit (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_en & (hst_wr_offset == REG_CH_WATCHDOG)),
      .tmr_wr_data(hst_wr_data[WDG_W-1:0]),
      .tmr_q      (hst_wdg_limit),
      .tmr_fix    (hst_tmr_fix[TMR_WATCHDOG])
  );

  // Dead-pixel table
  genvar entry;
  generate
    for (entry = 0; entry < DEAD_ENTRIES; entry = entry + 1) begin : g_dead
      wire [DEAD_CFG_W-1:0] hst_dead_entry_q;

      mlg_tmr_reg #(
          .WIDTH      (DEAD_CFG_W),
          .RESET_VALUE({DEAD_CFG_W{1'b0}})
      ) u_dead (
          .clk(clk),
          .rst_n(rst_n),
          .tmr_wr_en(hst_wr_dead & (hst_wr_offset[5:2] == entry)),
          .tmr_wr_data({
            hst_wr_data[DEAD_VALID_BIT],
            hst_wr_data[DEAD_WHOLE_BIT],
            hst_wr_data[DEAD_ROW_LSB+:DEAD_COORD_W],
            hst_wr_data[DEAD_COLUMN_LSB+:DEAD_COORD_W]
          }),
          .tmr_q(hst_dead_entry_q),
          .tmr_fix(hst_tmr_fix[TMR_DEAD0+entry])
      );

      // Entry as written, reserved bits zero
      assign cfg_dead_table[entry*DEAD_REG_W+:DEAD_REG_W] = {
        hst_dead_entry_q[2*DEAD_COORD_W+1],
        hst_dead_entry_q[2*DEAD_COORD_W],
        {(DEAD_VALID_BIT - 1 - DEAD_ROW_LSB - DEAD_COORD_W) {1'b0}},
        hst_dead_entry_q[DEAD_COORD_W+:DEAD_COORD_W],
        {(DEAD_ROW_LSB - DEAD_COORD_W) {1'b0}},
        hst_dead_entry_q[0+:DEAD_COORD_W]
      };
    end
  endgenerate

  // Configuration outputs
  assign cfg_enable = hst_ctrl_q[CTRL_Q_ENABLE];
  assign cfg_width_tiles = hst_frame_size_q[0+:FRAME_TILES_W];
  assign cfg_height_tiles = hst_frame_size_q[FRAME_TILES_W+:FRAME_TILES_W];
  assign cfg_sat_level = hst_pixel_q[0+:PIX_W];
  assign cfg_fill = hst_pixel_q[PIX_W+:PIX_W];
  assign cfg_bands = hst_hash_cfg_q[0+:BAND_CNT_W];
  assign cfg_kcode = hst_hash_cfg_q[BAND_CNT_W+:K_CODE_W] - {{(K_CODE_W - 1) {1'b0}}, 1'b1};
  assign cfg_part_base = hst_partition_q[0+:PART_BASE_W];
  assign cfg_part_size = hst_partition_q[PART_BASE_W+:PART_SIZE_W];

  assign cfg_frame_cfg[FCFG_LEARN] = hst_ctrl_q[CTRL_Q_LEARN];
  assign cfg_frame_cfg[FCFG_AGING] = hst_ctrl_q[CTRL_Q_AGING];
  assign cfg_frame_cfg[FCFG_SWAP] = hst_swap_q;
  assign cfg_frame_cfg[FCFG_LTHRESH_LSB+:THRESH_W] = hst_learn_q[0+:THRESH_W];
  assign cfg_frame_cfg[FCFG_SATLIM_LSB+:SAT_COUNT_W] = hst_learn_q[THRESH_W+:SAT_COUNT_W];
  assign cfg_frame_cfg[FCFG_NOVELTY_LSB+:NOVELTY_W] = hst_novelty_q;
  assign cfg_frame_cfg[FCFG_TRIG_ON_LSB+:TRIG_W] = hst_trig_q[0+:TRIG_W];
  assign cfg_frame_cfg[FCFG_TRIG_OFF_LSB+:TRIG_W] = hst_trig_q[TRIG_W+:TRIG_W];
  assign cfg_frame_cfg[FCFG_PERIOD_LSB+:PERIOD_W] = hst_ctrl_q[CTRL_Q_PERIOD_LSB+:PERIOD_W];

  // Clear launch
  // The pending flag covers the cycles between the accepted write and the
  // scrubber raising its busy flag, so the channel never reads as idle then.
  reg hst_clear_start_r;
  reg hst_clear_pending_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_clear_start_r   <= 1'b0;
      hst_clear_pending_r <= 1'b0;
    end else begin
      hst_clear_start_r <= hst_wr_ctrl & hst_wr_data[CTRL_CLEAR_BIT];
      if (hst_wr_ctrl && hst_wr_data[CTRL_CLEAR_BIT]) begin
        hst_clear_pending_r <= 1'b1;
      end else if (scb_clear_busy) begin
        hst_clear_pending_r <= 1'b0;
      end
    end
  end

  // Unit busy flags
  // They are registered here, so STATUS and the APB lock checks see host
  // flip-flops only and follow the units one cycle late. A pending flag
  // drops at the edge at which its copy rises, so no gap opens. A unit can
  // still take work at the edge that disables the channel, and its copy
  // shows that one cycle later, so the channel also counts as busy in the
  // first cycle after a disable.
  reg hst_pipe_busy_r;
  reg hst_enc_busy_r;
  reg hst_clear_busy_r;
  reg hst_was_enabled_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_pipe_busy_r   <= 1'b0;
      hst_enc_busy_r    <= 1'b0;
      hst_clear_busy_r  <= 1'b0;
      hst_was_enabled_r <= 1'b0;
    end else begin
      hst_pipe_busy_r   <= lrn_busy | mem_ch_busy;
      hst_enc_busy_r    <= enc_busy;
      hst_clear_busy_r  <= scb_clear_busy;
      hst_was_enabled_r <= cfg_enable;
    end
  end

  wire hst_clearing = hst_clear_pending_r | hst_clear_busy_r;
  wire hst_disabling = hst_was_enabled_r & ~cfg_enable;

  // Busy: encoder work counts only once the channel is disabled
  assign hst_busy = hst_pipe_busy_r | hst_clearing | hst_disabling | (hst_enc_busy_r & ~cfg_enable);

  assign hst_clear_start = hst_clear_start_r;
  assign hst_degraded = hst_degraded_q;

  // Watchdog
  mlg_watchdog #(
      .LIMIT_W(WDG_W)
  ) u_watchdog (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_wdg_limit   (hst_wdg_limit),
      .ing_in_frame    (ing_in_frame),
      .ing_pix_accepted(ing_pix_accepted),
      .hst_wdg_fire    (hst_wdg_fire)
  );

  // Event counters
  wire [NUM_COUNTERS*INC_W-1:0] hst_cnt_inc;
  wire [NUM_COUNTERS*CNT_W-1:0] hst_cnt_q;

  assign hst_cnt_inc[CNT_SHORT*INC_W+:INC_W] = {
    {PAD_W{1'b0}}, ing_err_valid & (ing_err_kind == MAL_SHORT_LINE)
  };
  assign hst_cnt_inc[CNT_LONG*INC_W+:INC_W] = {
    {PAD_W{1'b0}}, ing_err_valid & (ing_err_kind == MAL_LONG_LINE)
  };
  assign hst_cnt_inc[CNT_MISSING_SOF*INC_W+:INC_W] = {
    {PAD_W{1'b0}}, ing_err_valid & (ing_err_kind == MAL_MISSING_SOF)
  };
  assign hst_cnt_inc[CNT_SOF_IN_FRAME*INC_W+:INC_W] = {
    {PAD_W{1'b0}}, ing_err_valid & (ing_err_kind == MAL_SOF_IN_FRAME)
  };
  assign hst_cnt_inc[CNT_EARLY_EOF*INC_W+:INC_W] = {
    {PAD_W{1'b0}}, ing_err_valid & (ing_err_kind == MAL_EARLY_EOF)
  };
  assign hst_cnt_inc[CNT_LATE_EOF*INC_W+:INC_W] = {
    {PAD_W{1'b0}}, ing_err_valid & (ing_err_kind == MAL_LATE_EOF)
  };
  assign hst_cnt_inc[CNT_OVERRUN*INC_W+:INC_W] = {{PAD_W{1'b0}}, enc_overrun};
  assign hst_cnt_inc[CNT_WATCHDOG*INC_W+:INC_W] = {{PAD_W{1'b0}}, hst_wdg_fire};
  assign hst_cnt_inc[CNT_RECORDS*INC_W+:INC_W] = {{PAD_W{1'b0}}, tlm_frame_done};
  assign hst_cnt_inc[CNT_ABORTED*INC_W+:INC_W] = {
    {PAD_W{1'b0}}, tlm_frame_done & tlm_frame_aborted
  };
  assign hst_cnt_inc[CNT_SCORED*INC_W+:INC_W] = {{PAD_W{1'b0}}, sco_tile};
  assign hst_cnt_inc[CNT_INSERTED*INC_W+:INC_W] = {{PAD_W{1'b0}}, lrn_insert};
  assign hst_cnt_inc[CNT_SENT*INC_W+:INC_W] = {{PAD_W{1'b0}}, tlm_packet_sent};
  assign hst_cnt_inc[CNT_TOKEN_DROPS*INC_W+:INC_W] = {{PAD_W{1'b0}}, tlm_token_drop};
  assign hst_cnt_inc[CNT_BP_DROPS*INC_W+:INC_W] = {{PAD_W{1'b0}}, tlm_bp_drop};
  assign hst_cnt_inc[CNT_LOOKUP_CORR*INC_W+:INC_W] = lrn_lookup_corr_cnt;
  assign hst_cnt_inc[CNT_LOOKUP_UNC*INC_W+:INC_W] = lrn_lookup_unc_cnt;
  assign hst_cnt_inc[CNT_INSERT_CORR*INC_W+:INC_W] = lrn_insert_corr_cnt;
  assign hst_cnt_inc[CNT_INSERT_UNC*INC_W+:INC_W] = lrn_insert_unc_cnt;
  assign hst_cnt_inc[CNT_SWAPS*INC_W+:INC_W] = {{PAD_W{1'b0}}, lrn_swap};
  assign hst_cnt_inc[CNT_DEFERRED*INC_W+:INC_W] = {{PAD_W{1'b0}}, lrn_swap_deferred};

  mlg_sat_counters #(
      .COUNT(NUM_COUNTERS),
      .INC_W(INC_W),
      .CNT_W(CNT_W)
  ) u_counters (
      .clk    (clk),
      .rst_n  (rst_n),
      .cnt_inc(hst_cnt_inc),
      .cnt_q  (hst_cnt_q)
  );

  // Corrections per cycle
  wire [FIX_CNT_W-1:0] hst_tmr_fix_sum;

  mlg_popcount #(
      .WIDTH  (NUM_TMR),
      .COUNT_W(FIX_CNT_W)
  ) u_fix_count (
      .pop_bits (hst_tmr_fix),
      .pop_count(hst_tmr_fix_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_tmr_fix_cnt_r <= {FIX_CNT_W{1'b0}};
    end else begin
      hst_tmr_fix_cnt_r <= hst_tmr_fix_sum;
    end
  end

  assign hst_tmr_fix_cnt = hst_tmr_fix_cnt_r;

  // Read mux
  wire [REG_DATA_W-1:0] hst_status_word;
  wire [REG_DATA_W-1:0] hst_ctrl_word;

  assign hst_ctrl_word = {
    16'd0,
    hst_ctrl_q[CTRL_Q_PERIOD_LSB+:PERIOD_W],
    3'd0,
    1'b0,
    hst_swap_q,
    hst_ctrl_q[CTRL_Q_AGING],
    hst_ctrl_q[CTRL_Q_LEARN],
    hst_ctrl_q[CTRL_Q_ENABLE]
  };

  // A swap is pending while the host request waits for a frame start and
  // while learning control holds a deferred one
  assign hst_status_word = {
    23'd0,
    hst_weight_busy,
    hst_swap_q | lrn_swap_pending,
    lrn_shadow_on,
    hst_clearing,
    sco_trigger,
    hst_degraded_q,
    lrn_active_half,
    hst_busy,
    cfg_enable
  };

  function [REG_DATA_W-1:0] counter_pair;
    input [NUM_COUNTERS*CNT_W-1:0] counters;
    input integer low;
    input integer high;
    begin
      counter_pair = {counters[high*CNT_W+:CNT_W], counters[low*CNT_W+:CNT_W]};
    end
  endfunction

  always @(*) begin
    hst_rd_data = 32'd0;
    if (hst_rd_offset[7:6] == DEAD_BLOCK_SEL) begin
      hst_rd_data = cfg_dead_table[hst_rd_offset[5:2]*DEAD_REG_W+:DEAD_REG_W];
    end else begin
      case (hst_rd_offset)
        REG_CH_CTRL: hst_rd_data = hst_ctrl_word;
        REG_CH_STATUS: hst_rd_data = hst_status_word;
        REG_CH_FRAME_SIZE: begin
          hst_rd_data[FRAME_WIDTH_LSB+:FRAME_TILES_W]  = cfg_width_tiles;
          hst_rd_data[FRAME_HEIGHT_LSB+:FRAME_TILES_W] = cfg_height_tiles;
        end
        REG_CH_PARTITION: begin
          hst_rd_data[PART_BASE_LSB+:PART_BASE_W] = cfg_part_base;
          hst_rd_data[PART_SIZE_LSB+:PART_SIZE_W] = cfg_part_size;
        end
        REG_CH_HASH_SEED: hst_rd_data = cfg_hash_seed;
        REG_CH_HASH_CFG: begin
          hst_rd_data[HASH_BANDS_LSB+:BAND_CNT_W] = cfg_bands;
          hst_rd_data[HASH_K_LSB+:HASH_K_W] = hst_hash_cfg_q[BAND_CNT_W+:HASH_K_W];
        end
        REG_CH_PIXEL: begin
          hst_rd_data[PIXEL_SAT_LSB+:PIX_W]  = cfg_sat_level;
          hst_rd_data[PIXEL_FILL_LSB+:PIX_W] = cfg_fill;
        end
        REG_CH_LEARN: begin
          hst_rd_data[LEARN_THRESH_LSB+:THRESH_W] = hst_learn_q[0+:THRESH_W];
          hst_rd_data[LEARN_SATLIM_LSB+:SAT_COUNT_W] = hst_learn_q[THRESH_W+:SAT_COUNT_W];
        end
        REG_CH_TRIG_LEVEL: hst_rd_data[NOVELTY_W-1:0] = hst_novelty_q;
        REG_CH_TRIG_THRESH: begin
          hst_rd_data[TRIG_ON_LSB+:TRIG_W]  = hst_trig_q[0+:TRIG_W];
          hst_rd_data[TRIG_OFF_LSB+:TRIG_W] = hst_trig_q[TRIG_W+:TRIG_W];
        end
        REG_CH_TOKEN_RATE: hst_rd_data[TOKEN_CFG_W-1:0] = cfg_token_rate;
        REG_CH_TOKEN_DEPTH: hst_rd_data[TOKEN_CFG_W-1:0] = cfg_token_depth;
        REG_CH_APID: hst_rd_data[APID_W-1:0] = cfg_apid;
        REG_CH_WATCHDOG: hst_rd_data[WDG_W-1:0] = hst_wdg_limit;
        REG_CH_ERR_LINE: hst_rd_data = counter_pair(hst_cnt_q, CNT_SHORT, CNT_LONG);
        REG_CH_ERR_FRAME: hst_rd_data = counter_pair(hst_cnt_q, CNT_MISSING_SOF, CNT_SOF_IN_FRAME);
        REG_CH_ERR_EOF: hst_rd_data = counter_pair(hst_cnt_q, CNT_EARLY_EOF, CNT_LATE_EOF);
        REG_CH_ERR_PIPE: hst_rd_data = counter_pair(hst_cnt_q, CNT_OVERRUN, CNT_WATCHDOG);
        REG_CH_FRAMES: hst_rd_data = counter_pair(hst_cnt_q, CNT_RECORDS, CNT_ABORTED);
        REG_CH_TILES: hst_rd_data = counter_pair(hst_cnt_q, CNT_SCORED, CNT_INSERTED);
        REG_CH_PACKETS: hst_rd_data = counter_pair(hst_cnt_q, CNT_SENT, CNT_TOKEN_DROPS);
        REG_CH_BP_DROPS: hst_rd_data[CNT_W-1:0] = hst_cnt_q[CNT_BP_DROPS*CNT_W+:CNT_W];
        REG_CH_ECC_LOOKUP: hst_rd_data = counter_pair(hst_cnt_q, CNT_LOOKUP_CORR, CNT_LOOKUP_UNC);
        REG_CH_ECC_INSERT: hst_rd_data = counter_pair(hst_cnt_q, CNT_INSERT_CORR, CNT_INSERT_UNC);
        REG_CH_LATENCY: hst_rd_data[CNT_W-1:0] = sco_max_latency;
        REG_CH_AGING: hst_rd_data = counter_pair(hst_cnt_q, CNT_SWAPS, CNT_DEFERRED);
        default: hst_rd_data = 32'd0;
      endcase
    end
  end

endmodule
