// Conv2 weight memory of one channel, 64 rows with SECDED check bits in one
// single-port RAM. Conv2 streams all rows in order at a fixed latency, the
// host writes, reads and refills rows while the channel is idle, and a slow
// walk reads the rows in between. Every read is decoded, a corrected row is
// queued for one write-back, and an uncorrectable row is marked bad.
module mlg_enc_weights #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    cfg_weight_seed,
    hst_wcmd_write,
    hst_wcmd_read,
    hst_wcmd_fill,
    hst_wrow,
    hst_wdata,
    wt_rd_done,
    wt_rd_data,
    wt_rd_error,
    wt_busy,
    wt_error,
    wt_corrected_evt,
    wt_uncorr_evt,
    wt_tmr_fix,
    cv2_w_start,
    wt_row_valid,
    wt_row_data,
    wt_row_bad
);

  `include "mlg_params.vh"

  localparam SEED_W = 32;
  localparam FILL_COUNT_W = WEIGHT_ROW_SEL_W + 1;
  localparam [FILL_COUNT_W-1:0] FILL_ROWS = WEIGHT_ROWS;
  localparam [WEIGHT_ROW_SEL_W-1:0] FIRST_ROW = {WEIGHT_ROW_SEL_W{1'b0}};
  localparam [WEIGHT_ROW_SEL_W-1:0] LAST_ROW = {WEIGHT_ROW_SEL_W{1'b1}};
  localparam FILL_LOW_W = 2 * PRNG_W;
  localparam FILL_HIGH_W = MAP_W - FILL_LOW_W;
  localparam WALK_TIMER_W = 5;
  localparam [WALK_TIMER_W-1:0] WALK_DUE = {WALK_TIMER_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // Configuration and host commands
  input wire [SEED_W-1:0] cfg_weight_seed;
  input wire hst_wcmd_write;
  input wire hst_wcmd_read;
  input wire hst_wcmd_fill;
  input wire [WEIGHT_ROW_SEL_W-1:0] hst_wrow;
  input wire [WEIGHT_ROW_W-1:0] hst_wdata;
  output wire wt_rd_done;
  output wire [WEIGHT_ROW_W-1:0] wt_rd_data;
  output wire wt_rd_error;

  // Status and events
  output wire wt_busy;
  output wire wt_error;
  output wire wt_corrected_evt;
  output wire wt_uncorr_evt;
  output wire wt_tmr_fix;

  // Row stream to conv2
  input wire cv2_w_start;
  output wire wt_row_valid;
  output wire [WEIGHT_ROW_W-1:0] wt_row_data;
  output wire wt_row_bad;

  // Commands
  reg                         wt_cmd_write_r;
  reg                         wt_cmd_read_r;
  reg                         wt_cmd_wait_r;
  reg  [WEIGHT_ROW_SEL_W-1:0] wt_cmd_row_r;
  wire                        wt_cmd_pulse;

  // Fill
  reg                         wt_fill_active_r;
  reg  [    FILL_COUNT_W-1:0] wt_fill_count_r;
  reg                         wt_fill_have_r;
  reg  [          PRNG_W-1:0] wt_fill_state_r;
  wire                        wt_fill_next;
  wire [          PRNG_W-1:0] wt_fill_from;
  wire [          PRNG_W-1:0] wt_fill_r1;
  wire [          PRNG_W-1:0] wt_fill_r2;
  wire [          PRNG_W-1:0] wt_fill_r3;
  wire [WEIGHT_ROW_SEL_W-1:0] wt_fill_row;

  // Write-back queue, whose data register also stages fill rows
  reg                         wt_wb_valid_r;
  reg  [WEIGHT_ROW_SEL_W-1:0] wt_wb_row_r;
  reg  [    WEIGHT_ROW_W-1:0] wt_wb_data_r;
  wire                        wt_wb_load;
  wire                        wt_wb_cancel;

  // Stream and walk
  reg                         wt_stream_active_r;
  reg  [WEIGHT_ROW_SEL_W-1:0] wt_stream_row_r;
  reg  [    WALK_TIMER_W-1:0] wt_walk_timer_r;
  reg  [WEIGHT_ROW_SEL_W-1:0] wt_walk_row_r;
  wire                        wt_stream_restart;

  // Port use in this cycle
  wire                        wt_busy_state;
  wire                        wt_in_flight;
  wire                        wt_fill_write;
  wire                        wt_host_write;
  wire                        wt_host_read;
  wire                        wt_stream_read;
  wire                        wt_wb_write;
  wire                        wt_walk_read;
  wire                        wt_read;
  wire [WEIGHT_ROW_SEL_W-1:0] wt_stream_addr;
  wire [WEIGHT_ROW_SEL_W-1:0] wt_addr;
  wire [    WEIGHT_ROW_W-1:0] wt_wr_data;
  wire [  WEIGHT_CHECK_W-1:0] wt_wr_check;
  wire [   WEIGHT_CODE_W-1:0] wt_ram_rdata;

  // Read pipeline
  reg                         wt_rd_valid_s1;
  reg                         wt_rd_stream_s1;
  reg                         wt_rd_host_s1;
  reg  [WEIGHT_ROW_SEL_W-1:0] wt_rd_row_s1;
  reg                         wt_rd_valid_s2;
  reg                         wt_rd_stream_s2;
  reg                         wt_rd_host_s2;
  reg  [WEIGHT_ROW_SEL_W-1:0] wt_rd_row_s2;
  reg  [   WEIGHT_CODE_W-1:0] wt_rd_code_s2;
  reg                         wt_rd_valid_s3;
  reg                         wt_rd_stream_s3;
  reg                         wt_rd_host_s3;
  reg  [WEIGHT_ROW_SEL_W-1:0] wt_rd_row_s3;
  reg  [    WEIGHT_ROW_W-1:0] wt_rd_data_s3;
  reg                         wt_rd_corrected_s3;
  reg                         wt_rd_uncorr_s3;
  wire [  WEIGHT_CHECK_W-1:0] wt_rd_recheck;
  wire [  WEIGHT_CHECK_W-1:0] wt_rd_syndrome;
  wire [    WEIGHT_ROW_W-1:0] wt_rd_fixed;
  wire                        wt_rd_corrected;
  wire                        wt_rd_uncorr;

  // Outcome of a decoded read
  wire                        wt_found;
  wire                        wt_found_single;
  wire                        wt_found_bad;
  reg                         wt_corrected_evt_r;
  reg                         wt_uncorr_evt_r;

  // Bad-row mask
  wire [     WEIGHT_ROWS-1:0] wt_bad_q;
  wire                        wt_bad_wr_en;
  wire [     WEIGHT_ROWS-1:0] wt_bad_wr_data;
  wire [     WEIGHT_ROWS-1:0] wt_found_row_bit;
  wire [     WEIGHT_ROWS-1:0] wt_host_row_bit;

  // Host commands. Every read still in flight at a command is dropped, so
  // nothing read before a WRITE or FILL can queue or mark a row after it.
  assign wt_cmd_pulse = hst_wcmd_write | hst_wcmd_read | hst_wcmd_fill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_cmd_write_r <= 1'b0;
      wt_cmd_read_r  <= 1'b0;
      wt_cmd_wait_r  <= 1'b0;
      wt_cmd_row_r   <= FIRST_ROW;
    end else begin
      wt_cmd_write_r <= hst_wcmd_write;
      wt_cmd_read_r  <= hst_wcmd_read;
      if (hst_wcmd_read) begin
        wt_cmd_wait_r <= 1'b1;
      end else if (wt_rd_done) begin
        wt_cmd_wait_r <= 1'b0;
      end
      if (wt_cmd_pulse) begin
        wt_cmd_row_r <= hst_wrow;
      end
    end
  end

  assign wt_busy_state = wt_fill_active_r | wt_cmd_write_r | wt_cmd_read_r | wt_cmd_wait_r;
  assign wt_busy = wt_busy_state | wt_cmd_pulse;

  // The fill generates one row per cycle and writes it in the next. After
  // reset it starts from the reset value of the seed register.
  assign wt_fill_next = wt_fill_active_r & (wt_fill_count_r != FILL_ROWS);
  assign wt_fill_from = (wt_fill_count_r == {FILL_COUNT_W{1'b0}}) ? {~cfg_weight_seed, cfg_weight_seed} :
      wt_fill_state_r;
  assign wt_fill_row = wt_fill_count_r[WEIGHT_ROW_SEL_W-1:0] - 1'b1;

  mlg_prng_step #(
      .STEPS(1)
  ) u_fill_step1 (
      .prng_in (wt_fill_from),
      .prng_out(wt_fill_r1)
  );

  mlg_prng_step #(
      .STEPS(1)
  ) u_fill_step2 (
      .prng_in (wt_fill_r1),
      .prng_out(wt_fill_r2)
  );

  mlg_prng_step #(
      .STEPS(1)
  ) u_fill_step3 (
      .prng_in (wt_fill_r2),
      .prng_out(wt_fill_r3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_fill_active_r <= 1'b1;
      wt_fill_count_r  <= {FILL_COUNT_W{1'b0}};
      wt_fill_have_r   <= 1'b0;
    end else if (hst_wcmd_fill) begin
      wt_fill_active_r <= 1'b1;
      wt_fill_count_r  <= {FILL_COUNT_W{1'b0}};
      wt_fill_have_r   <= 1'b0;
    end else if (wt_fill_active_r) begin
      wt_fill_have_r <= wt_fill_next;
      if (wt_fill_next) begin
        wt_fill_count_r <= wt_fill_count_r + 1'b1;
      end else if (wt_fill_have_r) begin
        wt_fill_active_r <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wt_fill_next) begin
      wt_fill_state_r <= wt_fill_r3;
    end
  end

  // Write-back queue
  assign wt_wb_load   = wt_found_single & ~wt_wb_valid_r;
  assign wt_wb_cancel = hst_wcmd_fill | (hst_wcmd_write & (hst_wrow == wt_wb_row_r));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_wb_valid_r <= 1'b0;
      wt_wb_row_r   <= FIRST_ROW;
    end else if (wt_wb_cancel | wt_wb_write) begin
      wt_wb_valid_r <= 1'b0;
    end else if (wt_wb_load) begin
      wt_wb_valid_r <= 1'b1;
      wt_wb_row_r   <= wt_rd_row_s3;
    end
  end

  always @(posedge clk) begin
    if (wt_fill_next) begin
      wt_wb_data_r <= {FILL_T2, wt_fill_r3[FILL_HIGH_W-1:0], wt_fill_r2, wt_fill_r1};
    end else if (wt_wb_load) begin
      wt_wb_data_r <= wt_rd_data_s3;
    end
  end

  // Stream. A new start abandons a stream in progress and hides its rows
  // still in the pipeline, and a command ends it.
  assign wt_stream_restart = cv2_w_start & ~wt_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_stream_active_r <= 1'b0;
      wt_stream_row_r    <= FIRST_ROW;
    end else if (wt_cmd_pulse) begin
      wt_stream_active_r <= 1'b0;
    end else if (wt_stream_read) begin
      wt_stream_active_r <= wt_stream_restart | (wt_stream_row_r != LAST_ROW);
      wt_stream_row_r    <= wt_stream_addr + 1'b1;
    end
  end

  // Walk, one read every 32 cycles at most
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_walk_timer_r <= {WALK_TIMER_W{1'b0}};
      wt_walk_row_r   <= FIRST_ROW;
    end else if (wt_walk_read) begin
      wt_walk_timer_r <= {WALK_TIMER_W{1'b0}};
      wt_walk_row_r   <= wt_walk_row_r + 1'b1;
    end else if (wt_walk_timer_r != WALK_DUE) begin
      wt_walk_timer_r <= wt_walk_timer_r + 1'b1;
    end
  end

  // Commands and the fill own the port while busy, and otherwise the stream
  // comes first. A write-back waits until no read is in flight, because such
  // a read would find the old error again after the queue has emptied.
  assign wt_in_flight = wt_rd_valid_s1 | wt_rd_valid_s2;
  assign wt_fill_write = wt_fill_have_r;
  assign wt_host_write = wt_cmd_write_r;
  assign wt_host_read = wt_cmd_read_r;
  assign wt_stream_read = (cv2_w_start | wt_stream_active_r) & ~wt_busy;
  assign wt_wb_write = wt_wb_valid_r & ~wt_busy & ~wt_stream_read & ~wt_in_flight;
  assign wt_walk_read = (wt_walk_timer_r == WALK_DUE) & ~wt_busy & ~wt_stream_read & ~wt_wb_write;
  assign wt_read = wt_host_read | wt_stream_read | wt_walk_read;

  assign wt_stream_addr = cv2_w_start ? FIRST_ROW : wt_stream_row_r;
  assign wt_addr = wt_fill_write ? wt_fill_row :
      (wt_host_write | wt_host_read) ? wt_cmd_row_r :
      wt_stream_read ? wt_stream_addr :
      wt_wb_write ? wt_wb_row_r : wt_walk_row_r;
  assign wt_wr_data = wt_host_write ? hst_wdata : wt_wb_data_r;

  mlg_secded_enc #(
      .DATA_W (WEIGHT_ROW_W),
      .CHECK_W(WEIGHT_CHECK_W)
  ) u_wr_ecc (
      .enc_data (wt_wr_data),
      .enc_check(wt_wr_check)
  );

  mlg_ram_1p #(
      .DEPTH (WEIGHT_ROWS),
      .WIDTH (WEIGHT_CODE_W),
      .ADDR_W(WEIGHT_ROW_SEL_W)
  ) u_weight_ram (
      .clk      (clk),
      .ram_ce   (wt_read | wt_fill_write | wt_host_write | wt_wb_write),
      .ram_we   (wt_fill_write | wt_host_write | wt_wb_write),
      .ram_addr (wt_addr),
      .ram_wdata({wt_wr_check, wt_wr_data}),
      .ram_rdata(wt_ram_rdata)
  );

  // Read stage 1, data at the macro output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_rd_valid_s1  <= 1'b0;
      wt_rd_stream_s1 <= 1'b0;
      wt_rd_host_s1   <= 1'b0;
      wt_rd_row_s1    <= FIRST_ROW;
    end else begin
      wt_rd_valid_s1  <= wt_read;
      wt_rd_stream_s1 <= wt_stream_read;
      wt_rd_host_s1   <= wt_host_read;
      wt_rd_row_s1    <= wt_addr;
    end
  end

  // Read stage 2, codeword in a register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_rd_valid_s2  <= 1'b0;
      wt_rd_stream_s2 <= 1'b0;
      wt_rd_host_s2   <= 1'b0;
      wt_rd_row_s2    <= FIRST_ROW;
    end else begin
      wt_rd_valid_s2  <= wt_rd_valid_s1 & ~wt_cmd_pulse;
      wt_rd_stream_s2 <= wt_rd_stream_s1 & ~wt_cmd_pulse & ~wt_stream_restart;
      wt_rd_host_s2   <= wt_rd_host_s1 & ~wt_cmd_pulse;
      wt_rd_row_s2    <= wt_rd_row_s1;
    end
  end

  always @(posedge clk) begin
    wt_rd_code_s2 <= wt_ram_rdata;
  end

  // Decode
  mlg_secded_enc #(
      .DATA_W (WEIGHT_ROW_W),
      .CHECK_W(WEIGHT_CHECK_W)
  ) u_rd_ecc (
      .enc_data (wt_rd_code_s2[WEIGHT_ROW_W-1:0]),
      .enc_check(wt_rd_recheck)
  );

  assign wt_rd_syndrome = wt_rd_recheck ^ wt_rd_code_s2[WEIGHT_CODE_W-1:WEIGHT_ROW_W];

  mlg_secded_dec #(
      .DATA_W (WEIGHT_ROW_W),
      .CHECK_W(WEIGHT_CHECK_W)
  ) u_rd_dec (
      .dec_data         (wt_rd_code_s2[WEIGHT_ROW_W-1:0]),
      .dec_syndrome     (wt_rd_syndrome),
      .dec_fixed_data   (wt_rd_fixed),
      .dec_corrected    (wt_rd_corrected),
      .dec_uncorrectable(wt_rd_uncorr)
  );

  // Read stage 3, decoded row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_rd_valid_s3     <= 1'b0;
      wt_rd_stream_s3    <= 1'b0;
      wt_rd_host_s3      <= 1'b0;
      wt_rd_row_s3       <= FIRST_ROW;
      wt_rd_corrected_s3 <= 1'b0;
      wt_rd_uncorr_s3    <= 1'b0;
    end else begin
      wt_rd_valid_s3     <= wt_rd_valid_s2 & ~wt_cmd_pulse;
      wt_rd_stream_s3    <= wt_rd_stream_s2 & ~wt_cmd_pulse & ~wt_stream_restart;
      wt_rd_host_s3      <= wt_rd_host_s2 & ~wt_cmd_pulse;
      wt_rd_row_s3       <= wt_rd_row_s2;
      wt_rd_corrected_s3 <= wt_rd_valid_s2 & wt_rd_corrected;
      wt_rd_uncorr_s3    <= wt_rd_valid_s2 & wt_rd_uncorr;
    end
  end

  always @(posedge clk) begin
    wt_rd_data_s3 <= wt_rd_fixed;
  end

  // Outcome. A read that lands in the cycle of a command pulse is dropped.
  assign wt_found = wt_rd_valid_s3 & ~wt_cmd_pulse;
  assign wt_found_single = wt_found & wt_rd_corrected_s3;
  assign wt_found_bad = wt_found & wt_rd_uncorr_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_corrected_evt_r <= 1'b0;
      wt_uncorr_evt_r    <= 1'b0;
    end else begin
      wt_corrected_evt_r <= wt_wb_load;
      wt_uncorr_evt_r    <= wt_found_bad & ~(|(wt_bad_q & wt_found_row_bit));
    end
  end

  // Bad-row mask
  assign wt_found_row_bit = {{(WEIGHT_ROWS - 1) {1'b0}}, 1'b1} << wt_rd_row_s3;
  assign wt_host_row_bit = {{(WEIGHT_ROWS - 1) {1'b0}}, 1'b1} << hst_wrow;
  assign wt_bad_wr_en = hst_wcmd_fill | hst_wcmd_write | wt_found_bad;
  assign wt_bad_wr_data = hst_wcmd_fill ? {WEIGHT_ROWS{1'b0}} :
      hst_wcmd_write ? (wt_bad_q & ~wt_host_row_bit) : (wt_bad_q | wt_found_row_bit);

  mlg_tmr_reg #(
      .WIDTH      (WEIGHT_ROWS),
      .RESET_VALUE({WEIGHT_ROWS{1'b0}})
  ) u_bad_tmr (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (wt_bad_wr_en),
      .tmr_wr_data(wt_bad_wr_data),
      .tmr_q      (wt_bad_q),
      .tmr_fix    (wt_tmr_fix)
  );

  // Outputs
  assign wt_row_valid = wt_rd_stream_s3;
  assign wt_row_data = wt_rd_data_s3;
  assign wt_row_bad = wt_rd_stream_s3 & wt_rd_uncorr_s3;
  assign wt_rd_done = wt_rd_host_s3;
  assign wt_rd_data = wt_rd_data_s3;
  assign wt_rd_error = wt_rd_host_s3 & wt_rd_uncorr_s3;
  assign wt_error = |wt_bad_q;
  assign wt_corrected_evt = wt_corrected_evt_r;
  assign wt_uncorr_evt = wt_uncorr_evt_r;

endmodule
