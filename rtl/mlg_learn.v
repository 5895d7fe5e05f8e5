// Learning control of one channel, one tile at a time. A tile's band lookups
// go to the active half, band b to bank b, all in the same cycle; when every
// band is back we score the tile, hand the result to the scorer and queue the
// insert read-modify-writes (active word of each missing band, then the shadow
// word of each band). The next item is taken only after every insert has been
// granted, so by the banks' grant ordering each tile sees all earlier inserts.
module mlg_learn #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_bands,
    cfg_kcode,
    cfg_part_base,
    cfg_part_size,
    cfg_width_tiles,
    cfg_height_tiles,
    hsh_out_valid,
    hsh_out_ready,
    hsh_out_kind,
    hsh_out_idx,
    hsh_out_pos,
    hsh_out_bright,
    hsh_out_satcnt,
    hsh_out_col,
    hsh_out_row,
    hsh_out_cfg,
    hsh_out_flags,
    hsh_out_invalid,
    hsh_out_stamp,
    lrn_req_valid,
    lrn_req_ready,
    lrn_req_rmw,
    lrn_req_row,
    lrn_req_pos,
    lrn_req_kcode,
    mem_rsp_valid,
    mem_rsp_data,
    mem_rsp_corrected,
    mem_rsp_uncorrectable,
    mem_ch_busy,
    lrn_clear_start,
    lrn_clear_half,
    scb_clear_busy,
    lrn_out_valid,
    lrn_out_ready,
    lrn_out_kind,
    lrn_out_score,
    lrn_out_invalid,
    lrn_out_bright,
    lrn_out_col,
    lrn_out_row,
    lrn_out_cfg,
    lrn_out_flags,
    lrn_out_stamp,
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
    lrn_tmr_fix
);

  `include "mlg_params.vh"

  localparam TIME_W = 16;
  localparam SATLIM_W = FCFG_NOVELTY_LSB - FCFG_SATLIM_LSB;
  localparam LTHRESH_W = FCFG_SATLIM_LSB - FCFG_LTHRESH_LSB;
  localparam PEND_W = 2;
  localparam PART_ROW_SHIFT = 7;
  localparam ROW_CALC_W = PART_BASE_W + PART_ROW_SHIFT;
  localparam [ROW_CALC_W-1:0] HALF_ROWS_MIN = PART_UNIT_WORDS / 2 / NUM_BANKS;

  // Tile path states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_GATE = 3'd1;
  localparam [STATE_W-1:0] ST_LOOKUP = 3'd2;
  localparam [STATE_W-1:0] ST_INSERT = 3'd3;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd4;

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire cfg_enable;
  input wire [BAND_CNT_W-1:0] cfg_bands;
  input wire [K_CODE_W-1:0] cfg_kcode;
  input wire [PART_BASE_W-1:0] cfg_part_base;
  input wire [PART_SIZE_W-1:0] cfg_part_size;
  input wire [FRAME_TILES_W-1:0] cfg_width_tiles;
  input wire [FRAME_TILES_W-1:0] cfg_height_tiles;

  // Hashed tiles
  input wire hsh_out_valid;
  output wire hsh_out_ready;
  input wire [KIND_W-1:0] hsh_out_kind;
  input wire [MAX_BANDS*HASH_IDX_W-1:0] hsh_out_idx;
  input wire [MAX_BANDS*POS_VEC_W-1:0] hsh_out_pos;
  input wire [BRIGHT_W-1:0] hsh_out_bright;
  input wire [SAT_COUNT_W-1:0] hsh_out_satcnt;
  input wire [TILE_COORD_W-1:0] hsh_out_col;
  input wire [TILE_COORD_W-1:0] hsh_out_row;
  input wire [FCFG_W-1:0] hsh_out_cfg;
  input wire [FFLAG_W-1:0] hsh_out_flags;
  input wire hsh_out_invalid;
  input wire [TIME_W-1:0] hsh_out_stamp;

  // Memory requests, one port per bank
  output wire [NUM_BANKS-1:0] lrn_req_valid;
  input wire [NUM_BANKS-1:0] lrn_req_ready;
  output wire [NUM_BANKS-1:0] lrn_req_rmw;
  output wire [NUM_BANKS*BANK_ADDR_W-1:0] lrn_req_row;
  output wire [NUM_BANKS*POS_VEC_W-1:0] lrn_req_pos;
  output wire [NUM_BANKS*K_CODE_W-1:0] lrn_req_kcode;
  input wire [NUM_BANKS-1:0] mem_rsp_valid;
  input wire [NUM_BANKS*DATA_W-1:0] mem_rsp_data;
  input wire [NUM_BANKS-1:0] mem_rsp_corrected;
  input wire [NUM_BANKS-1:0] mem_rsp_uncorrectable;
  input wire mem_ch_busy;

  // Clear engine
  output wire lrn_clear_start;
  output wire lrn_clear_half;
  input wire scb_clear_busy;

  // Scored tiles and markers
  output reg lrn_out_valid;
  input wire lrn_out_ready;
  output reg [KIND_W-1:0] lrn_out_kind;
  output reg [SCORE_W-1:0] lrn_out_score;
  output reg lrn_out_invalid;
  output reg [BRIGHT_W-1:0] lrn_out_bright;
  output reg [TILE_COORD_W-1:0] lrn_out_col;
  output reg [TILE_COORD_W-1:0] lrn_out_row;
  output reg [FCFG_W-1:0] lrn_out_cfg;
  output reg [FFLAG_W-1:0] lrn_out_flags;
  output reg [TIME_W-1:0] lrn_out_stamp;

  // Status and events
  output wire lrn_active_half;
  output wire lrn_shadow_on;
  output wire lrn_busy;
  output reg lrn_insert;
  output reg [BAND_CNT_W-1:0] lrn_lookup_corr_cnt;
  output reg [BAND_CNT_W-1:0] lrn_lookup_unc_cnt;
  output reg [BAND_CNT_W-1:0] lrn_insert_corr_cnt;
  output reg [BAND_CNT_W-1:0] lrn_insert_unc_cnt;
  output wire lrn_swap;
  output wire lrn_swap_deferred;
  output wire lrn_swap_pending;
  output wire lrn_tmr_fix;

  // Tile path state
  reg [STATE_W-1:0] lrn_state_r;
  wire lrn_accept;
  wire lrn_age_hold;
  wire lrn_swap_wait;
  wire lrn_clear_wait;
  wire lrn_landed;

  // Item held from acceptance to its last insert grant
  reg [KIND_W-1:0] lrn_kind_s1;
  reg [MAX_BANDS*HASH_IDX_W-1:0] lrn_idx_s1;
  reg [MAX_BANDS*POS_VEC_W-1:0] lrn_pos_s1;
  reg [BRIGHT_W-1:0] lrn_bright_s1;
  reg lrn_sat_ok_s1;
  reg [TILE_COORD_W-1:0] lrn_col_s1;
  reg [TILE_COORD_W-1:0] lrn_row_s1;
  reg [FCFG_W-1:0] lrn_cfg_s1;
  reg [FFLAG_W-1:0] lrn_flags_s1;
  reg lrn_enc_invalid_s1;
  reg [TIME_W-1:0] lrn_stamp_s1;

  // Lookup results per band
  reg [NUM_BANKS-1:0] lrn_look_wait_r;
  reg [NUM_BANKS-1:0] lrn_present_s2;
  reg [NUM_BANKS-1:0] lrn_unc_s2;

  // Requests per bank
  reg [NUM_BANKS-1:0] lrn_req_valid_r;
  reg [NUM_BANKS-1:0] lrn_req_rmw_r;
  reg [NUM_BANKS*BANK_ADDR_W-1:0] lrn_req_row_r;
  reg [NUM_BANKS-1:0] lrn_shadow_need_r;
  wire [NUM_BANKS-1:0] lrn_grant;

  // Granted accesses awaiting their response
  reg [NUM_BANKS*PEND_W-1:0] lrn_pend_cnt_r;
  reg [NUM_BANKS*PEND_W-1:0] lrn_ins_cnt_r;
  reg [NUM_BANKS-1:0] lrn_rsp_insert;
  wire [NUM_BANKS-1:0] lrn_rsp_lookup_valid;
  wire [NUM_BANKS-1:0] lrn_rsp_insert_valid;
  reg lrn_pend_any;

  // Band addressing
  reg [NUM_BANKS-1:0] lrn_band_en;
  wire [ROW_CALC_W-1:0] lrn_part_row;
  wire [ROW_CALC_W-1:0] lrn_half_rows;
  wire [ROW_CALC_W-1:0] lrn_active_base;
  wire [ROW_CALC_W-1:0] lrn_shadow_base;
  wire [NUM_BANKS-1:0] lrn_use_shadow;
  reg [NUM_BANKS*BANK_ADDR_W-1:0] lrn_band_row;
  reg [NUM_BANKS-1:0] lrn_rsp_present;

  // Decision
  wire lrn_look_done;
  wire [NUM_BANKS-1:0] lrn_present_used;
  reg [BAND_CNT_W-1:0] lrn_present_cnt;
  wire [BAND_CNT_W-1:0] lrn_score_full;
  wire lrn_invalid;
  wire lrn_learn_on;
  wire [LTHRESH_W-1:0] lrn_lthresh;
  wire lrn_do_insert;

  // Response counts
  reg [BAND_CNT_W-1:0] lrn_look_corr_sum;
  reg [BAND_CNT_W-1:0] lrn_look_unc_sum;
  reg [BAND_CNT_W-1:0] lrn_ins_corr_sum;
  reg [BAND_CNT_W-1:0] lrn_ins_unc_sum;

  integer b;
  integer m;

  // Item acceptance
  assign hsh_out_ready = ~cfg_enable | ((lrn_state_r == ST_IDLE) & ~lrn_out_valid);
  assign lrn_accept = hsh_out_valid & hsh_out_ready & cfg_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_kind_s1        <= KIND_TILE;
      lrn_idx_s1         <= {(MAX_BANDS * HASH_IDX_W) {1'b0}};
      lrn_pos_s1         <= {(MAX_BANDS * POS_VEC_W) {1'b0}};
      lrn_bright_s1      <= {BRIGHT_W{1'b0}};
      lrn_sat_ok_s1      <= 1'b0;
      lrn_col_s1         <= {TILE_COORD_W{1'b0}};
      lrn_row_s1         <= {TILE_COORD_W{1'b0}};
      lrn_cfg_s1         <= {FCFG_W{1'b0}};
      lrn_flags_s1       <= {FFLAG_W{1'b0}};
      lrn_enc_invalid_s1 <= 1'b0;
      lrn_stamp_s1       <= {TIME_W{1'b0}};
    end else if (lrn_accept) begin
      lrn_kind_s1        <= hsh_out_kind;
      lrn_idx_s1         <= hsh_out_idx;
      lrn_pos_s1         <= hsh_out_pos;
      lrn_bright_s1      <= hsh_out_bright;
      lrn_sat_ok_s1      <= (hsh_out_satcnt < hsh_out_cfg[FCFG_SATLIM_LSB+:SATLIM_W]);
      lrn_col_s1         <= hsh_out_col;
      lrn_row_s1         <= hsh_out_row;
      lrn_cfg_s1         <= hsh_out_cfg;
      lrn_flags_s1       <= hsh_out_flags;
      lrn_enc_invalid_s1 <= hsh_out_invalid;
      lrn_stamp_s1       <= hsh_out_stamp;
    end
  end

  // Frame boundary control
  mlg_learn_aging #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_aging (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_part_size    (cfg_part_size),
      .cfg_width_tiles  (cfg_width_tiles),
      .cfg_height_tiles (cfg_height_tiles),
      .lrn_accept       (lrn_accept),
      .lrn_accept_kind  (hsh_out_kind),
      .lrn_accept_cfg   (hsh_out_cfg),
      .lrn_landed       (lrn_landed),
      .scb_clear_busy   (scb_clear_busy),
      .lrn_clear_start  (lrn_clear_start),
      .lrn_clear_half   (lrn_clear_half),
      .lrn_active_half  (lrn_active_half),
      .lrn_shadow_on    (lrn_shadow_on),
      .lrn_swap_wait    (lrn_swap_wait),
      .lrn_clear_wait   (lrn_clear_wait),
      .lrn_swap         (lrn_swap),
      .lrn_swap_deferred(lrn_swap_deferred),
      .lrn_swap_pending (lrn_swap_pending),
      .lrn_age_fix      (lrn_tmr_fix)
  );

  assign lrn_age_hold = lrn_swap_wait | lrn_clear_wait;
  assign lrn_landed   = ~lrn_pend_any & ~mem_ch_busy;

  // Bands in use, registered because the band count only changes while disabled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_band_en <= {NUM_BANKS{1'b0}};
    end else begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        lrn_band_en[b] <= (b < cfg_bands);
      end
    end
  end

  // Band rows in the active and shadow halves
  assign lrn_part_row = {cfg_part_base, {PART_ROW_SHIFT{1'b0}}};
  assign lrn_half_rows = HALF_ROWS_MIN << cfg_part_size;
  assign lrn_active_base = lrn_part_row + (lrn_active_half ? lrn_half_rows : {ROW_CALC_W{1'b0}});
  assign lrn_shadow_base = lrn_part_row + (lrn_active_half ? {ROW_CALC_W{1'b0}} : lrn_half_rows);

  // Lookups and missing bands use the active half, later inserts the shadow
  assign lrn_use_shadow = (lrn_state_r == ST_INSERT) ? {NUM_BANKS{1'b1}} :
      ((lrn_state_r == ST_LOOKUP) ? lrn_present_s2 : {NUM_BANKS{1'b0}});

  always @(*) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      lrn_band_row[b*BANK_ADDR_W+:BANK_ADDR_W] =
          lrn_calc_row(lrn_use_shadow[b] ? lrn_shadow_base : lrn_active_base,
                       lrn_idx_s1[b*HASH_IDX_W+:HASH_IDX_W]);
    end
  end

  function [BANK_ADDR_W-1:0] lrn_calc_row;
    input [ROW_CALC_W-1:0] base;
    input [HASH_IDX_W-1:0] idx;
    reg [ROW_CALC_W-1:0] sum;
    begin
      sum = base + {{(ROW_CALC_W - HASH_IDX_W) {1'b0}}, idx};
      lrn_calc_row = sum[BANK_ADDR_W-1:0];
    end
  endfunction

  // Presence of the k bits in a returned word
  always @(*) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      lrn_rsp_present[b] = 1'b1;
      for (m = 0; m < MAX_K; m = m + 1) begin
        if (m <= cfg_kcode) begin
          lrn_rsp_present[b] = lrn_rsp_present[b] & lrn_word_bit(
              mem_rsp_data[b*DATA_W+:DATA_W], lrn_pos_s1[b*POS_VEC_W+m*BITPOS_W+:BITPOS_W]);
        end
      end
    end
  end

  function lrn_word_bit;
    input [DATA_W-1:0] word;
    input [BITPOS_W-1:0] pos;
    begin
      lrn_word_bit = word[pos];
    end
  endfunction

  // Response kind by grant order: earlier inserts answer first
  always @(*) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      lrn_rsp_insert[b] = (lrn_ins_cnt_r[b*PEND_W+:PEND_W] != {PEND_W{1'b0}});
    end
  end

  assign lrn_rsp_lookup_valid = mem_rsp_valid & ~lrn_rsp_insert;
  assign lrn_rsp_insert_valid = mem_rsp_valid & lrn_rsp_insert;
  assign lrn_grant = lrn_req_valid_r & lrn_req_ready;

  always @(*) begin
    lrn_pend_any = 1'b0;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      lrn_pend_any = lrn_pend_any | (lrn_pend_cnt_r[b*PEND_W+:PEND_W] != {PEND_W{1'b0}});
    end
  end

  // Outstanding counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_pend_cnt_r <= {(NUM_BANKS * PEND_W) {1'b0}};
      lrn_ins_cnt_r  <= {(NUM_BANKS * PEND_W) {1'b0}};
    end else begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        lrn_pend_cnt_r[b*PEND_W+:PEND_W] <= lrn_pend_cnt_r[b*PEND_W+:PEND_W] +
            {{(PEND_W - 1) {1'b0}}, lrn_grant[b]} - {{(PEND_W - 1) {1'b0}}, mem_rsp_valid[b]};
        lrn_ins_cnt_r[b*PEND_W+:PEND_W] <= lrn_ins_cnt_r[b*PEND_W+:PEND_W] +
            {{(PEND_W - 1) {1'b0}}, lrn_grant[b] & lrn_req_rmw_r[b]} -
            {{(PEND_W - 1) {1'b0}}, lrn_rsp_insert_valid[b]};
      end
    end
  end

  // Lookup capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_present_s2 <= {NUM_BANKS{1'b0}};
      lrn_unc_s2     <= {NUM_BANKS{1'b0}};
    end else begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if (lrn_rsp_lookup_valid[b] & lrn_look_wait_r[b]) begin
          lrn_present_s2[b] <= lrn_rsp_present[b];
          lrn_unc_s2[b]     <= mem_rsp_uncorrectable[b];
        end
      end
    end
  end

  // Score and insert decision
  assign lrn_look_done = (lrn_state_r == ST_LOOKUP) & (lrn_look_wait_r == {NUM_BANKS{1'b0}});
  assign lrn_present_used = lrn_present_s2 & lrn_band_en;

  always @(*) begin
    lrn_present_cnt = {BAND_CNT_W{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      lrn_present_cnt = lrn_present_cnt + {{(BAND_CNT_W - 1) {1'b0}}, lrn_present_used[b]};
    end
  end

  assign lrn_score_full = cfg_bands - lrn_present_cnt;
  assign lrn_invalid = lrn_enc_invalid_s1 | (|(lrn_unc_s2 & lrn_band_en));
  assign lrn_learn_on = lrn_cfg_s1[FCFG_LEARN];
  assign lrn_lthresh = lrn_cfg_s1[FCFG_LTHRESH_LSB+:LTHRESH_W];
  assign lrn_do_insert = lrn_learn_on & ~lrn_invalid & lrn_sat_ok_s1 &
      (lrn_score_full < lrn_lthresh);

  // Tile path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_state_r       <= ST_IDLE;
      lrn_req_valid_r   <= {NUM_BANKS{1'b0}};
      lrn_req_rmw_r     <= {NUM_BANKS{1'b0}};
      lrn_req_row_r     <= {(NUM_BANKS * BANK_ADDR_W) {1'b0}};
      lrn_shadow_need_r <= {NUM_BANKS{1'b0}};
      lrn_look_wait_r   <= {NUM_BANKS{1'b0}};
      lrn_insert        <= 1'b0;
    end else begin
      lrn_insert <= 1'b0;

      // Response arrivals
      lrn_look_wait_r <= lrn_look_wait_r & ~lrn_rsp_lookup_valid;

      // Granted requests leave the port
      lrn_req_valid_r <= lrn_req_valid_r & ~lrn_grant;

      if (!cfg_enable) begin
        // Disabled: drop what is not granted and wait for the rest to land
        lrn_req_valid_r   <= {NUM_BANKS{1'b0}};
        lrn_shadow_need_r <= {NUM_BANKS{1'b0}};
        lrn_look_wait_r   <= {NUM_BANKS{1'b0}};
        if (lrn_state_r == ST_DRAIN) begin
          if (lrn_landed && !lrn_swap_wait) begin
            lrn_state_r <= ST_IDLE;
          end
        end else if (lrn_state_r != ST_IDLE) begin
          lrn_state_r <= ST_DRAIN;
        end
      end else begin
        case (lrn_state_r)
          ST_IDLE: begin
            if (lrn_accept) begin
              lrn_state_r <= ST_GATE;
            end
          end

          ST_GATE: begin
            if (!lrn_age_hold) begin
              if (lrn_kind_s1 == KIND_TILE) begin
                lrn_req_valid_r <= lrn_band_en;
                lrn_req_rmw_r   <= {NUM_BANKS{1'b0}};
                lrn_req_row_r   <= lrn_band_row;
                lrn_look_wait_r <= lrn_band_en;
                lrn_state_r     <= ST_LOOKUP;
              end else begin
                lrn_state_r <= ST_IDLE;
              end
            end
          end

          ST_LOOKUP: begin
            if (lrn_look_done) begin
              lrn_insert <= lrn_do_insert;
              if (lrn_do_insert) begin
                lrn_req_valid_r   <= lrn_band_en & (~lrn_present_s2 | {NUM_BANKS{lrn_shadow_on}});
                lrn_req_rmw_r     <= {NUM_BANKS{1'b1}};
                lrn_req_row_r     <= lrn_band_row;
                lrn_shadow_need_r <= lrn_band_en & ~lrn_present_s2 & {NUM_BANKS{lrn_shadow_on}};
              end
              lrn_state_r <= ST_INSERT;
            end
          end

          ST_INSERT: begin
            // The shadow insert of a band follows its active insert on the same port
            for (b = 0; b < NUM_BANKS; b = b + 1) begin
              if (lrn_grant[b] & lrn_shadow_need_r[b]) begin
                lrn_req_valid_r[b] <= 1'b1;
                lrn_req_row_r[b*BANK_ADDR_W+:BANK_ADDR_W] <= lrn_band_row[b*BANK_ADDR_W+:BANK_ADDR_W];
                lrn_shadow_need_r[b] <= 1'b0;
              end
            end
            if (((lrn_req_valid_r & ~lrn_grant) == {NUM_BANKS{1'b0}}) &&
                (lrn_shadow_need_r == {NUM_BANKS{1'b0}})) begin
              lrn_state_r <= ST_IDLE;
            end
          end

          ST_DRAIN: begin
            if (lrn_landed && !lrn_swap_wait) begin
              lrn_state_r <= ST_IDLE;
            end
          end

          default: begin
            lrn_state_r <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // Result to the scorer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_out_valid   <= 1'b0;
      lrn_out_kind    <= KIND_TILE;
      lrn_out_score   <= {SCORE_W{1'b0}};
      lrn_out_invalid <= 1'b0;
      lrn_out_bright  <= {BRIGHT_W{1'b0}};
      lrn_out_col     <= {TILE_COORD_W{1'b0}};
      lrn_out_row     <= {TILE_COORD_W{1'b0}};
      lrn_out_cfg     <= {FCFG_W{1'b0}};
      lrn_out_flags   <= {FFLAG_W{1'b0}};
      lrn_out_stamp   <= {TIME_W{1'b0}};
    end else if (!cfg_enable) begin
      lrn_out_valid <= 1'b0;
    end else begin
      if (lrn_out_valid && lrn_out_ready) begin
        lrn_out_valid <= 1'b0;
      end
      if ((lrn_look_done) || ((lrn_state_r == ST_GATE) && !lrn_age_hold && (lrn_kind_s1 != KIND_TILE))) begin
        lrn_out_valid <= 1'b1;
        lrn_out_kind <= lrn_kind_s1;
        lrn_out_score <= (lrn_kind_s1 == KIND_TILE) ? lrn_score_full[SCORE_W-1:0] : {SCORE_W{1'b0}};
        lrn_out_invalid <= (lrn_kind_s1 == KIND_TILE) & lrn_invalid;
        lrn_out_bright <= lrn_bright_s1;
        lrn_out_col <= lrn_col_s1;
        lrn_out_row <= lrn_row_s1;
        lrn_out_cfg <= lrn_cfg_s1;
        lrn_out_flags <= lrn_flags_s1;
        lrn_out_stamp <= lrn_stamp_s1;
      end
    end
  end

  // Response counts per cycle
  always @(*) begin
    lrn_look_corr_sum = {BAND_CNT_W{1'b0}};
    lrn_look_unc_sum  = {BAND_CNT_W{1'b0}};
    lrn_ins_corr_sum  = {BAND_CNT_W{1'b0}};
    lrn_ins_unc_sum   = {BAND_CNT_W{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      lrn_look_corr_sum = lrn_look_corr_sum +
          {{(BAND_CNT_W - 1) {1'b0}}, lrn_rsp_lookup_valid[b] & mem_rsp_corrected[b]};
      lrn_look_unc_sum = lrn_look_unc_sum +
          {{(BAND_CNT_W - 1) {1'b0}}, lrn_rsp_lookup_valid[b] & mem_rsp_uncorrectable[b]};
      lrn_ins_corr_sum = lrn_ins_corr_sum +
          {{(BAND_CNT_W - 1) {1'b0}}, lrn_rsp_insert_valid[b] & mem_rsp_corrected[b]};
      lrn_ins_unc_sum = lrn_ins_unc_sum +
          {{(BAND_CNT_W - 1) {1'b0}}, lrn_rsp_insert_valid[b] & mem_rsp_uncorrectable[b]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_lookup_corr_cnt <= {BAND_CNT_W{1'b0}};
      lrn_lookup_unc_cnt  <= {BAND_CNT_W{1'b0}};
      lrn_insert_corr_cnt <= {BAND_CNT_W{1'b0}};
      lrn_insert_unc_cnt  <= {BAND_CNT_W{1'b0}};
    end else begin
      lrn_lookup_corr_cnt <= lrn_look_corr_sum;
      lrn_lookup_unc_cnt  <= lrn_look_unc_sum;
      lrn_insert_corr_cnt <= lrn_ins_corr_sum;
      lrn_insert_unc_cnt  <= lrn_ins_unc_sum;
    end
  end

  // Requests out
  assign lrn_req_valid = lrn_req_valid_r;
  assign lrn_req_rmw = lrn_req_rmw_r;
  assign lrn_req_row = lrn_req_row_r;
  assign lrn_req_pos = lrn_pos_s1;
  assign lrn_req_kcode = {NUM_BANKS{cfg_kcode}};

  assign lrn_busy = (lrn_state_r != ST_IDLE) | lrn_out_valid | lrn_pend_any | mem_ch_busy;

endmodule
