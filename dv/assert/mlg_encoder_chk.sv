// Assertions bound into every mlg_encoder instance
module mlg_encoder_chk #(
    parameter SIG_W = 64,
    parameter KIND_W = 2,
    parameter BRIGHT_W = 4,
    parameter SAT_COUNT_W = 9,
    parameter TILE_COORD_W = 6,
    parameter FCFG_W = 54,
    parameter FFLAG_W = 3,
    parameter FRAME_TILES_W = 7,
    parameter MARK_CNT_W = 3,
    parameter MARK_DEPTH = 4,
    parameter RES_CNT_W = 2,
    parameter RES_DEPTH = 2,
    parameter ROW_TAG_W = 3,
    parameter FRONT_DELAY = 16,
    parameter MAP_WORDS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cfg_enable,
    input logic [FRAME_TILES_W-1:0] cfg_width_tiles,
    input logic                     enc_out_valid,
    input logic                     enc_out_ready,
    input logic [       KIND_W-1:0] enc_out_kind,
    input logic [        SIG_W-1:0] enc_out_sig,
    input logic [     BRIGHT_W-1:0] enc_out_bright,
    input logic [  SAT_COUNT_W-1:0] enc_out_satcnt,
    input logic [ TILE_COORD_W-1:0] enc_out_col,
    input logic [ TILE_COORD_W-1:0] enc_out_row,
    input logic [       FCFG_W-1:0] enc_out_cfg,
    input logic [      FFLAG_W-1:0] enc_out_flags,
    input logic                     enc_out_invalid,
    input logic                     enc_busy,
    input logic                     enc_overrun,
    input logic                     enc_parity_evt,
    input logic                     enc_tile_accept,
    input logic                     enc_out_parity_r,
    input logic                     enc_mark_push,
    input logic                     enc_mark_pop,
    input logic [   MARK_CNT_W-1:0] enc_mark_cnt_r,
    input logic                     enc_load_tile,
    input logic [    RES_CNT_W-1:0] enc_res_cnt_r,
    input logic                     enc_install,
    input logic                     enc_row_ready,
    input logic                     enc_slot_valid_r,
    input logic                     enc_slot_ready_r,
    input logic [    ROW_TAG_W-1:0] enc_rows_in_r,
    input logic [    ROW_TAG_W-1:0] enc_rows_out_r,
    input logic                     enc_acc_half,
    input logic                     cv2_tile_start,
    input logic [ TILE_COORD_W-1:0] cv2_tile_col,
    input logic                     cv2_busy,
    input logic                     cv2_res_valid,
    input logic                     map_rd_grant
);

  localparam logic [KIND_W-1:0] KIND_TILE = '0;
  localparam int TILE_PERIOD = 256;
  localparam int READY_SLOTS = 4;
  // Rows between install and their last tile leaving
  localparam int MAX_LIVE_ROWS = 3;

  // Cycle count and the ready cycles of rows whose tiles have not all left
  longint unsigned chk_cycle;
  longint unsigned chk_ready_at[READY_SLOTS];
  int unsigned chk_ready_wr;
  int unsigned chk_ready_rd;
  longint unsigned chk_row_ready_at;
  int unsigned chk_next_col;
  // Tiles started in conv2 and tiles that left, since the last disable
  int unsigned chk_started;
  int unsigned chk_left;
  // Map reads granted for the tile in conv2
  int unsigned chk_grants;

  // Rows taken in each of the last FRONT_DELAY cycles
  logic [FRONT_DELAY-1:0] chk_install_line;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_install_line <= '0;
    else chk_install_line <= {chk_install_line[FRONT_DELAY-2:0], enc_install && cfg_enable};
  end

  logic [ROW_TAG_W-1:0] chk_live_rows;
  assign chk_live_rows = enc_rows_in_r - enc_rows_out_r;

  logic chk_last_col;
  assign chk_last_col = (32'(enc_out_col) + 1 == 32'(cfg_width_tiles));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cycle <= 0;
      chk_ready_wr <= 0;
      chk_ready_rd <= 0;
      chk_row_ready_at <= 0;
      chk_next_col <= 0;
      chk_started <= 0;
      chk_left <= 0;
      chk_grants <= 0;
    end else begin
      chk_cycle <= chk_cycle + 1;
      if (!cfg_enable) begin
        chk_ready_wr <= 0;
        chk_ready_rd <= 0;
        chk_next_col <= 0;
        chk_started <= 0;
        chk_left <= 0;
        chk_grants <= 0;
      end else begin
        if (enc_row_ready) begin
          chk_ready_at[chk_ready_wr%READY_SLOTS] <= chk_cycle;
          chk_ready_wr <= chk_ready_wr + 1;
        end
        if (enc_tile_accept) begin
          chk_next_col <= chk_last_col ? 0 : 32'(enc_out_col) + 1;
          chk_left <= chk_left + 1;
          if (enc_out_col == '0) begin
            chk_row_ready_at <= chk_ready_at[chk_ready_rd%READY_SLOTS];
            chk_ready_rd <= chk_ready_rd + 1;
          end
        end
        if (cv2_tile_start) begin
          chk_started <= chk_started + 1;
          chk_grants  <= 0;
        end else if (map_rd_grant) begin
          chk_grants <= chk_grants + 1;
        end
      end
    end
  end

  // Ready cycle of the tile on the output
  longint unsigned chk_tile_ready_at;
  assign chk_tile_ready_at = (enc_out_col == '0) ? chk_ready_at[chk_ready_rd%READY_SLOTS] :
      chk_row_ready_at;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Output handshake: hold valid and data until taken, unless disabled
  a_out_hold :
  assert property (enc_out_valid && !enc_out_ready && cfg_enable |=> !cfg_enable || enc_out_valid)
  else $error("encoder output valid dropped before it was taken");

  a_out_stable :
  assert property (enc_out_valid && !enc_out_ready && cfg_enable |=> !cfg_enable || $stable(
      {enc_out_kind, enc_out_sig, enc_out_bright, enc_out_satcnt, enc_out_col,
               enc_out_row, enc_out_cfg, enc_out_flags, enc_out_invalid}
  ))
  else $error("encoder output changed while waiting for ready");

  a_out_off :
  assert property (!cfg_enable |-> !enc_out_valid)
  else $error("encoder output valid while disabled");

  a_marker_valid :
  assert property (enc_out_valid && enc_out_kind != KIND_TILE |-> !enc_out_invalid)
  else $error("marker marked invalid");

  // Tiles leave in raster order, one row after another
  a_col_order :
  assert property (enc_tile_accept |-> 32'(enc_out_col) == chk_next_col &&
      32'(enc_out_col) < 32'(cfg_width_tiles))
  else $error("tile column %0d out of order, expected %0d", enc_out_col, chk_next_col);

  a_tile_row_ready :
  assert property (enc_tile_accept && enc_out_col == '0 |-> chk_ready_rd != chk_ready_wr)
  else $error("tile of a row that never became ready");

  // Pacing: tile j of a row leaves no earlier than 256 * j cycles after the
  // edge at which its row became ready
  a_pacing :
  assert property (enc_tile_accept |->
      chk_cycle >= chk_tile_ready_at + TILE_PERIOD * longint'(enc_out_col))
  else
    $error(
        "tile %0d left %0d cycles after its row was ready",
        enc_out_col,
        chk_cycle - chk_tile_ready_at
    );

  // Row ready a fixed delay after the row's last pixel, never for a
  // discarded row
  a_ready_after_install :
  assert property (enc_install ##1 cfg_enable [* FRONT_DELAY - 1] |=> enc_row_ready)
  else $error("row not ready %0d cycles after its last pixel", FRONT_DELAY);

  a_ready_only_installed :
  assert property (enc_row_ready |-> chk_install_line[FRONT_DELAY-1])
  else $error("row ready without a row taken %0d cycles before", FRONT_DELAY);

  a_half_swap :
  assert property (##1 $changed(enc_acc_half) |-> $past(enc_row_ready || !cfg_enable))
  else $error("accumulating half changed outside a row ready");

  // Conv2 start rule: the row is ready, and the tile two before has left
  a_start_ready :
  assert property (cv2_tile_start |-> enc_slot_valid_r && enc_slot_ready_r)
  else $error("conv2 started a tile without a ready row");

  a_start_held :
  assert property (cv2_tile_start |-> chk_started - chk_left <= 1)
  else $error("conv2 started a tile with %0d earlier tiles still held", chk_started - chk_left);

  a_start_idle :
  assert property (cv2_tile_start |-> !cv2_busy)
  else $error("conv2 started a tile while busy");

  // The swap at a row ready must not move conv2's reads of its current tile
  a_reads_before_swap :
  assert property (enc_row_ready && cv2_busy |-> chk_grants + 32'(map_rd_grant) == MAP_WORDS)
  else $error("halves swapped with %0d of the tile's map reads granted", chk_grants);

  // The slot is given up only at the start of its row's last tile
  a_slot_release :
  assert property (enc_slot_valid_r && cfg_enable ##1 !enc_slot_valid_r |-> $past(
      cv2_tile_start && 32'(cv2_tile_col) + 1 == 32'(cfg_width_tiles)
  ))
  else $error("slot released outside the start of its last tile");

  // Overrun only with a row still in the slot
  a_overrun :
  assert property (enc_overrun |-> $past(enc_slot_valid_r))
  else $error("overrun reported with an empty slot");

  // Marker queue
  a_mark_overflow :
  assert property (enc_mark_push |-> enc_mark_cnt_r != MARK_CNT_W'(MARK_DEPTH) || enc_mark_pop)
  else $error("marker queue overflow");

  a_mark_underflow :
  assert property (enc_mark_pop |-> enc_mark_cnt_r != '0)
  else $error("marker queue underflow");

  // Result queue
  a_res_overflow :
  assert property (cv2_res_valid |-> enc_res_cnt_r != RES_CNT_W'(RES_DEPTH) || enc_load_tile)
  else $error("result queue overflow");

  a_res_underflow :
  assert property (enc_load_tile |-> enc_res_cnt_r != '0)
  else $error("result queue underflow");

  // Row tags compare by equality, so the live rows must fit in their range
  a_row_tags :
  assert property (chk_live_rows <= ROW_TAG_W'(MAX_LIVE_ROWS))
  else $error("%0d rows between install and their last tile", chk_live_rows);

  // Parity count: one pulse per invalid tile that leaves
  a_parity_evt :
  assert property (enc_parity_evt |-> $past(enc_tile_accept && enc_out_parity_r))
  else $error("parity event without a parity-invalid tile leaving");

  a_parity_evt_due :
  assert property (enc_tile_accept && enc_out_parity_r |=> enc_parity_evt)
  else $error("parity-invalid tile left without a parity event");

  a_busy :
  assert property (enc_out_valid || enc_slot_valid_r || chk_started != chk_left ||
      enc_mark_cnt_r != '0 |-> enc_busy)
  else $error("encoder holds work but is not busy");

endmodule

bind mlg_encoder mlg_encoder_chk u_encoder_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_enable      (cfg_enable),
    .cfg_width_tiles (cfg_width_tiles),
    .enc_out_valid   (enc_out_valid),
    .enc_out_ready   (enc_out_ready),
    .enc_out_kind    (enc_out_kind),
    .enc_out_sig     (enc_out_sig),
    .enc_out_bright  (enc_out_bright),
    .enc_out_satcnt  (enc_out_satcnt),
    .enc_out_col     (enc_out_col),
    .enc_out_row     (enc_out_row),
    .enc_out_cfg     (enc_out_cfg),
    .enc_out_flags   (enc_out_flags),
    .enc_out_invalid (enc_out_invalid),
    .enc_busy        (enc_busy),
    .enc_overrun     (enc_overrun),
    .enc_parity_evt  (enc_parity_evt),
    .enc_tile_accept (enc_tile_accept),
    .enc_out_parity_r(enc_out_parity_r),
    .enc_mark_push   (enc_mark_push),
    .enc_mark_pop    (enc_mark_pop),
    .enc_mark_cnt_r  (enc_mark_cnt_r),
    .enc_load_tile   (enc_load_tile),
    .enc_res_cnt_r   (enc_res_cnt_r),
    .enc_install     (enc_install),
    .enc_row_ready   (enc_row_ready),
    .enc_slot_valid_r(enc_slot_valid_r),
    .enc_slot_ready_r(enc_slot_ready_r),
    .enc_rows_in_r   (enc_rows_in_r),
    .enc_rows_out_r  (enc_rows_out_r),
    .enc_acc_half    (enc_acc_half),
    .cv2_tile_start  (cv2_tile_start),
    .cv2_tile_col    (cv2_tile_col),
    .cv2_busy        (cv2_busy),
    .cv2_res_valid   (cv2_res_valid),
    .map_rd_grant    (map_rd_grant)
);
