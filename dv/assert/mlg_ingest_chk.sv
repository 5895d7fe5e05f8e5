// Assertions bound into every mlg_ingest instance
module mlg_ingest_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pix_tready,
    input logic       cfg_enable,
    input logic       hst_wdg_fire,
    input logic       ing_pix_valid,
    input logic       ing_pix_sof,
    input logic       ing_pix_eol,
    input logic       ing_pix_eof,
    input logic       ing_abort,
    input logic [2:0] ing_abort_flags,
    input logic       ing_frame_end,
    input logic       ing_err_valid,
    input logic [2:0] ing_err_kind,
    input logic       ing_sof_taken,
    input logic [1:0] ing_state_r,
    input logic [9:0] ing_x_r,
    input logic [9:0] ing_y_r,
    input logic [9:0] ing_last_x_r,
    input logic [9:0] ing_last_y_r,
    input logic       ing_err_pend_r,
    input logic       ing_err_second_s1,
    input logic [2:0] ing_flight_r
);

  localparam logic [1:0] ST_FRAME = 2'd1;
  localparam logic [1:0] ST_DROP = 2'd2;
  localparam logic [2:0] MAL_SOF_IN_FRAME = 3'd0;
  localparam logic [2:0] MAL_LAST = 3'd5;
  localparam logic [2:0] FLAG_WATCHDOG = 3'b010;
  localparam logic [2:0] FLAG_INGEST = 3'b100;
  // A frame with a record holds at least one tile row of 16x16 pixels
  localparam int RECORD_PIXELS = 256;

  // The first edge still sees the random start state, because an
  // asynchronous reset that is already low at time zero has no edge.
  bit chk_started = 1'b0;
  always @(posedge clk) chk_started <= 1'b1;

  // Ready is low in reset and high from the first edge after release
  a_ready_reset :
  assert property (@(posedge clk) chk_started && !rst_n |-> !pix_tready);
  a_ready_run :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> pix_tready);

  // State encoding and position limits
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ing_state_r != 2'd3);
  a_x_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) ing_state_r == ST_FRAME |-> ing_x_r <= ing_last_x_r);
  a_y_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) ing_state_r == ST_FRAME |-> ing_y_r <= ing_last_y_r);

  // One waiting error at most, and only while dropping
  a_pend_dropping :
  assert property (@(posedge clk) disable iff (!rst_n) ing_err_pend_r |-> ing_state_r == ST_DROP);
  a_pend_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ing_err_pend_r |-> !ing_err_second_s1);

  // Output codes
  a_err_kind :
  assert property (@(posedge clk) disable iff (!rst_n) ing_err_valid |-> ing_err_kind <= MAL_LAST);
  a_abort_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_abort |-> ing_abort_flags == FLAG_WATCHDOG || ing_abort_flags == FLAG_INGEST);
  a_eof_with_eol :
  assert property (@(posedge clk) disable iff (!rst_n) ing_pix_valid && ing_pix_eof |-> ing_pix_eol);
  a_sof_not_eol :
  assert property (@(posedge clk) disable iff (!rst_n) ing_pix_valid && ing_pix_sof |-> !ing_pix_eol);

  // An abort shares its cycle only with the first pixel of the next frame
  a_abort_with_sof :
  assert property (@(posedge clk) disable iff (!rst_n) ing_abort && ing_pix_valid |-> ing_pix_sof);

  // A watchdog fire cuts the frame in progress with the watchdog flag, and a
  // start of frame beside it is no SOF_IN_FRAME error
  a_wdg_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_wdg_fire && ing_state_r == ST_FRAME && cfg_enable ##1 cfg_enable |=>
      ing_abort && ing_abort_flags == FLAG_WATCHDOG);
  a_wdg_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_wdg_fire && ing_state_r == ST_FRAME && cfg_enable |=>
      !(ing_err_valid && ing_err_kind == MAL_SOF_IN_FRAME));

  // The cycle of a fire is not counted, so fires are never back to back
  a_wdg_single :
  assert property (@(posedge clk) disable iff (!rst_n) hst_wdg_fire |=> !hst_wdg_fire);

  // A disabled channel is silent
  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_enable |=> !ing_pix_valid && !ing_abort && !ing_frame_end && !ing_err_valid && !ing_sof_taken);

  // Frame ends with a record are a tile row apart, which bounds the
  // token decisions waiting in telemetry
  // records in flight never pass the queue depths behind them
  a_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ing_flight_r <= 3'd4);

  a_frame_end_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_frame_end |=> !ing_frame_end [* (RECORD_PIXELS - 1)]);

endmodule

bind mlg_ingest mlg_ingest_chk u_ingest_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pix_tready       (pix_tready),
    .cfg_enable       (cfg_enable),
    .hst_wdg_fire     (hst_wdg_fire),
    .ing_pix_valid    (ing_pix_valid),
    .ing_pix_sof      (ing_pix_sof),
    .ing_pix_eol      (ing_pix_eol),
    .ing_pix_eof      (ing_pix_eof),
    .ing_abort        (ing_abort),
    .ing_abort_flags  (ing_abort_flags),
    .ing_frame_end    (ing_frame_end),
    .ing_err_valid    (ing_err_valid),
    .ing_err_kind     (ing_err_kind),
    .ing_sof_taken    (ing_sof_taken),
    .ing_state_r      (ing_state_r),
    .ing_x_r          (ing_x_r),
    .ing_y_r          (ing_y_r),
    .ing_last_x_r     (ing_last_x_r),
    .ing_last_y_r     (ing_last_y_r),
    .ing_err_pend_r   (ing_err_pend_r),
    .ing_err_second_s1(ing_err_second_s1),
    .ing_flight_r     (ing_flight_r)
);
