// Assertions for the conv2 weight memory

module mlg_enc_weights_chk #(
    parameter ROWS         = 64,
    parameter ROW_SEL_W    = 6,
    parameter CMD_MAX      = 8,
    parameter FILL_MAX     = 80,
    parameter WALK_MAX     = 8192,
    parameter STREAM_DELAY = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 hst_wcmd_write,
    input logic                 hst_wcmd_read,
    input logic                 hst_wcmd_fill,
    input logic [ROW_SEL_W-1:0] hst_wrow,
    input logic                 cv2_w_start,
    input logic                 wt_busy,
    input logic                 wt_busy_state,
    input logic                 wt_fill_active,
    input logic                 wt_rd_done,
    input logic                 wt_row_valid,
    input logic                 wt_error,
    input logic                 wt_corrected_evt,
    input logic                 wt_uncorr_evt,
    input logic                 wt_fill_write,
    input logic                 wt_host_write,
    input logic                 wt_host_read,
    input logic                 wt_stream_read,
    input logic                 wt_wb_write,
    input logic                 wt_walk_read,
    input logic                 wt_in_flight,
    input logic                 wt_wb_valid,
    input logic [ROW_SEL_W-1:0] wt_wb_row,
    input logic [ROW_SEL_W-1:0] wt_addr
);

  logic cmd_pulse;
  assign cmd_pulse = hst_wcmd_write | hst_wcmd_read | hst_wcmd_fill;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Host and conv2 keep the rules of the register block
  a_one_command :
  assert property ($onehot0({hst_wcmd_write, hst_wcmd_read, hst_wcmd_fill}));
  a_command_when_idle :
  assert property (cmd_pulse |-> !wt_busy_state);
  a_no_stream_while_busy :
  assert property (cv2_w_start |-> !wt_busy);

  // Commands and fill end in time, and a READ answers while busy
  a_busy_from_pulse :
  assert property (cmd_pulse |-> wt_busy);
  a_write_time :
  assert property (hst_wcmd_write |-> ##[1:CMD_MAX] !wt_busy_state);
  a_read_time :
  assert property (hst_wcmd_read |-> ##[1:CMD_MAX-1] wt_rd_done);
  a_read_done_busy :
  assert property (wt_rd_done |-> wt_busy);
  a_fill_time :
  assert property (hst_wcmd_fill |-> ##[1:FILL_MAX] !wt_busy_state);

  // One use of the port per cycle, and no write-back over a read in flight
  a_one_port_use :
  assert property ($onehot0(
      {wt_fill_write, wt_host_write, wt_host_read, wt_stream_read, wt_wb_write, wt_walk_read}
  ));
  a_writeback_alone :
  assert property (wt_wb_write |-> !wt_busy && !wt_in_flight);
  a_commands_own_port :
  assert property (wt_fill_write || wt_host_write || wt_host_read |-> wt_busy_state);

  // Stream rows come at a fixed delay after their reads
  a_stream_delay :
  assert property (cv2_w_start && !wt_busy ##1 (!cv2_w_start && !cmd_pulse) [* STREAM_DELAY - 1]
      |=> wt_row_valid);
  a_row_from_stream :
  assert property (wt_row_valid |-> $past(wt_stream_read, STREAM_DELAY));

  // Queue and bad-row mask
  a_corrected_queued :
  assert property (wt_corrected_evt |-> wt_wb_valid);
  a_uncorr_marks :
  assert property (wt_uncorr_evt |-> wt_error);
  a_fill_clears :
  assert property (hst_wcmd_fill |=> !wt_error && !wt_wb_valid);
  a_write_cancels :
  assert property (hst_wcmd_write && wt_wb_valid && hst_wrow == wt_wb_row |=> !wt_wb_valid);

  // The reset fill ends in time
  int reset_fill_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_fill_cycles <= 0;
    end else if (reset_fill_cycles >= 0) begin
      reset_fill_cycles <= wt_fill_active ? reset_fill_cycles + 1 : -1;
      a_reset_fill_time : assert (reset_fill_cycles < FILL_MAX);
    end
  end

  // Every row is read within the walk bound of cycles without a command
  int row_age[ROWS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < ROWS; row++) row_age[row] <= 0;
    end else begin
      for (int row = 0; row < ROWS; row++) begin
        if (wt_busy || ((wt_stream_read || wt_walk_read) && wt_addr == row)) row_age[row] <= 0;
        else row_age[row] <= row_age[row] + 1;
        a_walk_bound : assert (row_age[row] < WALK_MAX);
      end
    end
  end

endmodule

bind mlg_enc_weights mlg_enc_weights_chk #(
    .ROWS     (WEIGHT_ROWS),
    .ROW_SEL_W(WEIGHT_ROW_SEL_W),
    .CMD_MAX  (WEIGHT_CMD_MAX_CYCLES),
    .FILL_MAX (WEIGHT_FILL_MAX_CYCLES),
    .WALK_MAX (WEIGHT_WALK_MAX_CYCLES)
) u_enc_weights_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .hst_wcmd_write  (hst_wcmd_write),
    .hst_wcmd_read   (hst_wcmd_read),
    .hst_wcmd_fill   (hst_wcmd_fill),
    .hst_wrow        (hst_wrow),
    .cv2_w_start     (cv2_w_start),
    .wt_busy         (wt_busy),
    .wt_busy_state   (wt_busy_state),
    .wt_fill_active  (wt_fill_active_r),
    .wt_rd_done      (wt_rd_done),
    .wt_row_valid    (wt_row_valid),
    .wt_error        (wt_error),
    .wt_corrected_evt(wt_corrected_evt),
    .wt_uncorr_evt   (wt_uncorr_evt),
    .wt_fill_write   (wt_fill_write),
    .wt_host_write   (wt_host_write),
    .wt_host_read    (wt_host_read),
    .wt_stream_read  (wt_stream_read),
    .wt_wb_write     (wt_wb_write),
    .wt_walk_read    (wt_walk_read),
    .wt_in_flight    (wt_in_flight),
    .wt_wb_valid     (wt_wb_valid_r),
    .wt_wb_row       (wt_wb_row_r),
    .wt_addr         (wt_addr)
);
