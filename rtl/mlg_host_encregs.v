// Encoder register block of one channel: conv1 kernels and thresholds, the
// weight seed and the indirect access to the conv2 weight rows. Writes arrive
// already checked by the APB front end, which refuses them while the channel
// is enabled, busy or weight busy. Configuration is held in triplicated
// registers, while the staged row is plain flip-flops that a READ result
// also loads. A command write leaves as a one-cycle pulse on the next cycle.
module mlg_host_encregs #(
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
    hst_weight_busy,
    hst_tmr_fix_cnt,
    enc_wread_done,
    enc_wread_data,
    enc_wread_error,
    enc_weight_busy,
    enc_weight_error,
    enc_wcorrected_evt,
    enc_wuncorr_evt,
    enc_parity_evt,
    hst_conv1_kernels,
    hst_conv1_thresh,
    hst_weight_seed,
    hst_wcmd_write,
    hst_wcmd_read,
    hst_wcmd_fill,
    hst_wrow,
    hst_wdata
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
  output wire [REG_DATA_W-1:0] hst_rd_data;
  output wire hst_weight_busy;
  output wire [CH_FIX_W-1:0] hst_tmr_fix_cnt;

  // Weight memory results and events
  input wire enc_wread_done;
  input wire [WEIGHT_ROW_W-1:0] enc_wread_data;
  input wire enc_wread_error;
  input wire enc_weight_busy;
  input wire enc_weight_error;
  input wire enc_wcorrected_evt;
  input wire enc_wuncorr_evt;
  input wire enc_parity_evt;

  // Encoder configuration and commands
  output wire [CONV1_KERNELS_W-1:0] hst_conv1_kernels;
  output wire [CONV1_THRESH_W-1:0] hst_conv1_thresh;
  output wire [PRNG_SEED_W-1:0] hst_weight_seed;
  output wire hst_wcmd_write;
  output wire hst_wcmd_read;
  output wire hst_wcmd_fill;
  output wire [WEIGHT_ROW_SEL_W-1:0] hst_wrow;
  output wire [WEIGHT_ROW_W-1:0] hst_wdata;

  // Register words of the block, offset / 4
  localparam WORD_SEL_W = CH_BLOCK_SHIFT - 2;
  localparam KERNEL_REGS = CONV1_FILTERS / 2;
  localparam KERNEL_W = 2 * CONV1_TAPS;
  localparam [WORD_SEL_W-1:0] KERNEL_WORD = REG_ENC_CONV1_KERNEL[CH_BLOCK_SHIFT-1:2];
  localparam [WORD_SEL_W-1:0] THRESH_WORD = REG_ENC_CONV1_THRESH[CH_BLOCK_SHIFT-1:2];
  localparam [WORD_SEL_W-1:0] SEED_WORD = REG_ENC_WEIGHT_SEED[CH_BLOCK_SHIFT-1:2];
  localparam [WORD_SEL_W-1:0] ROW_WORD = REG_ENC_WEIGHT_ROW[CH_BLOCK_SHIFT-1:2];
  localparam [WORD_SEL_W-1:0] DATA_WORD = REG_ENC_WEIGHT_DATA[CH_BLOCK_SHIFT-1:2];
  localparam [WORD_SEL_W-1:0] CMD_WORD = REG_ENC_WEIGHT_CMD[CH_BLOCK_SHIFT-1:2];
  localparam [WORD_SEL_W-1:0] STATUS_WORD = REG_ENC_WEIGHT_STATUS[CH_BLOCK_SHIFT-1:2];
  localparam [WORD_SEL_W-1:0] ECC_WORD = REG_ENC_WEIGHT_ECC[CH_BLOCK_SHIFT-1:2];
  localparam [WORD_SEL_W-1:0] ERRORS_WORD = REG_ENC_ERRORS[CH_BLOCK_SHIFT-1:2];
  localparam NUM_WORDS = ERRORS_WORD + 1'b1;
  localparam BLOCK_WORDS = 1 << WORD_SEL_W;

  localparam [PRNG_SEED_W-1:0] WEIGHT_SEED_CH_RESET = WEIGHT_SEED_RESET + CHANNEL;

  // Triplicated registers
  localparam NUM_TMR = KERNEL_REGS + CONV1_FILTERS + 2;
  localparam TMR_KERNEL0 = 0;
  localparam TMR_THRESH0 = KERNEL_REGS;
  localparam TMR_SEED = TMR_THRESH0 + CONV1_FILTERS;
  localparam TMR_ROW = TMR_SEED + 1;

  // Counters
  localparam NUM_COUNTERS = 3;
  localparam CNT_CORRECTED = 0;
  localparam CNT_UNCORRECTABLE = 1;
  localparam CNT_PARITY = 2;

  // Word select. Reads see the raw APB offset, so an unaligned one reads zero.
  wire hst_wr_aligned = hst_wr_offset[1:0] == 2'b00;
  wire [WORD_SEL_W-1:0] hst_wr_word = hst_wr_offset[CH_BLOCK_SHIFT-1:2];
  wire hst_rd_aligned = hst_rd_offset[1:0] == 2'b00;
  wire [WORD_SEL_W-1:0] hst_rd_word = hst_rd_offset[CH_BLOCK_SHIFT-1:2];
  wire hst_wr_block = hst_wr_en & hst_wr_aligned;
  wire [NUM_TMR-1:0] hst_tmr_fix;
  wire [BLOCK_WORDS*REG_DATA_W-1:0] hst_words;

  // Conv1 kernels, two filters per register
  genvar index;
  generate
    for (index = 0; index < KERNEL_REGS; index = index + 1) begin : g_kernel
      localparam [WORD_SEL_W-1:0] WORD = KERNEL_WORD + index;

      wire [KERNEL_W-1:0] hst_kernel_q;

      mlg_tmr_reg #(
          .WIDTH      (KERNEL_W),
          .RESET_VALUE(CONV1_KERNELS_RESET[index*KERNEL_W+:KERNEL_W])
      ) u_kernel (
          .clk(clk),
          .rst_n(rst_n),
          .tmr_wr_en(hst_wr_block & (hst_wr_word == WORD)),
          .tmr_wr_data({
            hst_wr_data[KERNEL_HIGH_LSB+:CONV1_TAPS], hst_wr_data[KERNEL_LOW_LSB+:CONV1_TAPS]
          }),
          .tmr_q(hst_kernel_q),
          .tmr_fix(hst_tmr_fix[TMR_KERNEL0+index])
      );

      assign hst_conv1_kernels[index*KERNEL_W+:KERNEL_W] = hst_kernel_q;
      assign hst_words[WORD*REG_DATA_W+:REG_DATA_W] = {
        {(REG_DATA_W - KERNEL_HIGH_LSB - CONV1_TAPS) {1'b0}},
        hst_kernel_q[CONV1_TAPS+:CONV1_TAPS],
        {(KERNEL_HIGH_LSB - KERNEL_LOW_LSB - CONV1_TAPS) {1'b0}},
        hst_kernel_q[0+:CONV1_TAPS]
      };
    end

    // Conv1 thresholds
    for (index = 0; index < CONV1_FILTERS; index = index + 1) begin : g_thresh
      localparam [WORD_SEL_W-1:0] WORD = THRESH_WORD + index;

      wire [CONV1_RESP_W-1:0] hst_thresh_q;

      mlg_tmr_reg #(
          .WIDTH      (CONV1_RESP_W),
          .RESET_VALUE({CONV1_RESP_W{1'b0}})
      ) u_thresh (
          .clk        (clk),
          .rst_n      (rst_n),
          .tmr_wr_en  (hst_wr_block & (hst_wr_word == WORD)),
          .tmr_wr_data(hst_wr_data[CONV1_RESP_W-1:0]),
          .tmr_q      (hst_thresh_q),
          .tmr_fix    (hst_tmr_fix[TMR_THRESH0+index])
      );

      assign hst_conv1_thresh[index*CONV1_RESP_W+:CONV1_RESP_W] = hst_thresh_q;
      assign hst_words[WORD*REG_DATA_W+:REG_DATA_W] = {
        {(REG_DATA_W - CONV1_RESP_W) {1'b0}}, hst_thresh_q
      };
    end
  endgenerate

  // Fill seed and command row
  mlg_tmr_reg #(
      .WIDTH      (PRNG_SEED_W),
      .RESET_VALUE(WEIGHT_SEED_CH_RESET)
  ) u_weight_seed (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_block & (hst_wr_word == SEED_WORD)),
      .tmr_wr_data(hst_wr_data[PRNG_SEED_W-1:0]),
      .tmr_q      (hst_weight_seed),
      .tmr_fix    (hst_tmr_fix[TMR_SEED])
  );

  mlg_tmr_reg #(
      .WIDTH      (WEIGHT_ROW_SEL_W),
      .RESET_VALUE({WEIGHT_ROW_SEL_W{1'b0}})
  ) u_weight_row (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_block & (hst_wr_word == ROW_WORD)),
      .tmr_wr_data(hst_wr_data[WEIGHT_ROW_SEL_W-1:0]),
      .tmr_q      (hst_wrow),
      .tmr_fix    (hst_tmr_fix[TMR_ROW])
  );

  assign hst_words[SEED_WORD*REG_DATA_W+:REG_DATA_W] = hst_weight_seed;
  assign hst_words[ROW_WORD*REG_DATA_W+:REG_DATA_W] = {
    {(REG_DATA_W - WEIGHT_ROW_SEL_W) {1'b0}}, hst_wrow
  };

  // Staged row
  // A READ result replaces the whole row. The front end refuses writes while
  // a command runs, so a result and a host write never meet.
  generate
    for (index = 0; index < WEIGHT_DATA_WORDS; index = index + 1) begin : g_data
      localparam [WORD_SEL_W-1:0] WORD = DATA_WORD + index;
      localparam LSB = index * REG_DATA_W;
      localparam WIDTH = (WEIGHT_ROW_W - LSB < REG_DATA_W) ? WEIGHT_ROW_W - LSB : REG_DATA_W;

      reg [WIDTH-1:0] hst_data_r;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hst_data_r <= {WIDTH{1'b0}};
        end else if (enc_wread_done) begin
          hst_data_r <= enc_wread_data[LSB+:WIDTH];
        end else if (hst_wr_block && (hst_wr_word == WORD)) begin
          hst_data_r <= hst_wr_data[WIDTH-1:0];
        end
      end

      assign hst_wdata[LSB+:WIDTH] = hst_data_r;
      if (WIDTH < REG_DATA_W) begin : g_short
        assign hst_words[WORD*REG_DATA_W+:REG_DATA_W] = {{(REG_DATA_W - WIDTH) {1'b0}}, hst_data_r};
      end else begin : g_full
        assign hst_words[WORD*REG_DATA_W+:REG_DATA_W] = hst_data_r;
      end
    end
  endgenerate

  // Commands
  // The pending flag holds WEIGHT_BUSY from the edge that ends the command
  // write until the weight memory reports busy itself, so no later write
  // slips in before the command has started.
  wire hst_wr_cmd = hst_wr_block & (hst_wr_word == CMD_WORD);
  wire hst_cmd_any = hst_wr_data[WCMD_WRITE_BIT] | hst_wr_data[WCMD_READ_BIT] |
      hst_wr_data[WCMD_FILL_BIT];
  reg hst_wcmd_write_r;
  reg hst_wcmd_read_r;
  reg hst_wcmd_fill_r;
  reg hst_cmd_pending_r;
  reg hst_read_error_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_wcmd_write_r  <= 1'b0;
      hst_wcmd_read_r   <= 1'b0;
      hst_wcmd_fill_r   <= 1'b0;
      hst_cmd_pending_r <= 1'b0;
    end else begin
      hst_wcmd_write_r <= hst_wr_cmd & hst_wr_data[WCMD_WRITE_BIT];
      hst_wcmd_read_r  <= hst_wr_cmd & hst_wr_data[WCMD_READ_BIT];
      hst_wcmd_fill_r  <= hst_wr_cmd & hst_wr_data[WCMD_FILL_BIT];
      if (hst_wr_cmd && hst_cmd_any) begin
        hst_cmd_pending_r <= 1'b1;
      end else if (enc_weight_busy) begin
        hst_cmd_pending_r <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_read_error_r <= 1'b0;
    end else if (enc_wread_done) begin
      hst_read_error_r <= enc_wread_error;
    end
  end

  // Weight busy, registered like the channel's busy flags. The copy resets
  // to busy, because the fill runs from the core's first cycle out of reset.
  reg hst_weight_busy_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_weight_busy_r <= 1'b1;
    end else begin
      hst_weight_busy_r <= enc_weight_busy;
    end
  end

  assign hst_wcmd_write  = hst_wcmd_write_r;
  assign hst_wcmd_read   = hst_wcmd_read_r;
  assign hst_wcmd_fill   = hst_wcmd_fill_r;
  assign hst_weight_busy = hst_weight_busy_r | hst_cmd_pending_r;

  // Status and counters
  wire [NUM_COUNTERS-1:0] hst_cnt_inc;
  wire [NUM_COUNTERS*CNT_W-1:0] hst_cnt_q;
  reg [REG_DATA_W-1:0] hst_status_word;

  assign hst_cnt_inc[CNT_CORRECTED] = enc_wcorrected_evt;
  assign hst_cnt_inc[CNT_UNCORRECTABLE] = enc_wuncorr_evt;
  assign hst_cnt_inc[CNT_PARITY] = enc_parity_evt;

  mlg_sat_counters #(
      .COUNT(NUM_COUNTERS),
      .INC_W(1),
      .CNT_W(CNT_W)
  ) u_counters (
      .clk    (clk),
      .rst_n  (rst_n),
      .cnt_inc(hst_cnt_inc),
      .cnt_q  (hst_cnt_q)
  );

  always @(*) begin
    hst_status_word = {REG_DATA_W{1'b0}};
    hst_status_word[WSTATUS_ERROR_BIT] = enc_weight_error;
    hst_status_word[WSTATUS_READ_ERROR_BIT] = hst_read_error_r;
  end

  assign hst_words[CMD_WORD*REG_DATA_W+:REG_DATA_W] = {REG_DATA_W{1'b0}};
  assign hst_words[STATUS_WORD*REG_DATA_W+:REG_DATA_W] = hst_status_word;
  assign hst_words[ECC_WORD*REG_DATA_W+:REG_DATA_W] = {
    hst_cnt_q[CNT_UNCORRECTABLE*CNT_W+:CNT_W], hst_cnt_q[CNT_CORRECTED*CNT_W+:CNT_W]
  };
  assign hst_words[ERRORS_WORD*REG_DATA_W+:REG_DATA_W] = {
    {(REG_DATA_W - CNT_W) {1'b0}}, hst_cnt_q[CNT_PARITY*CNT_W+:CNT_W]
  };

  // Corrections per cycle
  wire [CH_FIX_W-1:0] hst_tmr_fix_sum;
  reg  [CH_FIX_W-1:0] hst_tmr_fix_cnt_r;

  mlg_popcount #(
      .WIDTH  (NUM_TMR),
      .COUNT_W(CH_FIX_W)
  ) u_fix_count (
      .pop_bits (hst_tmr_fix),
      .pop_count(hst_tmr_fix_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_tmr_fix_cnt_r <= {CH_FIX_W{1'b0}};
    end else begin
      hst_tmr_fix_cnt_r <= hst_tmr_fix_sum;
    end
  end

  assign hst_tmr_fix_cnt = hst_tmr_fix_cnt_r;

  // Read mux, unused offsets read zero
  assign hst_words[BLOCK_WORDS*REG_DATA_W-1:NUM_WORDS*REG_DATA_W] = {
    ((BLOCK_WORDS - NUM_WORDS) * REG_DATA_W) {1'b0}
  };
  assign hst_rd_data = {REG_DATA_W{hst_rd_aligned}} & hst_words[hst_rd_word*REG_DATA_W+:REG_DATA_W];

endmodule
