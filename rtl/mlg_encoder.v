// Tile feature encoder of one channel. The front end runs conv1 as the
// pixels arrive and writes each tile row's pooled maps into the accumulating
// half of a ping-pong pair, and a fixed delay after the row's last pixel the
// halves swap so that conv2 works through the row while the next one
// accumulates. Tiles leave paced, tile j of a row no earlier than 256 * j
// cycles after the row was ready. Each end or abort marker keeps the count of
// rows installed before it, so it leaves right after their last tiles.
module mlg_encoder #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_width_tiles,
    cfg_conv1_kernels,
    cfg_conv1_thresh,
    cfg_weight_seed,
    ing_pix_valid,
    ing_pix_data,
    ing_pix_sat,
    ing_pix_sof,
    ing_pix_eol,
    ing_pix_eof,
    ing_frame_cfg,
    ing_abort,
    ing_abort_flags,
    hst_wcmd_write,
    hst_wcmd_read,
    hst_wcmd_fill,
    hst_wrow,
    hst_wdata,
    enc_out_valid,
    enc_out_ready,
    enc_out_kind,
    enc_out_sig,
    enc_out_bright,
    enc_out_satcnt,
    enc_out_col,
    enc_out_row,
    enc_out_cfg,
    enc_out_flags,
    enc_out_invalid,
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
    enc_tmr_fix
);

  `include "mlg_params.vh"

  localparam SEED_W = 32;
  localparam LINE_W = 4;
  localparam [LINE_W-1:0] FIRST_LINE = 4'd0;
  localparam integer LAST_LINE_NUM = TILE_SIZE - 1;
  localparam [LINE_W-1:0] LAST_LINE = LAST_LINE_NUM[LINE_W-1:0];

  // Row ready delay
  localparam READY_CNT_W = 5;
  localparam [READY_CNT_W-1:0] READY_DELAY = ENC_FRONT_DELAY;
  localparam [READY_CNT_W-1:0] READY_LAST = 5'd1;

  // Pacing
  localparam TILE_PERIOD = 256;
  localparam DUE_PHASE_W = 8;
  localparam integer DUE_PHASE_LAST_NUM = TILE_PERIOD - 1;
  localparam [DUE_PHASE_W-1:0] DUE_PHASE_LAST = DUE_PHASE_LAST_NUM[DUE_PHASE_W-1:0];
  localparam [DUE_PHASE_W-1:0] DUE_PHASE_FIRST = 8'd1;
  localparam integer MAX_ROW_TILES_NUM = MAX_WIDTH_PIX / TILE_SIZE;
  localparam [FRAME_TILES_W-1:0] MAX_ROW_TILES = MAX_ROW_TILES_NUM[FRAME_TILES_W-1:0];

  // Row tags: rows installed, counted modulo 8. At most three rows are
  // between install and their last tile leaving, so equality is enough.
  localparam ROW_TAG_W = 3;

  // Queues
  localparam MARK_DEPTH = 4;
  localparam MARK_PTR_W = 2;
  localparam MARK_CNT_W = 3;
  localparam [MARK_CNT_W-1:0] MARK_FULL = MARK_DEPTH;
  localparam RES_DEPTH = 2;
  localparam RES_CNT_W = 2;
  localparam HELD_W = RES_CNT_W + 1;
  localparam [HELD_W-1:0] HELD_GO_MAX = 3'd1;

  // Frame states
  localparam STATE_W = 1;
  localparam [STATE_W-1:0] ST_IDLE = 1'b0;
  localparam [STATE_W-1:0] ST_FRAME = 1'b1;

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire cfg_enable;
  input wire [FRAME_TILES_W-1:0] cfg_width_tiles;
  input wire [CONV1_KERNELS_W-1:0] cfg_conv1_kernels;
  input wire [CONV1_THRESH_W-1:0] cfg_conv1_thresh;
  input wire [SEED_W-1:0] cfg_weight_seed;

  // Pixels from ingest
  input wire ing_pix_valid;
  input wire [PIX_W-1:0] ing_pix_data;
  input wire ing_pix_sat;
  input wire ing_pix_sof;
  input wire ing_pix_eol;
  input wire ing_pix_eof;
  input wire [FCFG_W-1:0] ing_frame_cfg;
  input wire ing_abort;
  input wire [FFLAG_W-1:0] ing_abort_flags;

  // Weight commands from the host
  input wire hst_wcmd_write;
  input wire hst_wcmd_read;
  input wire hst_wcmd_fill;
  input wire [WEIGHT_ROW_SEL_W-1:0] hst_wrow;
  input wire [WEIGHT_ROW_W-1:0] hst_wdata;

  // Tile stream
  output wire enc_out_valid;
  input wire enc_out_ready;
  output wire [KIND_W-1:0] enc_out_kind;
  output wire [SIG_W-1:0] enc_out_sig;
  output wire [BRIGHT_W-1:0] enc_out_bright;
  output wire [SAT_COUNT_W-1:0] enc_out_satcnt;
  output wire [TILE_COORD_W-1:0] enc_out_col;
  output wire [TILE_COORD_W-1:0] enc_out_row;
  output wire [FCFG_W-1:0] enc_out_cfg;
  output wire [FFLAG_W-1:0] enc_out_flags;
  output wire enc_out_invalid;

  // Status
  output wire enc_overrun;
  output wire enc_busy;

  // Weight memory results and events
  output wire enc_wread_done;
  output wire [WEIGHT_ROW_W-1:0] enc_wread_data;
  output wire enc_wread_error;
  output wire enc_weight_busy;
  output wire enc_weight_error;
  output wire enc_wcorrected_evt;
  output wire enc_wuncorr_evt;
  output wire enc_parity_evt;
  output wire enc_tmr_fix;

  // Frame tracking
  reg  [       STATE_W-1:0] enc_state_r;
  reg  [   PIX_COORD_W-1:0] enc_x_r;
  reg  [        LINE_W-1:0] enc_line_r;
  reg                       enc_record_r;
  reg  [        FCFG_W-1:0] enc_frame_cfg_r;
  reg                       enc_overrun_r;
  wire [  TILE_COORD_W-1:0] enc_trow_q;
  wire [  TILE_COORD_W-1:0] enc_trow_next;
  wire                      enc_trow_wr;
  wire                      enc_trow_fix;
  wire                      enc_acc_half;
  wire                      enc_half_wr;
  wire                      enc_half_fix;

  wire                      enc_in_frame;
  wire                      enc_start;
  wire                      enc_take;
  wire [   PIX_COORD_W-1:0] enc_x;
  wire [        LINE_W-1:0] enc_line;
  wire [  TILE_COORD_W-1:0] enc_trow;
  wire                      enc_row_done;
  wire                      enc_overrun_now;
  wire                      enc_install;
  wire                      enc_frame_done;
  wire                      enc_abort_mark;

  // Marker queue
  reg  [        KIND_W-1:0] enc_mark_kind_r   [0:MARK_DEPTH-1];
  reg  [       FFLAG_W-1:0] enc_mark_flags_r  [0:MARK_DEPTH-1];
  reg  [        FCFG_W-1:0] enc_mark_cfg_r    [0:MARK_DEPTH-1];
  reg  [     ROW_TAG_W-1:0] enc_mark_tag_r    [0:MARK_DEPTH-1];
  reg  [    MARK_PTR_W-1:0] enc_mark_wr_r;
  reg  [    MARK_PTR_W-1:0] enc_mark_rd_r;
  reg  [    MARK_CNT_W-1:0] enc_mark_cnt_r;

  wire                      enc_mark_push;
  wire                      enc_mark_store;
  wire                      enc_mark_pop;
  wire [     ROW_TAG_W-1:0] enc_mark_tag;
  reg  [        KIND_W-1:0] enc_mark_kind;
  reg  [       FFLAG_W-1:0] enc_mark_flags;

  // Row slot and pacing
  reg                       enc_slot_valid_r;
  reg                       enc_slot_ready_r;
  reg  [  TILE_COORD_W-1:0] enc_slot_row_r;
  reg  [ FRAME_TILES_W-1:0] enc_slot_tiles_r;
  reg  [        FCFG_W-1:0] enc_slot_cfg_r;
  reg  [     ROW_TAG_W-1:0] enc_slot_tag_r;
  reg  [   READY_CNT_W-1:0] enc_ready_cnt_r;
  reg  [     ROW_TAG_W-1:0] enc_rows_in_r;
  reg  [     ROW_TAG_W-1:0] enc_rows_out_r;
  reg  [     ROW_TAG_W-1:0] enc_paced_tag_r;
  reg  [ FRAME_TILES_W-1:0] enc_due_tiles_r;
  reg  [   DUE_PHASE_W-1:0] enc_due_phase_r;

  wire                      enc_row_ready;
  wire                      enc_slot_last;
  wire                      enc_slot_release;
  wire [        HELD_W-1:0] enc_tiles_held;
  wire                      enc_tile_go;

  // Front end and pooled maps
  wire                      fe_map_wr_valid;
  wire [  TILE_COORD_W-1:0] fe_map_wr_tile;
  wire [MAP_WORD_SEL_W-1:0] fe_map_wr_word;
  wire [    MAP_WORD_W-1:0] fe_map_wr_data;
  wire                      fe_busy;
  wire                      cv2_map_rd_req;
  wire [  TILE_COORD_W-1:0] cv2_map_rd_tile;
  wire [MAP_WORD_SEL_W-1:0] cv2_map_rd_word;
  wire                      map_rd_grant;
  wire                      map_rd_valid;
  wire [    MAP_WORD_W-1:0] map_rd_data;

  // Conv2 and weights
  wire                      cv2_tile_start;
  wire [  TILE_COORD_W-1:0] cv2_tile_col;
  wire                      cv2_busy;
  wire                      cv2_w_start;
  wire                      wt_row_valid;
  wire [  WEIGHT_ROW_W-1:0] wt_row_data;
  wire                      wt_row_bad;
  wire                      cv2_res_valid;
  wire [         SIG_W-1:0] cv2_res_sig;
  wire [      BRIGHT_W-1:0] cv2_res_bright;
  wire [   SAT_COUNT_W-1:0] cv2_res_satcnt;
  wire [  TILE_COORD_W-1:0] cv2_res_col;
  wire                      cv2_res_invalid;
  wire                      cv2_res_parity;
  wire                      cv2_tmr_fix;
  wire                      wt_tmr_fix;

  // Row of the tile in conv2
  reg  [  TILE_COORD_W-1:0] enc_work_row_r;
  reg  [        FCFG_W-1:0] enc_work_cfg_r;
  reg  [     ROW_TAG_W-1:0] enc_work_tag_r;
  reg                       enc_work_last_r;

  // Result queue
  reg  [         SIG_W-1:0] enc_res_sig_r     [ 0:RES_DEPTH-1];
  reg  [      BRIGHT_W-1:0] enc_res_bright_r  [ 0:RES_DEPTH-1];
  reg  [   SAT_COUNT_W-1:0] enc_res_satcnt_r  [ 0:RES_DEPTH-1];
  reg  [  TILE_COORD_W-1:0] enc_res_col_r     [ 0:RES_DEPTH-1];
  reg  [  TILE_COORD_W-1:0] enc_res_row_r     [ 0:RES_DEPTH-1];
  reg  [        FCFG_W-1:0] enc_res_cfg_r     [ 0:RES_DEPTH-1];
  reg  [     ROW_TAG_W-1:0] enc_res_tag_r     [ 0:RES_DEPTH-1];
  reg                       enc_res_last_r    [ 0:RES_DEPTH-1];
  reg                       enc_res_invalid_r [ 0:RES_DEPTH-1];
  reg                       enc_res_parity_r  [ 0:RES_DEPTH-1];
  reg                       enc_res_wr_r;
  reg                       enc_res_rd_r;
  reg  [     RES_CNT_W-1:0] enc_res_cnt_r;

  // Output register
  reg                       enc_out_full_r;
  reg  [        KIND_W-1:0] enc_out_kind_r;
  reg  [         SIG_W-1:0] enc_out_sig_r;
  reg  [      BRIGHT_W-1:0] enc_out_bright_r;
  reg  [   SAT_COUNT_W-1:0] enc_out_satcnt_r;
  reg  [  TILE_COORD_W-1:0] enc_out_col_r;
  reg  [  TILE_COORD_W-1:0] enc_out_row_r;
  reg  [        FCFG_W-1:0] enc_out_cfg_r;
  reg  [       FFLAG_W-1:0] enc_out_flags_r;
  reg  [     ROW_TAG_W-1:0] enc_out_tag_r;
  reg                       enc_out_invalid_r;
  reg                       enc_out_parity_r;
  reg                       enc_parity_evt_r;

  wire                      enc_out_is_tile;
  wire                      enc_out_due;
  wire                      enc_out_accept;
  wire                      enc_tile_accept;
  wire                      enc_out_free;
  wire                      enc_mark_ready;
  wire                      enc_tile_ready;
  wire                      enc_load_mark;
  wire                      enc_load_tile;

  // Pixel position. An abort from ingest ends the frame before a pixel of
  // the same cycle is looked at, which then counts only if it starts a frame.
  assign enc_in_frame = (enc_state_r == ST_FRAME);
  assign enc_start = ing_pix_valid & ing_pix_sof;
  assign enc_take = ing_pix_valid & (enc_start | (enc_in_frame & ~ing_abort));
  assign enc_x = enc_start ? {PIX_COORD_W{1'b0}} : enc_x_r;
  assign enc_line = enc_start ? FIRST_LINE : enc_line_r;
  assign enc_trow = enc_start ? {TILE_COORD_W{1'b0}} : enc_trow_q;

  // Row completion and overrun. The slot flag counts releases up to the
  // previous cycle, so a last tile started in this very cycle still overruns.
  assign enc_row_done = enc_take & ing_pix_eol & (enc_line == LAST_LINE);
  assign enc_overrun_now = enc_row_done & enc_slot_valid_r;
  assign enc_install = enc_row_done & ~enc_slot_valid_r;
  assign enc_frame_done = enc_install & ing_pix_eof;
  assign enc_abort_mark = ing_abort & enc_in_frame & enc_record_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_state_r   <= ST_IDLE;
      enc_x_r       <= {PIX_COORD_W{1'b0}};
      enc_line_r    <= FIRST_LINE;
      enc_record_r  <= 1'b0;
      enc_overrun_r <= 1'b0;
    end else if (!cfg_enable) begin
      enc_state_r   <= ST_IDLE;
      enc_x_r       <= {PIX_COORD_W{1'b0}};
      enc_line_r    <= FIRST_LINE;
      enc_record_r  <= 1'b0;
      enc_overrun_r <= 1'b0;
    end else begin
      if (enc_take) begin
        enc_state_r <= (enc_overrun_now | enc_frame_done) ? ST_IDLE : ST_FRAME;
        enc_x_r <= ing_pix_eol ? {PIX_COORD_W{1'b0}} : enc_x + 1'b1;
        enc_line_r <= ing_pix_eol ? enc_line + 1'b1 : enc_line;
        enc_record_r <= enc_row_done | (~enc_start & enc_record_r);
      end else if (ing_abort) begin
        enc_state_r <= ST_IDLE;
      end

      enc_overrun_r <= enc_overrun_now;
    end
  end

  always @(posedge clk) begin
    if (enc_take & enc_start) begin
      enc_frame_cfg_r <= ing_frame_cfg;
    end
  end

  // Tile-row count and accumulating half. Both decide how stored rows are
  // tagged or addressed, so both are triplicated. A disable writes them back
  // to zero.
  assign enc_trow_wr = ~cfg_enable | enc_take;
  assign enc_trow_next = cfg_enable ?
      (enc_trow + {{(TILE_COORD_W - 1) {1'b0}}, enc_row_done}) : {TILE_COORD_W{1'b0}};

  mlg_tmr_reg #(
      .WIDTH      (TILE_COORD_W),
      .RESET_VALUE({TILE_COORD_W{1'b0}})
  ) u_trow_tmr (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (enc_trow_wr),
      .tmr_wr_data(enc_trow_next),
      .tmr_q      (enc_trow_q),
      .tmr_fix    (enc_trow_fix)
  );

  assign enc_half_wr = ~cfg_enable | enc_row_ready;

  mlg_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_half_tmr (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (enc_half_wr),
      .tmr_wr_data(cfg_enable & ~enc_acc_half),
      .tmr_q      (enc_acc_half),
      .tmr_fix    (enc_half_fix)
  );

  // Front end
  mlg_enc_front #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_conv1_kernels(cfg_conv1_kernels),
      .cfg_conv1_thresh (cfg_conv1_thresh),
      .fe_pix_valid     (enc_take),
      .fe_pix_data      (ing_pix_data),
      .fe_pix_sat       (ing_pix_sat),
      .fe_pix_x         (enc_x),
      .fe_pix_line      (enc_line),
      .fe_pix_row_bit   (enc_trow[0]),
      .fe_map_wr_valid  (fe_map_wr_valid),
      .fe_map_wr_tile   (fe_map_wr_tile),
      .fe_map_wr_word   (fe_map_wr_word),
      .fe_map_wr_data   (fe_map_wr_data),
      .fe_busy          (fe_busy)
  );

  // Pooled maps, both halves
  mlg_enc_maps #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_maps (
      .clk            (clk),
      .rst_n          (rst_n),
      .enc_acc_half   (enc_acc_half),
      .fe_map_wr_valid(fe_map_wr_valid),
      .fe_map_wr_tile (fe_map_wr_tile),
      .fe_map_wr_word (fe_map_wr_word),
      .fe_map_wr_data (fe_map_wr_data),
      .cv2_map_rd_req (cv2_map_rd_req),
      .cv2_map_rd_tile(cv2_map_rd_tile),
      .cv2_map_rd_word(cv2_map_rd_word),
      .map_rd_grant   (map_rd_grant),
      .map_rd_valid   (map_rd_valid),
      .map_rd_data    (map_rd_data)
  );

  // Marker queue. At most one marker a cycle: an abort marker needs the
  // frame to end before the cycle's pixel, which then cannot end a row.
  // Each marker keeps the number of rows installed up to its own edge, so
  // it leaves after the tiles of those rows and before any later row's.
  assign enc_mark_push  = enc_abort_mark | enc_overrun_now | enc_frame_done;
  assign enc_mark_pop   = enc_load_mark;
  assign enc_mark_store = enc_mark_push & ((enc_mark_cnt_r != MARK_FULL) | enc_mark_pop);
  assign enc_mark_tag   = enc_rows_in_r + {{(ROW_TAG_W - 1) {1'b0}}, enc_install};

  always @(*) begin
    enc_mark_kind  = KIND_ABORT;
    enc_mark_flags = {FFLAG_W{1'b0}};
    if (enc_abort_mark) begin
      enc_mark_flags = ing_abort_flags;
    end else if (enc_overrun_now) begin
      enc_mark_flags[FFLAG_OVERRUN] = 1'b1;
    end else begin
      enc_mark_kind = KIND_END;
    end
  end

  always @(posedge clk) begin
    if (enc_mark_store) begin
      enc_mark_kind_r[enc_mark_wr_r]  <= enc_mark_kind;
      enc_mark_flags_r[enc_mark_wr_r] <= enc_mark_flags;
      enc_mark_cfg_r[enc_mark_wr_r]   <= enc_frame_cfg_r;
      enc_mark_tag_r[enc_mark_wr_r]   <= enc_mark_tag;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_mark_wr_r  <= {MARK_PTR_W{1'b0}};
      enc_mark_rd_r  <= {MARK_PTR_W{1'b0}};
      enc_mark_cnt_r <= {MARK_CNT_W{1'b0}};
    end else if (!cfg_enable) begin
      enc_mark_wr_r  <= {MARK_PTR_W{1'b0}};
      enc_mark_rd_r  <= {MARK_PTR_W{1'b0}};
      enc_mark_cnt_r <= {MARK_CNT_W{1'b0}};
    end else begin
      if (enc_mark_store) begin
        enc_mark_wr_r <= enc_mark_wr_r + 1'b1;
      end
      if (enc_mark_pop) begin
        enc_mark_rd_r <= enc_mark_rd_r + 1'b1;
      end
      enc_mark_cnt_r <= enc_mark_cnt_r +
          {{(MARK_CNT_W - 1) {1'b0}}, enc_mark_store} -
          {{(MARK_CNT_W - 1) {1'b0}}, enc_mark_pop};
    end
  end

  // Row slot. The slot is taken at the row's last pixel and ready a fixed
  // delay later, when the front end has written the whole row. It is given
  // up at the start edge of the row's last tile in conv2.
  assign enc_row_ready = (enc_ready_cnt_r == READY_LAST);
  assign enc_slot_last = ({1'b0, cv2_tile_col} == enc_slot_tiles_r - 1'b1);
  assign enc_slot_release = cv2_tile_start & enc_slot_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_slot_valid_r <= 1'b0;
      enc_slot_ready_r <= 1'b0;
      enc_slot_row_r   <= {TILE_COORD_W{1'b0}};
      enc_slot_tiles_r <= {FRAME_TILES_W{1'b0}};
      enc_slot_tag_r   <= {ROW_TAG_W{1'b0}};
      enc_ready_cnt_r  <= {READY_CNT_W{1'b0}};
      enc_rows_in_r    <= {ROW_TAG_W{1'b0}};
      enc_paced_tag_r  <= {ROW_TAG_W{1'b0}};
      enc_due_tiles_r  <= {FRAME_TILES_W{1'b0}};
      enc_due_phase_r  <= {DUE_PHASE_W{1'b0}};
    end else if (!cfg_enable) begin
      enc_slot_valid_r <= 1'b0;
      enc_slot_ready_r <= 1'b0;
      enc_ready_cnt_r  <= {READY_CNT_W{1'b0}};
      enc_rows_in_r    <= {ROW_TAG_W{1'b0}};
      enc_paced_tag_r  <= {ROW_TAG_W{1'b0}};
      enc_due_tiles_r  <= {FRAME_TILES_W{1'b0}};
      enc_due_phase_r  <= {DUE_PHASE_W{1'b0}};
    end else begin
      if (enc_install) begin
        enc_slot_valid_r <= 1'b1;
        enc_slot_row_r   <= enc_trow;
        enc_slot_tiles_r <= cfg_width_tiles;
        enc_slot_tag_r   <= enc_rows_in_r;
        enc_ready_cnt_r  <= READY_DELAY;
        enc_rows_in_r    <= enc_rows_in_r + 1'b1;
      end else if (enc_ready_cnt_r != {READY_CNT_W{1'b0}}) begin
        enc_ready_cnt_r <= enc_ready_cnt_r - 1'b1;
      end

      if (enc_row_ready) begin
        enc_slot_ready_r <= 1'b1;
        enc_paced_tag_r  <= enc_slot_tag_r;
      end else if (enc_slot_release) begin
        enc_slot_valid_r <= 1'b0;
        enc_slot_ready_r <= 1'b0;
      end

      // Tile j is due 256 * j cycles after the row is ready. The phase
      // starts at one because the count is registered: tile j is offered
      // from the cycle before its due edge and can be taken at that edge.
      if (enc_row_ready) begin
        enc_due_tiles_r <= {{(FRAME_TILES_W - 1) {1'b0}}, 1'b1};
        enc_due_phase_r <= DUE_PHASE_FIRST;
      end else begin
        enc_due_phase_r <= enc_due_phase_r + 1'b1;
        if ((enc_due_phase_r == DUE_PHASE_LAST) & (enc_due_tiles_r != MAX_ROW_TILES)) begin
          enc_due_tiles_r <= enc_due_tiles_r + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (enc_install) begin
      enc_slot_cfg_r <= enc_frame_cfg_r;
    end
  end

  // Conv2 start rule: the row is ready, conv2 is idle (it checks that
  // itself) and at most one finished tile is still held, so the tile two
  // before has left at an earlier edge. A result arriving in this cycle is
  // counted as held.
  assign enc_tiles_held = {1'b0, enc_res_cnt_r} +
      {{(HELD_W - 1) {1'b0}}, enc_out_full_r & enc_out_is_tile} +
      {{(HELD_W - 1) {1'b0}}, cv2_res_valid};
  assign enc_tile_go = enc_slot_ready_r & (enc_tiles_held <= HELD_GO_MAX);

  mlg_enc_conv2 #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_conv2 (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_enable     (cfg_enable),
      .enc_row_start  (enc_row_ready),
      .enc_row_bit    (enc_slot_row_r[0]),
      .enc_tile_go    (enc_tile_go),
      .cv2_tile_start (cv2_tile_start),
      .cv2_tile_col   (cv2_tile_col),
      .cv2_busy       (cv2_busy),
      .cv2_map_rd_req (cv2_map_rd_req),
      .cv2_map_rd_tile(cv2_map_rd_tile),
      .cv2_map_rd_word(cv2_map_rd_word),
      .map_rd_grant   (map_rd_grant),
      .map_rd_valid   (map_rd_valid),
      .map_rd_data    (map_rd_data),
      .cv2_w_start    (cv2_w_start),
      .wt_row_valid   (wt_row_valid),
      .wt_row_data    (wt_row_data),
      .wt_row_bad     (wt_row_bad),
      .cv2_res_valid  (cv2_res_valid),
      .cv2_res_sig    (cv2_res_sig),
      .cv2_res_bright (cv2_res_bright),
      .cv2_res_satcnt (cv2_res_satcnt),
      .cv2_res_col    (cv2_res_col),
      .cv2_res_invalid(cv2_res_invalid),
      .cv2_res_parity (cv2_res_parity),
      .cv2_tmr_fix    (cv2_tmr_fix)
  );

  mlg_enc_weights #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_weights (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_weight_seed (cfg_weight_seed),
      .hst_wcmd_write  (hst_wcmd_write),
      .hst_wcmd_read   (hst_wcmd_read),
      .hst_wcmd_fill   (hst_wcmd_fill),
      .hst_wrow        (hst_wrow),
      .hst_wdata       (hst_wdata),
      .wt_rd_done      (enc_wread_done),
      .wt_rd_data      (enc_wread_data),
      .wt_rd_error     (enc_wread_error),
      .wt_busy         (enc_weight_busy),
      .wt_error        (enc_weight_error),
      .wt_corrected_evt(enc_wcorrected_evt),
      .wt_uncorr_evt   (enc_wuncorr_evt),
      .wt_tmr_fix      (wt_tmr_fix),
      .cv2_w_start     (cv2_w_start),
      .wt_row_valid    (wt_row_valid),
      .wt_row_data     (wt_row_data),
      .wt_row_bad      (wt_row_bad)
  );

  // Row of the tile in conv2, taken at its start edge because the slot can
  // be refilled while the row's last tiles are still on their way out
  always @(posedge clk) begin
    if (cv2_tile_start) begin
      enc_work_row_r  <= enc_slot_row_r;
      enc_work_cfg_r  <= enc_slot_cfg_r;
      enc_work_tag_r  <= enc_slot_tag_r;
      enc_work_last_r <= enc_slot_last;
    end
  end

  // Result queue
  always @(posedge clk) begin
    if (cv2_res_valid) begin
      enc_res_sig_r[enc_res_wr_r]     <= cv2_res_sig;
      enc_res_bright_r[enc_res_wr_r]  <= cv2_res_bright;
      enc_res_satcnt_r[enc_res_wr_r]  <= cv2_res_satcnt;
      enc_res_col_r[enc_res_wr_r]     <= cv2_res_col;
      enc_res_row_r[enc_res_wr_r]     <= enc_work_row_r;
      enc_res_cfg_r[enc_res_wr_r]     <= enc_work_cfg_r;
      enc_res_tag_r[enc_res_wr_r]     <= enc_work_tag_r;
      enc_res_last_r[enc_res_wr_r]    <= enc_work_last_r;
      enc_res_invalid_r[enc_res_wr_r] <= cv2_res_invalid;
      enc_res_parity_r[enc_res_wr_r]  <= cv2_res_parity;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_res_wr_r   <= 1'b0;
      enc_res_rd_r   <= 1'b0;
      enc_res_cnt_r  <= {RES_CNT_W{1'b0}};
      enc_rows_out_r <= {ROW_TAG_W{1'b0}};
    end else if (!cfg_enable) begin
      enc_res_wr_r   <= 1'b0;
      enc_res_rd_r   <= 1'b0;
      enc_res_cnt_r  <= {RES_CNT_W{1'b0}};
      enc_rows_out_r <= {ROW_TAG_W{1'b0}};
    end else begin
      if (cv2_res_valid) begin
        enc_res_wr_r <= ~enc_res_wr_r;
      end
      if (enc_load_tile) begin
        enc_res_rd_r <= ~enc_res_rd_r;
      end
      if (enc_load_tile & enc_res_last_r[enc_res_rd_r]) begin
        enc_rows_out_r <= enc_rows_out_r + 1'b1;
      end
      enc_res_cnt_r <= enc_res_cnt_r + {{(RES_CNT_W - 1) {1'b0}}, cv2_res_valid} -
          {{(RES_CNT_W - 1) {1'b0}}, enc_load_tile};
    end
  end

  // Output selection: a marker goes once every row installed before it has
  // sent its last tile, and a tile waits for every marker queued before
  // its row was installed
  assign enc_out_is_tile = (enc_out_kind_r == KIND_TILE);
  assign enc_out_due = (enc_out_tag_r != enc_paced_tag_r) |
      ({1'b0, enc_out_col_r} < enc_due_tiles_r);
  assign enc_out_valid = cfg_enable & enc_out_full_r & (~enc_out_is_tile | enc_out_due);
  assign enc_out_accept = enc_out_valid & enc_out_ready;
  assign enc_tile_accept = enc_out_accept & enc_out_is_tile;
  assign enc_out_free = ~enc_out_full_r | enc_out_accept;

  assign enc_mark_ready = (enc_mark_cnt_r != {MARK_CNT_W{1'b0}}) &
      (enc_mark_tag_r[enc_mark_rd_r] == enc_rows_out_r);
  assign enc_tile_ready = (enc_res_cnt_r != {RES_CNT_W{1'b0}});
  assign enc_load_mark = enc_out_free & enc_mark_ready;
  assign enc_load_tile = enc_out_free & ~enc_mark_ready & enc_tile_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_out_full_r <= 1'b0;
      enc_out_kind_r <= KIND_TILE;
      enc_out_col_r  <= {TILE_COORD_W{1'b0}};
      enc_out_tag_r  <= {ROW_TAG_W{1'b0}};
    end else if (!cfg_enable) begin
      enc_out_full_r <= 1'b0;
    end else begin
      if (enc_load_mark) begin
        enc_out_full_r <= 1'b1;
        enc_out_kind_r <= enc_mark_kind_r[enc_mark_rd_r];
        enc_out_col_r  <= {TILE_COORD_W{1'b0}};
        enc_out_tag_r  <= enc_mark_tag_r[enc_mark_rd_r];
      end else if (enc_load_tile) begin
        enc_out_full_r <= 1'b1;
        enc_out_kind_r <= KIND_TILE;
        enc_out_col_r  <= enc_res_col_r[enc_res_rd_r];
        enc_out_tag_r  <= enc_res_tag_r[enc_res_rd_r];
      end else if (enc_out_accept) begin
        enc_out_full_r <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (enc_load_mark) begin
      enc_out_sig_r     <= {SIG_W{1'b0}};
      enc_out_bright_r  <= {BRIGHT_W{1'b0}};
      enc_out_satcnt_r  <= {SAT_COUNT_W{1'b0}};
      enc_out_row_r     <= {TILE_COORD_W{1'b0}};
      enc_out_cfg_r     <= enc_mark_cfg_r[enc_mark_rd_r];
      enc_out_flags_r   <= enc_mark_flags_r[enc_mark_rd_r];
      enc_out_invalid_r <= 1'b0;
      enc_out_parity_r  <= 1'b0;
    end else if (enc_load_tile) begin
      enc_out_sig_r     <= enc_res_sig_r[enc_res_rd_r];
      enc_out_bright_r  <= enc_res_bright_r[enc_res_rd_r];
      enc_out_satcnt_r  <= enc_res_satcnt_r[enc_res_rd_r];
      enc_out_row_r     <= enc_res_row_r[enc_res_rd_r];
      enc_out_cfg_r     <= enc_res_cfg_r[enc_res_rd_r];
      enc_out_flags_r   <= {FFLAG_W{1'b0}};
      enc_out_invalid_r <= enc_res_invalid_r[enc_res_rd_r];
      enc_out_parity_r  <= enc_res_parity_r[enc_res_rd_r];
    end
  end

  // Parity count, once per tile as it leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_parity_evt_r <= 1'b0;
    end else begin
      enc_parity_evt_r <= enc_tile_accept & enc_out_parity_r;
    end
  end

  assign enc_out_kind = enc_out_kind_r;
  assign enc_out_sig = enc_out_sig_r;
  assign enc_out_bright = enc_out_bright_r;
  assign enc_out_satcnt = enc_out_satcnt_r;
  assign enc_out_col = enc_out_col_r;
  assign enc_out_row = enc_out_row_r;
  assign enc_out_cfg = enc_out_cfg_r;
  assign enc_out_flags = enc_out_flags_r;
  assign enc_out_invalid = enc_out_invalid_r;

  assign enc_overrun = enc_overrun_r;
  // Conv2 drops its busy flag the cycle before its result pulse
  assign enc_busy = enc_slot_valid_r | fe_busy | cv2_busy | cv2_res_valid |
      (enc_res_cnt_r != {RES_CNT_W{1'b0}}) | (enc_mark_cnt_r != {MARK_CNT_W{1'b0}}) |
      enc_out_full_r;
  assign enc_parity_evt = enc_parity_evt_r;
  assign enc_tmr_fix = enc_trow_fix | enc_half_fix | cv2_tmr_fix | wt_tmr_fix;

endmodule
