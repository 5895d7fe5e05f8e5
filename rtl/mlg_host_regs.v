// APB front end and global register block.
// Every access is decided at the edge that ends its setup phase: the address
// is decoded, the read word selected and a write checked against its value
// and the lock state, which comes from host flip-flops only. PREADY, PSLVERR
// and PRDATA are driven from flip-flops, so an access still takes two cycles
// and no path runs from a unit's pipeline to an APB output. Refused writes
// never reach a register and raise PSLVERR and the CONFIG cause. The block
// also owns the global settings, counters and both interrupt outputs.
module mlg_host_regs #(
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
    apb_prdata,
    apb_pready,
    apb_pslverr,
    hst_ch_wr_en,
    hst_wr_offset,
    hst_wr_data,
    hst_rd_offset,
    hst_ch_rd_data,
    hst_enc_wr_en,
    hst_enc_rd_data,
    cfg_enable,
    hst_busy,
    hst_weight_busy,
    cfg_part_base,
    cfg_part_size,
    hst_ch_tmr_fix_cnt,
    hst_enc_tmr_fix_cnt,
    ing_err_valid,
    enc_overrun,
    hst_wdg_fire,
    lrn_lookup_corr_cnt,
    lrn_lookup_unc_cnt,
    lrn_insert_corr_cnt,
    lrn_insert_unc_cnt,
    sco_trigger_rise,
    tlm_token_drop,
    tlm_bp_drop,
    scb_degraded_set,
    scb_init_done,
    scb_corrected,
    scb_uncorrectable,
    scb_pass_done,
    hst_axi_corrected,
    hst_axi_uncorrectable,
    hst_axi_wr_error,
    hst_axi_rd_error,
    enc_wcorrected_evt,
    enc_wuncorr_evt,
    enc_parity_evt,
    enc_tmr_fix,
    lrn_tmr_fix,
    sco_tmr_fix,
    cfg_slot_table,
    cfg_scrub_interval,
    cfg_scrub_en,
    hst_init_done,
    irq_error,
    irq_event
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
  output wire [REG_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  // Channel blocks
  output wire [NUM_CHANNELS-1:0] hst_ch_wr_en;
  output wire [CH_BLOCK_SHIFT-1:0] hst_wr_offset;
  output wire [REG_DATA_W-1:0] hst_wr_data;
  output wire [CH_BLOCK_SHIFT-1:0] hst_rd_offset;
  input wire [NUM_CHANNELS*REG_DATA_W-1:0] hst_ch_rd_data;
  output wire [NUM_CHANNELS-1:0] hst_enc_wr_en;
  input wire [NUM_CHANNELS*REG_DATA_W-1:0] hst_enc_rd_data;
  input wire [NUM_CHANNELS-1:0] cfg_enable;
  input wire [NUM_CHANNELS-1:0] hst_busy;
  input wire [NUM_CHANNELS-1:0] hst_weight_busy;
  input wire [NUM_CHANNELS*PART_BASE_W-1:0] cfg_part_base;
  input wire [NUM_CHANNELS*PART_SIZE_W-1:0] cfg_part_size;
  input wire [NUM_CHANNELS*CH_FIX_W-1:0] hst_ch_tmr_fix_cnt;
  input wire [NUM_CHANNELS*CH_FIX_W-1:0] hst_enc_tmr_fix_cnt;

  // Events
  input wire [NUM_CHANNELS-1:0] ing_err_valid;
  input wire [NUM_CHANNELS-1:0] enc_overrun;
  input wire [NUM_CHANNELS-1:0] hst_wdg_fire;
  input wire [NUM_CHANNELS*BAND_CNT_W-1:0] lrn_lookup_corr_cnt;
  input wire [NUM_CHANNELS*BAND_CNT_W-1:0] lrn_lookup_unc_cnt;
  input wire [NUM_CHANNELS*BAND_CNT_W-1:0] lrn_insert_corr_cnt;
  input wire [NUM_CHANNELS*BAND_CNT_W-1:0] lrn_insert_unc_cnt;
  input wire [NUM_CHANNELS-1:0] sco_trigger_rise;
  input wire [NUM_CHANNELS-1:0] tlm_token_drop;
  input wire [NUM_CHANNELS-1:0] tlm_bp_drop;
  input wire [NUM_CHANNELS-1:0] scb_degraded_set;
  input wire scb_init_done;
  input wire scb_corrected;
  input wire scb_uncorrectable;
  input wire scb_pass_done;
  input wire hst_axi_corrected;
  input wire hst_axi_uncorrectable;
  input wire hst_axi_wr_error;
  input wire hst_axi_rd_error;
  input wire [NUM_CHANNELS-1:0] enc_wcorrected_evt;
  input wire [NUM_CHANNELS-1:0] enc_wuncorr_evt;
  input wire [NUM_CHANNELS-1:0] enc_parity_evt;
  input wire [NUM_CHANNELS-1:0] enc_tmr_fix;
  input wire [NUM_CHANNELS-1:0] lrn_tmr_fix;
  input wire [NUM_CHANNELS-1:0] sco_tmr_fix;

  // Global configuration and state
  output wire [SLOT_TABLE_W-1:0] cfg_slot_table;
  output wire [SCRUB_INTERVAL_W-1:0] cfg_scrub_interval;
  output wire cfg_scrub_en;
  output wire hst_init_done;
  output wire irq_error;
  output wire irq_event;

  localparam NC = NUM_CHANNELS;
  localparam MAX_CHANNELS = 4;
  localparam BLOCK_W = REG_ADDR_W - CH_BLOCK_SHIFT;
  localparam OFFSET_W = CH_BLOCK_SHIFT;
  localparam [BLOCK_W-1:0] CH_BLOCK_FIRST = CH_BLOCK_BASE[REG_ADDR_W-1:CH_BLOCK_SHIFT];
  localparam [BLOCK_W-1:0] ENC_BLOCK_FIRST = ENC_BLOCK_BASE[REG_ADDR_W-1:CH_BLOCK_SHIFT];
  localparam GLOBAL_FIX_W = 5;
  localparam FIX_SUM_W = 8;
  localparam UNIT_W = PART_BASE_W + 2;
  localparam UNIT_PAD_W = UNIT_W - PART_BASE_W;
  localparam TOTAL_UNITS_INT = TOTAL_WORDS / PART_UNIT_WORDS;
  localparam [UNIT_W-1:0] TOTAL_UNITS = TOTAL_UNITS_INT[UNIT_W-1:0];
  localparam MAX_SIZE_CODE = (TOTAL_UNITS >= 32) ? 5 : (TOTAL_UNITS >= 16) ? 4 : 3;

  // Field widths and limits
  localparam DEAD_BLOCK_SEL = 2'b01;
  localparam K_FIELD_W = 3;
  localparam THRESH_W = 4;
  localparam NOVELTY_W = 4;
  localparam TRIG_W = 13;
  localparam HALF_W = 16;
  localparam PERIOD_W = 8;
  localparam [FRAME_TILES_W-1:0] FRAME_TILES_MAX = 7'd64;
  localparam [BAND_CNT_W-1:0] BANDS_MAX = 4'd8;
  localparam [K_FIELD_W-1:0] K_MAX = 3'd4;
  localparam [THRESH_W-1:0] THRESH_MAX = 4'd9;
  localparam [SAT_COUNT_W-1:0] SATLIM_MAX = 9'd256;
  localparam [NOVELTY_W-1:0] NOVELTY_MAX = 4'd8;
  localparam [TRIG_W-1:0] TRIG_MAX = 13'd4096;
  localparam [TOKEN_CFG_W-1:0] TOKEN_DEPTH_MIN = 16'd104;
  localparam [PERIOD_W-1:0] PERIOD_REFUSED = 8'd1;
  localparam [OFFSET_W-1:0] ENC_LAST_OFFSET = REG_ENC_ERRORS;

  // Global TMR registers
  localparam NUM_GLOBAL_TMR = 5;
  localparam FIX_SLOT_NEXT = 0;
  localparam FIX_SLOT_TABLE = 1;
  localparam FIX_SCRUB_CTRL = 2;
  localparam FIX_ERR_ENABLE = 3;
  localparam FIX_EVT_ENABLE = 4;
  localparam SCRUB_CTRL_W = 17;
  localparam [SCRUB_CTRL_W-1:0] SCRUB_CTRL_RESET = {1'b1, SCRUB_INTERVAL_RESET};

  // Slot table rules
  localparam SLOT_SPACING_MIN = 3;
  localparam CHANNEL_GAP_MAX = 6;
  localparam SLOT_COUNT_W = 5;
  localparam [SLOT_COUNT_W-1:0] HOST_SLOTS_MAX = 5'd2;

  // Global counters
  localparam NUM_COUNTERS = 7;
  localparam INC_W = FIX_SUM_W;
  localparam CNT_SCRUB_CORR = 0;
  localparam CNT_SCRUB_UNC = 1;
  localparam CNT_SCRUB_PASSES = 2;
  localparam CNT_TMR_FIXES = 3;
  localparam CNT_HOST_CORR = 4;
  localparam CNT_HOST_UNC = 5;
  localparam CNT_AXI_ERRORS = 6;

  // Build identification
  localparam [15:0] BUILD_MAX_WIDTH = MAX_WIDTH_PIX;
  localparam [3:0] BUILD_DEPTH_LOG2 = BANK_ADDR_W;
  localparam [2:0] BUILD_CHANNELS = NUM_CHANNELS[2:0];
  localparam [REG_DATA_W-1:0] BUILD_VALUE = {
    BUILD_MAX_WIDTH, 4'd0, BUILD_DEPTH_LOG2, 5'd0, BUILD_CHANNELS
  };

  // Initial clear finished
  reg hst_init_done_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_init_done_r <= 1'b0;
    end else begin
      hst_init_done_r <= scb_init_done;
    end
  end

  assign hst_init_done = hst_init_done_r;

  // Partition checks on the stored fields
  wire [       NC-1:0] hst_part_bad;
  wire [    NC*NC-1:0] hst_overlap;
  wire [NC*UNIT_W-1:0] hst_part_end;

  genvar ch;
  genvar other;
  generate
    for (ch = 0; ch < NC; ch = ch + 1) begin : g_part
      wire [PART_BASE_W-1:0] hst_base = cfg_part_base[ch*PART_BASE_W+:PART_BASE_W];
      wire [PART_SIZE_W-1:0] hst_size = cfg_part_size[ch*PART_SIZE_W+:PART_SIZE_W];
      wire [     UNIT_W-1:0] hst_units = {{(UNIT_W - 1) {1'b0}}, 1'b1} << hst_size;
      wire [     UNIT_W-1:0] hst_mask = hst_units - 1'b1;
      wire                   hst_misaligned = |({{UNIT_PAD_W{1'b0}}, hst_base} & hst_mask);
      wire                   hst_past = hst_part_end[ch*UNIT_W+:UNIT_W] > TOTAL_UNITS;

      assign hst_part_end[ch*UNIT_W+:UNIT_W] = {{UNIT_PAD_W{1'b0}}, hst_base} + hst_units;
      assign hst_part_bad[ch] = hst_misaligned | hst_past;

      for (other = 0; other < NC; other = other + 1) begin : g_pair
        if (other == ch) begin : g_self
          assign hst_overlap[ch*NC+other] = 1'b0;
        end else begin : g_other
          wire [UNIT_W-1:0] hst_own_start = {
            {UNIT_PAD_W{1'b0}}, cfg_part_base[ch*PART_BASE_W+:PART_BASE_W]
          };
          wire [UNIT_W-1:0] hst_other_start = {
            {UNIT_PAD_W{1'b0}}, cfg_part_base[other*PART_BASE_W+:PART_BASE_W]
          };
          wire hst_below = hst_own_start < hst_part_end[other*UNIT_W+:UNIT_W];
          wire hst_above = hst_other_start < hst_part_end[ch*UNIT_W+:UNIT_W];

          assign hst_overlap[ch*NC+other] = hst_below & hst_above;
        end
      end
    end
  endgenerate

  // Setup phase decode
  reg                   hst_pready_r;
  reg                   hst_pslverr_r;
  reg                   hst_sel_global_r;
  reg  [        NC-1:0] hst_sel_ch_r;
  reg  [        NC-1:0] hst_sel_enc_r;
  reg  [  OFFSET_W-1:0] hst_offset_r;
  reg  [REG_DATA_W-1:0] hst_prdata_r;

  wire                  hst_capture = apb_psel & ~hst_pready_r;
  wire                  hst_access = apb_psel & apb_penable & hst_pready_r;
  wire                  hst_aligned = (apb_paddr[1:0] == 2'b00);
  wire [   BLOCK_W-1:0] hst_block = apb_paddr[REG_ADDR_W-1:CH_BLOCK_SHIFT];
  wire [  OFFSET_W-1:0] hst_offset = apb_paddr[OFFSET_W-1:0];
  wire                  hst_sel_global = hst_aligned & (hst_block == {BLOCK_W{1'b0}});
  wire [        NC-1:0] hst_sel_ch;
  wire                  hst_sel_any_ch = |hst_sel_ch;
  wire [        NC-1:0] hst_sel_enc;
  wire                  hst_sel_any_enc = |hst_sel_enc;
  wire [REG_DATA_W-1:0] hst_ch_word;
  wire                  hst_ch_enabled;

  generate
    for (ch = 0; ch < NC; ch = ch + 1) begin : g_sel
      assign hst_sel_ch[ch]  = hst_aligned & (hst_block == CH_BLOCK_FIRST + ch);
      assign hst_sel_enc[ch] = hst_aligned & (hst_block == ENC_BLOCK_FIRST + ch);
    end
  endgenerate

  // One-hot channel muxes, channel and encoder blocks alike
  reg     [REG_DATA_W-1:0] hst_ch_word_or;
  reg                      hst_ch_enabled_or;
  integer                  sel;

  always @(*) begin
    hst_ch_word_or = {REG_DATA_W{1'b0}};
    hst_ch_enabled_or = 1'b0;
    for (sel = 0; sel < NC; sel = sel + 1) begin
      hst_ch_word_or = hst_ch_word_or |
          ({REG_DATA_W{hst_sel_ch[sel]}} & hst_ch_rd_data[sel*REG_DATA_W+:REG_DATA_W]) |
          ({REG_DATA_W{hst_sel_enc[sel]}} & hst_enc_rd_data[sel*REG_DATA_W+:REG_DATA_W]);
      hst_ch_enabled_or = hst_ch_enabled_or | (hst_sel_ch[sel] & cfg_enable[sel]);
    end
  end

  assign hst_ch_word = hst_ch_word_or;
  assign hst_ch_enabled = hst_ch_enabled_or;

  // Value range checks
  wire [FRAME_TILES_W-1:0] hst_wd_width = apb_pwdata[FRAME_WIDTH_LSB+:FRAME_TILES_W];
  wire [FRAME_TILES_W-1:0] hst_wd_height = apb_pwdata[FRAME_HEIGHT_LSB+:FRAME_TILES_W];
  wire [PART_SIZE_W-1:0] hst_wd_size = apb_pwdata[PART_SIZE_LSB+:PART_SIZE_W];
  wire [BAND_CNT_W-1:0] hst_wd_bands = apb_pwdata[HASH_BANDS_LSB+:BAND_CNT_W];
  wire [K_FIELD_W-1:0] hst_wd_k = apb_pwdata[HASH_K_LSB+:K_FIELD_W];
  wire [THRESH_W-1:0] hst_wd_thresh = apb_pwdata[LEARN_THRESH_LSB+:THRESH_W];
  wire [SAT_COUNT_W-1:0] hst_wd_satlim = apb_pwdata[LEARN_SATLIM_LSB+:SAT_COUNT_W];
  wire [NOVELTY_W-1:0] hst_wd_novelty = apb_pwdata[NOVELTY_W-1:0];
  wire [TRIG_W-1:0] hst_wd_trig_on = apb_pwdata[TRIG_ON_LSB+:TRIG_W];
  wire [TRIG_W-1:0] hst_wd_trig_off = apb_pwdata[TRIG_OFF_LSB+:TRIG_W];
  wire [TOKEN_CFG_W-1:0] hst_wd_depth = apb_pwdata[HALF_W-1:0];
  wire [SCRUB_INTERVAL_W-1:0] hst_wd_interval = apb_pwdata[SCRUB_INTERVAL_LSB+:HALF_W];
  wire [PERIOD_W-1:0] hst_wd_period = apb_pwdata[CTRL_PERIOD_LSB+:PERIOD_W];
  reg hst_ch_bad;
  reg hst_ch_locked;

  always @(*) begin
    hst_ch_bad = 1'b0;
    hst_ch_locked = 1'b0;
    if (hst_offset[7:6] == DEAD_BLOCK_SEL) begin
      hst_ch_locked = 1'b1;
    end else begin
      case (hst_offset)
        REG_CH_CTRL: begin
          hst_ch_bad = (hst_wd_period == PERIOD_REFUSED) |
              (apb_pwdata[CTRL_CLEAR_BIT] & apb_pwdata[CTRL_ENABLE_BIT]);
        end
        REG_CH_FRAME_SIZE: begin
          hst_ch_locked = 1'b1;
          hst_ch_bad = (hst_wd_width == 7'd0) | (hst_wd_width > FRAME_TILES_MAX) |
              (hst_wd_height == 7'd0) | (hst_wd_height > FRAME_TILES_MAX);
        end
        REG_CH_PARTITION: begin
          hst_ch_locked = 1'b1;
          hst_ch_bad = hst_wd_size > MAX_SIZE_CODE;
        end
        REG_CH_HASH_SEED, REG_CH_PIXEL, REG_CH_APID: begin
          hst_ch_locked = 1'b1;
        end
        REG_CH_HASH_CFG: begin
          hst_ch_locked = 1'b1;
          hst_ch_bad = (hst_wd_bands == 4'd0) | (hst_wd_bands > BANDS_MAX) | (hst_wd_k == 3'd0) |
              (hst_wd_k > K_MAX);
        end
        REG_CH_LEARN: hst_ch_bad = (hst_wd_thresh > THRESH_MAX) | (hst_wd_satlim > SATLIM_MAX);
        REG_CH_TRIG_LEVEL: hst_ch_bad = hst_wd_novelty > NOVELTY_MAX;
        REG_CH_TRIG_THRESH: hst_ch_bad = (hst_wd_trig_on > TRIG_MAX) | (hst_wd_trig_off > TRIG_MAX);
        REG_CH_TOKEN_DEPTH: hst_ch_bad = hst_wd_depth < TOKEN_DEPTH_MIN;
        default: hst_ch_bad = 1'b0;
      endcase
    end
  end

  // Encoder block: every register is locked, and a command takes one bit
  wire hst_enc_locked = hst_offset <= ENC_LAST_OFFSET;
  wire [1:0] hst_wd_cmd_count = {1'b0, apb_pwdata[WCMD_WRITE_BIT]} +
      {1'b0, apb_pwdata[WCMD_READ_BIT]} + {1'b0, apb_pwdata[WCMD_FILL_BIT]};
  wire hst_enc_bad = (hst_offset == REG_ENC_WEIGHT_CMD) & (hst_wd_cmd_count > 2'd1);

  // Slot table legality
  // A SLOT_TABLE1 write is checked here, in its setup phase, as the table it
  // makes with the stored low half. The arbiter's service bound needs the
  // channels' slots at most CHANNEL_GAP_MAX apart and every owner's slots at
  // least SLOT_SPACING_MIN apart, and the host share is bounded.
  wire [REG_DATA_W-1:0] hst_slot_next_q;
  wire [SLOT_TABLE_W-1:0] hst_slot_candidate = {apb_pwdata, hst_slot_next_q};
  wire [NUM_SLOTS-1:0] hst_slot_crowded;
  wire [NC*NUM_SLOTS-1:0] hst_channel_match;
  wire [NUM_SLOTS-1:0] hst_scrub_match;
  wire [NUM_SLOTS-1:0] hst_host_match;
  wire [NC-1:0] hst_channel_spread;

  genvar slot;
  genvar step;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
      wire [SLOT_OWNER_W-1:0] hst_owner = hst_slot_candidate[slot*SLOT_OWNER_W+:SLOT_OWNER_W];
      wire hst_requester = (hst_owner < NC) | (hst_owner == OWNER_SCRUB) | (hst_owner == OWNER_HOST);
      wire [SLOT_SPACING_MIN-1:1] hst_repeat;

      for (step = 1; step < SLOT_SPACING_MIN; step = step + 1) begin : g_step
        localparam AHEAD = (slot + step) % NUM_SLOTS;

        assign hst_repeat[step] = hst_owner == hst_slot_candidate[AHEAD*SLOT_OWNER_W+:SLOT_OWNER_W];
      end

      assign hst_slot_crowded[slot] = hst_requester & (|hst_repeat);
      assign hst_scrub_match[slot]  = hst_owner == OWNER_SCRUB;
      assign hst_host_match[slot]   = hst_owner == OWNER_HOST;

      for (ch = 0; ch < NC; ch = ch + 1) begin : g_channel
        assign hst_channel_match[ch*NUM_SLOTS+slot] = hst_owner == ch;
      end
    end

    // Every run of CHANNEL_GAP_MAX slots holds each channel
    for (ch = 0; ch < NC; ch = ch + 1) begin : g_spread
      wire [NUM_SLOTS-1:0] hst_covered;

      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_run
        wire [CHANNEL_GAP_MAX-1:0] hst_run;

        for (step = 0; step < CHANNEL_GAP_MAX; step = step + 1) begin : g_step
          localparam AT = (slot + step) % NUM_SLOTS;

          assign hst_run[step] = hst_channel_match[ch*NUM_SLOTS+AT];
        end

        assign hst_covered[slot] = |hst_run;
      end

      assign hst_channel_spread[ch] = &hst_covered;
    end
  endgenerate

  // Host slots
  reg     [SLOT_COUNT_W-1:0] hst_host_slots;
  integer                    count;

  always @(*) begin
    hst_host_slots = {SLOT_COUNT_W{1'b0}};
    for (count = 0; count < NUM_SLOTS; count = count + 1) begin
      hst_host_slots = hst_host_slots + {{(SLOT_COUNT_W - 1) {1'b0}}, hst_host_match[count]};
    end
  end

  wire hst_host_share_ok = (hst_host_slots != {SLOT_COUNT_W{1'b0}}) &
      (hst_host_slots <= HOST_SLOTS_MAX);
  wire hst_slot_legal = (&hst_channel_spread) & (|hst_scrub_match) & hst_host_share_ok &
      ~(|hst_slot_crowded);
  wire hst_global_bad = ((hst_offset == REG_SCRUB_CTRL) & (hst_wd_interval < SCRUB_INTERVAL_MIN)) |
      ((hst_offset == REG_SLOT_TABLE1) & ~hst_slot_legal);
  wire hst_ctrl_hit = hst_sel_any_ch & (hst_offset == REG_CH_CTRL);
  wire [REG_DATA_W-1:0] hst_global_word;

  // Lock state of the addressed channel. Weight busy locks only the encoder
  // block and the enable.
  wire [NC-1:0] hst_blocked = cfg_enable | hst_busy;
  reg hst_set_blocked;
  reg hst_set_busy;
  reg hst_set_weight_busy;
  reg hst_set_enc_blocked;
  reg hst_set_part_bad;
  reg hst_set_overlap;
  integer target;
  integer pair;

  always @(*) begin
    hst_set_blocked     = 1'b0;
    hst_set_busy        = 1'b0;
    hst_set_weight_busy = 1'b0;
    hst_set_enc_blocked = 1'b0;
    hst_set_part_bad    = 1'b0;
    hst_set_overlap     = 1'b0;
    for (target = 0; target < NC; target = target + 1) begin
      if (hst_sel_ch[target]) begin
        hst_set_blocked     = hst_set_blocked | hst_blocked[target];
        hst_set_busy        = hst_set_busy | hst_busy[target];
        hst_set_weight_busy = hst_set_weight_busy | hst_weight_busy[target];
        hst_set_part_bad    = hst_set_part_bad | hst_part_bad[target];
        for (pair = 0; pair < NC; pair = pair + 1) begin
          hst_set_overlap = hst_set_overlap | (hst_overlap[target*NC+pair] & hst_blocked[pair]);
        end
      end
      if (hst_sel_enc[target]) begin
        hst_set_enc_blocked = hst_set_enc_blocked | hst_blocked[target] | hst_weight_busy[target];
      end
    end
  end

  // Refusal
  // ENABLE and CLEAR share the partition check, because a clear started on a
  // bad partition would wrap its rows or zero another channel's filter.
  wire hst_set_part_fault = hst_set_part_bad | hst_set_overlap;
  wire hst_enable_set = hst_ctrl_hit & apb_pwdata[CTRL_ENABLE_BIT] & ~hst_ch_enabled;
  wire hst_clear_set = hst_ctrl_hit & apb_pwdata[CTRL_CLEAR_BIT];
  wire hst_bad_value = (hst_sel_any_ch & hst_ch_bad) | (hst_sel_global & hst_global_bad) |
      (hst_sel_any_enc & hst_enc_bad);
  wire hst_refuse = hst_bad_value | (hst_sel_any_ch & hst_ch_locked & hst_set_blocked) |
      (hst_sel_any_enc & hst_enc_locked & hst_set_enc_blocked) |
      (hst_enable_set & (~hst_init_done_r | hst_set_busy | hst_set_weight_busy |
          hst_set_part_fault)) |
      (hst_clear_set & (hst_set_blocked | hst_set_part_fault));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_pready_r     <= 1'b0;
      hst_pslverr_r    <= 1'b0;
      hst_sel_global_r <= 1'b0;
      hst_sel_ch_r     <= {NC{1'b0}};
      hst_sel_enc_r    <= {NC{1'b0}};
      hst_offset_r     <= {OFFSET_W{1'b0}};
      hst_prdata_r     <= {REG_DATA_W{1'b0}};
    end else begin
      hst_pready_r  <= hst_capture;
      hst_pslverr_r <= hst_capture & apb_pwrite & hst_refuse;
      if (hst_capture) begin
        hst_sel_global_r <= hst_sel_global;
        hst_sel_ch_r <= hst_sel_ch;
        hst_sel_enc_r <= hst_sel_enc;
        hst_offset_r <= hst_offset;
        if (apb_pwrite) begin
          hst_prdata_r <= {REG_DATA_W{1'b0}};
        end else begin
          hst_prdata_r <= ({REG_DATA_W{hst_sel_global}} & hst_global_word) | hst_ch_word;
        end
      end
    end
  end

  // Access phase: the write lands at the edge that ends it
  wire hst_write = hst_access & apb_pwrite;
  wire hst_write_ok = hst_write & ~hst_pslverr_r;
  wire hst_config_error = hst_access & hst_pslverr_r;

  assign apb_pready = hst_pready_r;
  assign apb_pslverr = hst_pslverr_r;
  assign apb_prdata = hst_prdata_r;

  assign hst_ch_wr_en = {NC{hst_write_ok}} & hst_sel_ch_r;
  assign hst_enc_wr_en = {NC{hst_write_ok}} & hst_sel_enc_r;
  assign hst_wr_offset = hst_offset_r;
  assign hst_wr_data = apb_pwdata;
  assign hst_rd_offset = hst_offset;

  // Global registers
  wire hst_global_wr = hst_write_ok & hst_sel_global_r;
  wire [NUM_GLOBAL_TMR-1:0] hst_global_fix;
  wire [SCRUB_CTRL_W-1:0] hst_scrub_ctrl_q;
  wire [IRQ_ERR_W-1:0] hst_err_enable_q;
  wire [IRQ_EVT_W-1:0] hst_evt_enable_q;

  // Slot tables: the next low half, and the table in use
  mlg_tmr_reg #(
      .WIDTH      (REG_DATA_W),
      .RESET_VALUE(SLOT_TABLE_RESET[0+:REG_DATA_W])
  ) u_slot_next (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_global_wr & (hst_offset_r == REG_SLOT_TABLE0)),
      .tmr_wr_data(apb_pwdata),
      .tmr_q      (hst_slot_next_q),
      .tmr_fix    (hst_global_fix[FIX_SLOT_NEXT])
  );

  mlg_tmr_reg #(
      .WIDTH      (SLOT_TABLE_W),
      .RESET_VALUE(SLOT_TABLE_RESET)
  ) u_slot_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_global_wr & (hst_offset_r == REG_SLOT_TABLE1)),
      .tmr_wr_data({apb_pwdata, hst_slot_next_q}),
      .tmr_q      (cfg_slot_table),
      .tmr_fix    (hst_global_fix[FIX_SLOT_TABLE])
  );

  mlg_tmr_reg #(
      .WIDTH      (SCRUB_CTRL_W),
      .RESET_VALUE(SCRUB_CTRL_RESET)
  ) u_scrub_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_global_wr & (hst_offset_r == REG_SCRUB_CTRL)),
      .tmr_wr_data({apb_pwdata[SCRUB_EN_BIT], apb_pwdata[SCRUB_INTERVAL_LSB+:HALF_W]}),
      .tmr_q      (hst_scrub_ctrl_q),
      .tmr_fix    (hst_global_fix[FIX_SCRUB_CTRL])
  );

  mlg_tmr_reg #(
      .WIDTH      (IRQ_ERR_W),
      .RESET_VALUE({IRQ_ERR_W{1'b0}})
  ) u_err_enable (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_global_wr & (hst_offset_r == REG_IRQ_ERR_ENABLE)),
      .tmr_wr_data(apb_pwdata[IRQ_ERR_W-1:0]),
      .tmr_q      (hst_err_enable_q),
      .tmr_fix    (hst_global_fix[FIX_ERR_ENABLE])
  );

  mlg_tmr_reg #(
      .WIDTH      (IRQ_EVT_W),
      .RESET_VALUE({IRQ_EVT_W{1'b0}})
  ) u_evt_enable (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_global_wr & (hst_offset_r == REG_IRQ_EVT_ENABLE)),
      .tmr_wr_data(apb_pwdata[IRQ_EVT_W-1:0]),
      .tmr_q      (hst_evt_enable_q),
      .tmr_fix    (hst_global_fix[FIX_EVT_ENABLE])
  );

  assign cfg_scrub_interval = hst_scrub_ctrl_q[HALF_W-1:0];
  assign cfg_scrub_en = hst_scrub_ctrl_q[HALF_W];

  // TMR corrections: block counts, then the sum, then the counter
  localparam GLOBAL_FIX_BITS = NUM_GLOBAL_TMR + 3 * NC;

  wire    [GLOBAL_FIX_W-1:0] hst_global_fix_cnt;
  reg     [GLOBAL_FIX_W-1:0] hst_global_fix_cnt_r;
  reg     [   FIX_SUM_W-1:0] hst_fix_sum_r;
  reg     [   FIX_SUM_W-1:0] hst_fix_sum;
  integer                    fix;

  mlg_popcount #(
      .WIDTH  (GLOBAL_FIX_BITS),
      .COUNT_W(GLOBAL_FIX_W)
  ) u_global_fix_count (
      .pop_bits ({enc_tmr_fix, sco_tmr_fix, lrn_tmr_fix, hst_global_fix}),
      .pop_count(hst_global_fix_cnt)
  );

  always @(*) begin
    hst_fix_sum = {{(FIX_SUM_W - GLOBAL_FIX_W) {1'b0}}, hst_global_fix_cnt_r};
    for (fix = 0; fix < NC; fix = fix + 1) begin
      hst_fix_sum = hst_fix_sum +
          {{(FIX_SUM_W - CH_FIX_W) {1'b0}}, hst_ch_tmr_fix_cnt[fix*CH_FIX_W+:CH_FIX_W]} +
          {{(FIX_SUM_W - CH_FIX_W) {1'b0}}, hst_enc_tmr_fix_cnt[fix*CH_FIX_W+:CH_FIX_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_global_fix_cnt_r <= {GLOBAL_FIX_W{1'b0}};
      hst_fix_sum_r <= {FIX_SUM_W{1'b0}};
    end else begin
      hst_global_fix_cnt_r <= hst_global_fix_cnt;
      hst_fix_sum_r <= hst_fix_sum;
    end
  end

  // Error causes
  wire [IRQ_ERR_W-1:0] hst_err_set;
  reg  [IRQ_ERR_W-1:0] hst_err_status_r;
  reg  [IRQ_EVT_W-1:0] hst_evt_status_r;
  wire [IRQ_EVT_W-1:0] hst_evt_set;

  assign hst_err_set[ERR_MALFORMED] = |ing_err_valid;
  assign hst_err_set[ERR_OVERRUN] = |enc_overrun;
  assign hst_err_set[ERR_CORRECTED] = scb_corrected | hst_axi_corrected | (|lrn_lookup_corr_cnt) |
      (|lrn_insert_corr_cnt) | (|enc_wcorrected_evt);
  assign hst_err_set[ERR_UNCORRECTABLE] = scb_uncorrectable | hst_axi_uncorrectable |
      (|lrn_lookup_unc_cnt) | (|lrn_insert_unc_cnt);
  assign hst_err_set[ERR_TMR] = |hst_fix_sum_r;
  assign hst_err_set[ERR_WATCHDOG] = |hst_wdg_fire;
  assign hst_err_set[ERR_CONFIG] = hst_config_error;
  assign hst_err_set[ERR_AXI] = hst_axi_wr_error | hst_axi_rd_error;
  assign hst_err_set[ERR_DROP] = (|tlm_token_drop) | (|tlm_bp_drop);
  assign hst_err_set[ERR_ENCODER] = (|enc_wuncorr_evt) | (|enc_parity_evt);

  // Event causes, unused channel positions stay zero
  generate
    for (ch = 0; ch < MAX_CHANNELS; ch = ch + 1) begin : g_evt
      if (ch < NC) begin : g_present
        assign hst_evt_set[EVT_TRIGGER_LSB+ch]  = sco_trigger_rise[ch];
        assign hst_evt_set[EVT_DEGRADED_LSB+ch] = scb_degraded_set[ch];
      end else begin : g_absent
        assign hst_evt_set[EVT_TRIGGER_LSB+ch]  = 1'b0;
        assign hst_evt_set[EVT_DEGRADED_LSB+ch] = 1'b0;
      end
    end
  endgenerate

  // Sticky status, a new cause wins over a clear in the same cycle
  wire hst_err_clear_wr = hst_global_wr & (hst_offset_r == REG_IRQ_ERR_STATUS);
  wire hst_evt_clear_wr = hst_global_wr & (hst_offset_r == REG_IRQ_EVT_STATUS);
  wire [IRQ_ERR_W-1:0] hst_err_clear = {IRQ_ERR_W{hst_err_clear_wr}} & apb_pwdata[IRQ_ERR_W-1:0];
  wire [IRQ_EVT_W-1:0] hst_evt_clear = {IRQ_EVT_W{hst_evt_clear_wr}} & apb_pwdata[IRQ_EVT_W-1:0];
  reg hst_irq_error_r;
  reg hst_irq_event_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_err_status_r <= {IRQ_ERR_W{1'b0}};
      hst_evt_status_r <= {IRQ_EVT_W{1'b0}};
      hst_irq_error_r  <= 1'b0;
      hst_irq_event_r  <= 1'b0;
    end else begin
      hst_err_status_r <= (hst_err_status_r & ~hst_err_clear) | hst_err_set;
      hst_evt_status_r <= (hst_evt_status_r & ~hst_evt_clear) | hst_evt_set;
      hst_irq_error_r  <= |(hst_err_status_r & hst_err_enable_q);
      hst_irq_event_r  <= |(hst_evt_status_r & hst_evt_enable_q);
    end
  end

  assign irq_error = hst_irq_error_r;
  assign irq_event = hst_irq_event_r;

  // Global counters
  wire [NUM_COUNTERS*INC_W-1:0] hst_cnt_inc;
  wire [NUM_COUNTERS*CNT_W-1:0] hst_cnt_q;

  assign hst_cnt_inc[CNT_SCRUB_CORR*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, scb_corrected};
  assign hst_cnt_inc[CNT_SCRUB_UNC*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, scb_uncorrectable};
  assign hst_cnt_inc[CNT_SCRUB_PASSES*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, scb_pass_done};
  assign hst_cnt_inc[CNT_TMR_FIXES*INC_W+:INC_W] = hst_fix_sum_r;
  assign hst_cnt_inc[CNT_HOST_CORR*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, hst_axi_corrected};
  assign hst_cnt_inc[CNT_HOST_UNC*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, hst_axi_uncorrectable};
  assign hst_cnt_inc[CNT_AXI_ERRORS*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, hst_axi_wr_error} +
      {{(INC_W - 1) {1'b0}}, hst_axi_rd_error};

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

  // Global read mux
  reg [  REG_DATA_W-1:0] hst_global_mux;
  reg [MAX_CHANNELS-1:0] hst_enabled_all;
  reg [MAX_CHANNELS-1:0] hst_busy_all;

  always @(*) begin
    hst_enabled_all = {MAX_CHANNELS{1'b0}};
    hst_busy_all = {MAX_CHANNELS{1'b0}};
    hst_enabled_all[NC-1:0] = cfg_enable;
    hst_busy_all[NC-1:0] = hst_busy;
  end

  always @(*) begin
    hst_global_mux = {REG_DATA_W{1'b0}};
    case (hst_offset)
      REG_ID: hst_global_mux = ID_VALUE;
      REG_BUILD: hst_global_mux = BUILD_VALUE;
      REG_STATUS: begin
        hst_global_mux[STATUS_INIT_DONE_BIT] = hst_init_done_r;
        hst_global_mux[STATUS_ENABLED_LSB+:MAX_CHANNELS] = hst_enabled_all;
        hst_global_mux[STATUS_BUSY_LSB+:MAX_CHANNELS] = hst_busy_all;
      end
      REG_SLOT_TABLE0: hst_global_mux = hst_slot_next_q;
      REG_SLOT_TABLE1: hst_global_mux = cfg_slot_table[REG_DATA_W+:REG_DATA_W];
      REG_SCRUB_CTRL: hst_global_mux[SCRUB_CTRL_W-1:0] = hst_scrub_ctrl_q;
      REG_IRQ_ERR_STATUS: hst_global_mux[IRQ_ERR_W-1:0] = hst_err_status_r;
      REG_IRQ_ERR_ENABLE: hst_global_mux[IRQ_ERR_W-1:0] = hst_err_enable_q;
      REG_IRQ_EVT_STATUS: hst_global_mux[IRQ_EVT_W-1:0] = hst_evt_status_r;
      REG_IRQ_EVT_ENABLE: hst_global_mux[IRQ_EVT_W-1:0] = hst_evt_enable_q;
      REG_SCRUB_ECC:
      hst_global_mux = {
        hst_cnt_q[CNT_SCRUB_UNC*CNT_W+:CNT_W], hst_cnt_q[CNT_SCRUB_CORR*CNT_W+:CNT_W]
      };
      REG_SCRUB_PASSES: hst_global_mux[CNT_W-1:0] = hst_cnt_q[CNT_SCRUB_PASSES*CNT_W+:CNT_W];
      REG_TMR_FIXES: hst_global_mux[CNT_W-1:0] = hst_cnt_q[CNT_TMR_FIXES*CNT_W+:CNT_W];
      REG_HOST_ECC:
      hst_global_mux = {
        hst_cnt_q[CNT_HOST_UNC*CNT_W+:CNT_W], hst_cnt_q[CNT_HOST_CORR*CNT_W+:CNT_W]
      };
      REG_AXI_ERRORS: hst_global_mux[CNT_W-1:0] = hst_cnt_q[CNT_AXI_ERRORS*CNT_W+:CNT_W];
      default: hst_global_mux = {REG_DATA_W{1'b0}};
    endcase
  end

  assign hst_global_word = hst_global_mux;

endmodule
