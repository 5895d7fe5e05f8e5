// Pixel ingest for one channel. The AXI4-Stream pixels are registered, then
// checked against the programmed frame geometry in stage 1, where malformed
// frames are aborted and dropped up to the next start of frame. Stage 2 looks
// up the dead-pixel table and the saturation level, and the corrected pixel
// leaves from the stage 3 registers together with any abort of the frame.
module mlg_ingest #(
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
    cfg_enable,
    cfg_width_tiles,
    cfg_height_tiles,
    cfg_sat_level,
    cfg_fill,
    cfg_dead_table,
    cfg_frame_cfg,
    hst_wdg_fire,
    tlm_frame_done,
    ing_pix_valid,
    ing_pix_data,
    ing_pix_sat,
    ing_pix_sof,
    ing_pix_eol,
    ing_pix_eof,
    ing_frame_cfg,
    ing_abort,
    ing_abort_flags,
    ing_frame_end,
    ing_err_valid,
    ing_err_kind,
    ing_sof_taken,
    ing_in_frame,
    ing_pix_accepted,
    ing_overload
);

  `include "mlg_params.vh"
  `include "mlg_regs.vh"

  input wire clk;
  input wire rst_n;

  // Pixel stream
  input wire [PIX_BUS_W-1:0] pix_tdata;
  input wire [1:0] pix_tuser;
  input wire pix_tlast;
  input wire pix_tvalid;
  output wire pix_tready;

  // Configuration
  input wire cfg_enable;
  input wire [FRAME_TILES_W-1:0] cfg_width_tiles;
  input wire [FRAME_TILES_W-1:0] cfg_height_tiles;
  input wire [PIX_W-1:0] cfg_sat_level;
  input wire [PIX_W-1:0] cfg_fill;
  input wire [DEAD_TABLE_W-1:0] cfg_dead_table;
  input wire [FCFG_W-1:0] cfg_frame_cfg;
  input wire hst_wdg_fire;
  input wire tlm_frame_done;

  // Pixels to the encoder
  output wire ing_pix_valid;
  output wire [PIX_W-1:0] ing_pix_data;
  output wire ing_pix_sat;
  output wire ing_pix_sof;
  output wire ing_pix_eol;
  output wire ing_pix_eof;
  output wire [FCFG_W-1:0] ing_frame_cfg;
  output wire ing_abort;
  output wire [FFLAG_W-1:0] ing_abort_flags;

  // Frame decisions and status
  output wire ing_frame_end;
  output wire ing_err_valid;
  output wire [MAL_W-1:0] ing_err_kind;
  output wire ing_sof_taken;
  output wire ing_in_frame;
  output wire ing_pix_accepted;
  output wire ing_overload;

  localparam TUSER_SOF = 0;
  localparam TUSER_EOL = 1;

  // Frame checker states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_FRAME = 2'd1;
  localparam [STATE_W-1:0] ST_DROP = 2'd2;

  localparam TILE_SHIFT = 4;
  localparam [TILE_SHIFT-1:0] TILE_LAST = 4'hF;
  localparam [PIX_COORD_W-1:0] FIRST_ROW_LAST_LINE = TILE_SIZE - 1;

  // Frames with a record that telemetry has not yet taken. The encoder's
  // marker queue and the telemetry decision queue hold this many.
  localparam FLIGHT_LIMIT = 4;
  localparam FLIGHT_W = 3;
  localparam [FLIGHT_W-1:0] FLIGHT_FULL = FLIGHT_LIMIT;

  // Ready and input registers
  reg                     ing_ready_r;
  reg                     ing_valid_s1;
  reg  [       PIX_W-1:0] ing_data_s1;
  reg                     ing_sof_s1;
  reg                     ing_eol_s1;
  reg                     ing_eof_s1;
  reg  [      FCFG_W-1:0] ing_cfg_s1;
  reg                     ing_accepted_s1;

  wire                    ing_accept;

  // Frame checker
  reg  [     STATE_W-1:0] ing_state_r;
  reg  [ PIX_COORD_W-1:0] ing_x_r;
  reg  [ PIX_COORD_W-1:0] ing_y_r;
  reg  [ PIX_COORD_W-1:0] ing_last_x_r;
  reg  [ PIX_COORD_W-1:0] ing_last_y_r;
  reg                     ing_err_pend_r;
  reg  [       MAL_W-1:0] ing_err_pend_kind_r;

  wire                    ing_in_frame_s1;
  wire                    ing_wdg_abort_s1;
  wire                    ing_held_s1;
  wire                    ing_restart_s1;
  wire                    ing_start_s1;
  wire                    ing_checked_s1;
  wire [ PIX_COORD_W-1:0] ing_px_x_s1;
  wire [ PIX_COORD_W-1:0] ing_px_y_s1;
  wire                    ing_x_last_s1;
  wire                    ing_frame_last_s1;
  wire                    ing_short_s1;
  wire                    ing_long_s1;
  wire                    ing_early_s1;
  wire                    ing_late_s1;
  wire                    ing_pix_err_s1;
  reg  [       MAL_W-1:0] ing_pix_err_kind_s1;
  wire                    ing_missing_s1;
  wire                    ing_pass_s1;
  wire                    ing_done_s1;
  wire                    ing_old_abort_s1;
  wire                    ing_record_s1;
  wire                    ing_err_first_s1;
  reg  [       MAL_W-1:0] ing_err_first_kind_s1;
  wire                    ing_err_second_s1;
  reg  [     STATE_W-1:0] ing_state_next_s1;
  wire                    ing_record_pixel_s1;
  wire                    ing_overload_s1;
  wire                    ing_record_gain_s1;
  reg  [    FLIGHT_W-1:0] ing_flight_r;
  reg                     ing_overload_r;

  // Stage 2
  reg                     ing_valid_s2;
  reg  [       PIX_W-1:0] ing_data_s2;
  reg                     ing_sof_s2;
  reg                     ing_eol_s2;
  reg                     ing_eof_s2;
  reg  [ PIX_COORD_W-1:0] ing_x_s2;
  reg  [ PIX_COORD_W-1:0] ing_y_s2;
  reg  [      FCFG_W-1:0] ing_cfg_s2;
  reg                     ing_abort_s2;
  reg  [     FFLAG_W-1:0] ing_abort_flags_s2;
  reg                     ing_frame_end_r;
  reg                     ing_err_valid_r;
  reg  [       MAL_W-1:0] ing_err_kind_r;
  reg                     ing_sof_taken_r;

  wire [DEAD_ENTRIES-1:0] ing_dead_hit_s2;
  wire                    ing_dead_s2;
  wire                    ing_sat_s2;
  wire [       PIX_W-1:0] ing_corrected_s2;

  // Stage 3 outputs
  reg                     ing_valid_s3;
  reg  [       PIX_W-1:0] ing_data_s3;
  reg                     ing_sat_s3;
  reg                     ing_sof_s3;
  reg                     ing_eol_s3;
  reg                     ing_eof_s3;
  reg  [      FCFG_W-1:0] ing_cfg_s3;
  reg                     ing_abort_s3;
  reg  [     FFLAG_W-1:0] ing_abort_flags_s3;

  // Ready rises on the first edge after reset release, so it is never a
  // function of the reset net itself.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ready_r <= 1'b0;
    end else begin
      ing_ready_r <= 1'b1;
    end
  end

  assign pix_tready = ing_ready_r;
  assign ing_accept = pix_tvalid & ing_ready_r;

  // Input registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s1    <= 1'b0;
      ing_accepted_s1 <= 1'b0;
    end else begin
      ing_valid_s1    <= ing_accept & cfg_enable;
      ing_accepted_s1 <= ing_accept;
    end
  end

  always @(posedge clk) begin
    if (ing_accept) begin
      ing_data_s1 <= pix_tdata[PIX_W-1:0];
      ing_sof_s1  <= pix_tuser[TUSER_SOF];
      ing_eol_s1  <= pix_tuser[TUSER_EOL];
      ing_eof_s1  <= pix_tlast;
    end
    if (ing_accept & pix_tuser[TUSER_SOF]) begin
      ing_cfg_s1 <= cfg_frame_cfg;
    end
  end

  // Last column and row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_last_x_r <= {PIX_COORD_W{1'b1}};
      ing_last_y_r <= {PIX_COORD_W{1'b1}};
    end else begin
      ing_last_x_r <= {cfg_width_tiles[PIX_COORD_W-TILE_SHIFT-1:0] - 1'b1, TILE_LAST};
      ing_last_y_r <= {cfg_height_tiles[PIX_COORD_W-TILE_SHIFT-1:0] - 1'b1, TILE_LAST};
    end
  end

  // Old frame termination
  // The watchdog's fire comes from its register one cycle after the cycle
  // it fires in, so it meets the pixel of that cycle here in stage 1 and is
  // used without another register. The abort ends the old frame first, and
  // the pixel is taken as if the channel were dropping.
  assign ing_in_frame_s1 = (ing_state_r == ST_FRAME);
  assign ing_wdg_abort_s1 = ing_in_frame_s1 & hst_wdg_fire;
  assign ing_restart_s1 = ing_in_frame_s1 & ~hst_wdg_fire & ing_valid_s1 & ing_sof_s1;
  assign ing_start_s1 = ing_valid_s1 & ing_sof_s1;
  assign ing_checked_s1 = ing_start_s1 | (ing_valid_s1 & ing_in_frame_s1 & ~hst_wdg_fire);

  // Frame held, for the watchdog
  // The state register still shows a frame that the watchdog cuts in this
  // cycle. We mask it, because the watchdog would otherwise count this cycle
  // and, with a limit of 1, fire a second time for the same frame.
  assign ing_held_s1 = ing_in_frame_s1 & ~hst_wdg_fire;

  // Pixel position
  assign ing_px_x_s1 = ing_start_s1 ? {PIX_COORD_W{1'b0}} : ing_x_r;
  assign ing_px_y_s1 = ing_start_s1 ? {PIX_COORD_W{1'b0}} : ing_y_r;
  assign ing_x_last_s1 = (ing_px_x_s1 == ing_last_x_r);
  assign ing_frame_last_s1 = ing_x_last_s1 & (ing_px_y_s1 == ing_last_y_r);

  // Line and frame checks
  assign ing_short_s1 = ing_eol_s1 & ~ing_x_last_s1;
  assign ing_long_s1 = ing_x_last_s1 & ~ing_eol_s1;
  assign ing_early_s1 = ing_eof_s1 & ~ing_frame_last_s1;
  assign ing_late_s1 = ing_frame_last_s1 & ~ing_eof_s1;
  assign ing_pix_err_s1    = ing_checked_s1 & (ing_short_s1 | ing_long_s1 | ing_early_s1 | ing_late_s1);

  always @(*) begin
    if (ing_short_s1) begin
      ing_pix_err_kind_s1 = MAL_SHORT_LINE;
    end else if (ing_long_s1) begin
      ing_pix_err_kind_s1 = MAL_LONG_LINE;
    end else if (ing_early_s1) begin
      ing_pix_err_kind_s1 = MAL_EARLY_EOF;
    end else begin
      ing_pix_err_kind_s1 = MAL_LATE_EOF;
    end
  end

  assign ing_missing_s1 = ing_valid_s1 & ~ing_sof_s1 & (ing_state_r == ST_IDLE);

  // Frame limit
  // The pixel that completes the first tile row would give the frame its
  // record. With four records still on their way to telemetry we drop the
  // frame there instead, before the encoder has a row of it, so that no
  // marker or decision queue can overflow and pair a record wrongly.
  assign ing_record_pixel_s1 = ing_x_last_s1 & (ing_px_y_s1 == FIRST_ROW_LAST_LINE);
  assign ing_overload_s1 = ing_checked_s1 & ~ing_pix_err_s1 & ing_record_pixel_s1 &
      (ing_flight_r == FLIGHT_FULL);
  assign ing_pass_s1 = ing_checked_s1 & ~ing_pix_err_s1 & ~ing_overload_s1;
  assign ing_record_gain_s1 = ing_pass_s1 & ing_record_pixel_s1;
  assign ing_done_s1 = ing_pass_s1 & ing_frame_last_s1;

  // Aborts of the frame in progress
  // An erroneous first pixel passes nothing on, so its frame needs no abort.
  assign ing_old_abort_s1 = ing_wdg_abort_s1 | ing_restart_s1 | (ing_pix_err_s1 & ~ing_start_s1) |
      ing_overload_s1;
  assign ing_record_s1 = |ing_y_r[PIX_COORD_W-1:TILE_SHIFT];

  // Error reports
  // A start of frame inside a frame can also fail its own checks, which
  // gives two errors for one pixel. The second waits in ing_err_pend_r and
  // goes out on the next cycle. Two errors need the checker in a frame, and
  // a held error means it is dropping, so one waiting slot is enough.
  assign ing_err_first_s1 = ing_restart_s1 | ing_pix_err_s1 | ing_missing_s1;
  assign ing_err_second_s1 = ing_restart_s1 & ing_pix_err_s1;

  always @(*) begin
    if (ing_restart_s1) begin
      ing_err_first_kind_s1 = MAL_SOF_IN_FRAME;
    end else if (ing_pix_err_s1) begin
      ing_err_first_kind_s1 = ing_pix_err_kind_s1;
    end else begin
      ing_err_first_kind_s1 = MAL_MISSING_SOF;
    end
  end

  // Next checker state
  always @(*) begin
    ing_state_next_s1 = ing_state_r;
    if (ing_pass_s1) begin
      ing_state_next_s1 = ing_done_s1 ? ST_IDLE : ST_FRAME;
    end else if (ing_pix_err_s1 | ing_missing_s1 | ing_wdg_abort_s1 | ing_overload_s1) begin
      ing_state_next_s1 = ST_DROP;
    end
  end

  // Checker state and counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_state_r         <= ST_IDLE;
      ing_x_r             <= {PIX_COORD_W{1'b0}};
      ing_y_r             <= {PIX_COORD_W{1'b0}};
      ing_err_pend_r      <= 1'b0;
      ing_err_pend_kind_r <= MAL_SOF_IN_FRAME;
      ing_err_valid_r     <= 1'b0;
      ing_err_kind_r      <= MAL_SOF_IN_FRAME;
      ing_frame_end_r     <= 1'b0;
      ing_sof_taken_r     <= 1'b0;
    end else if (!cfg_enable) begin
      ing_state_r     <= ST_IDLE;
      ing_x_r         <= {PIX_COORD_W{1'b0}};
      ing_y_r         <= {PIX_COORD_W{1'b0}};
      ing_err_pend_r  <= 1'b0;
      ing_err_valid_r <= 1'b0;
      ing_frame_end_r <= 1'b0;
      ing_sof_taken_r <= 1'b0;
    end else begin
      ing_state_r <= ing_state_next_s1;
      if (ing_pass_s1) begin
        ing_x_r <= ing_x_last_s1 ? {PIX_COORD_W{1'b0}} : ing_px_x_s1 + 1'b1;
        ing_y_r <= ing_x_last_s1 ? ing_px_y_s1 + 1'b1 : ing_px_y_s1;
      end

      ing_frame_end_r <= ing_done_s1 | (ing_old_abort_s1 & ing_record_s1);
      // Report only a swap request that this frame actually sampled. A
      // request written after the sample stays pending for the next frame.
      ing_sof_taken_r <= ing_pass_s1 & ing_start_s1 & ing_cfg_s1[FCFG_SWAP];

      if (ing_err_pend_r) begin
        ing_err_valid_r     <= 1'b1;
        ing_err_kind_r      <= ing_err_pend_kind_r;
        ing_err_pend_r      <= ing_err_first_s1;
        ing_err_pend_kind_r <= ing_err_first_kind_s1;
      end else begin
        ing_err_valid_r     <= ing_err_first_s1;
        ing_err_kind_r      <= ing_err_first_kind_s1;
        ing_err_pend_r      <= ing_err_second_s1;
        ing_err_pend_kind_r <= ing_pix_err_kind_s1;
      end
    end
  end

  // Records in flight, gained at the first tile row and released when
  // telemetry takes the frame's record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_flight_r   <= {FLIGHT_W{1'b0}};
      ing_overload_r <= 1'b0;
    end else if (!cfg_enable) begin
      ing_flight_r   <= {FLIGHT_W{1'b0}};
      ing_overload_r <= 1'b0;
    end else begin
      ing_flight_r <= ing_flight_r + {{(FLIGHT_W - 1) {1'b0}}, ing_record_gain_s1} -
          {{(FLIGHT_W - 1) {1'b0}}, tlm_frame_done & (ing_flight_r != {FLIGHT_W{1'b0}})};
      ing_overload_r <= ing_overload_s1;
    end
  end

  // Stage 2 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s2       <= 1'b0;
      ing_abort_s2       <= 1'b0;
      ing_abort_flags_s2 <= {FFLAG_W{1'b0}};
    end else begin
      ing_valid_s2                       <= ing_pass_s1 & cfg_enable;
      ing_abort_s2                       <= ing_old_abort_s1 & cfg_enable;
      ing_abort_flags_s2                 <= {FFLAG_W{1'b0}};
      ing_abort_flags_s2[FFLAG_WATCHDOG] <= ing_wdg_abort_s1;
      ing_abort_flags_s2[FFLAG_INGEST]   <= ~ing_wdg_abort_s1;
    end
  end

  always @(posedge clk) begin
    if (ing_pass_s1) begin
      ing_data_s2 <= ing_data_s1;
      ing_sof_s2  <= ing_start_s1;
      ing_eol_s2  <= ing_x_last_s1;
      ing_eof_s2  <= ing_frame_last_s1;
      ing_x_s2    <= ing_px_x_s1;
      ing_y_s2    <= ing_px_y_s1;
    end
    if (ing_pass_s1 & ing_start_s1) begin
      ing_cfg_s2 <= ing_cfg_s1;
    end
  end

  // Dead-pixel match
  genvar entry;
  generate
    for (entry = 0; entry < DEAD_ENTRIES; entry = entry + 1) begin : g_dead
      wire [DEAD_ENTRY_W-1:0] ing_entry;

      assign ing_entry = cfg_dead_table[entry*DEAD_ENTRY_W+:DEAD_ENTRY_W];
      assign ing_dead_hit_s2[entry] = ing_entry[DEAD_VALID_BIT] &
          (ing_x_s2 == ing_entry[DEAD_COLUMN_LSB+:PIX_COORD_W]) &
          (ing_entry[DEAD_WHOLE_BIT] | (ing_y_s2 == ing_entry[DEAD_ROW_LSB+:PIX_COORD_W]));
    end
  endgenerate

  assign ing_dead_s2 = |ing_dead_hit_s2;

  // Replacement and saturation
  // ing_data_s3 loads only with a pixel, so it still holds the corrected
  // value of the left neighbour when the next pixel of the line arrives.
  assign ing_corrected_s2 = !ing_dead_s2 ? ing_data_s2 :
      (ing_x_s2 == {PIX_COORD_W{1'b0}}) ? cfg_fill : ing_data_s3;
  assign ing_sat_s2 = ~ing_dead_s2 & (ing_data_s2 >= cfg_sat_level);

  // Stage 3 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s3       <= 1'b0;
      ing_abort_s3       <= 1'b0;
      ing_abort_flags_s3 <= {FFLAG_W{1'b0}};
    end else begin
      ing_valid_s3       <= ing_valid_s2 & cfg_enable;
      ing_abort_s3       <= ing_abort_s2 & cfg_enable;
      ing_abort_flags_s3 <= ing_abort_flags_s2;
    end
  end

  always @(posedge clk) begin
    if (ing_valid_s2) begin
      ing_data_s3 <= ing_corrected_s2;
      ing_sat_s3  <= ing_sat_s2;
      ing_sof_s3  <= ing_sof_s2;
      ing_eol_s3  <= ing_eol_s2;
      ing_eof_s3  <= ing_eof_s2;
    end
    if (ing_valid_s2 & ing_sof_s2) begin
      ing_cfg_s3 <= ing_cfg_s2;
    end
  end

  // Outputs
  assign ing_pix_valid    = ing_valid_s3;
  assign ing_pix_data     = ing_data_s3;
  assign ing_pix_sat      = ing_sat_s3;
  assign ing_pix_sof      = ing_sof_s3;
  assign ing_pix_eol      = ing_eol_s3;
  assign ing_pix_eof      = ing_eof_s3;
  assign ing_frame_cfg    = ing_cfg_s3;
  assign ing_abort        = ing_abort_s3;
  assign ing_abort_flags  = ing_abort_flags_s3;
  assign ing_frame_end    = ing_frame_end_r;
  assign ing_err_valid    = ing_err_valid_r;
  assign ing_err_kind     = ing_err_kind_r;
  assign ing_sof_taken    = ing_sof_taken_r;
  assign ing_in_frame     = ing_held_s1;
  assign ing_pix_accepted = ing_accepted_s1;
  assign ing_overload     = ing_overload_r;

endmodule
