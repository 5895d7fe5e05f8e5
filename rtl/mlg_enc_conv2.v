// Conv2 of one channel, which turns the pooled map of a tile into its signature.
// A started tile reads its three pooled rows and its sums word from the
// finished half of the map, checks each word's parity against the tile's
// column and row bit, and then has the weight memory stream all 64 rows.
// Each row gives one signature bit from a three-stage XNOR popcount.
module mlg_enc_conv2 #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    cfg_enable,
    enc_row_start,
    enc_row_bit,
    enc_tile_go,
    cv2_tile_start,
    cv2_tile_col,
    cv2_busy,
    cv2_map_rd_req,
    cv2_map_rd_tile,
    cv2_map_rd_word,
    map_rd_grant,
    map_rd_valid,
    map_rd_data,
    cv2_w_start,
    wt_row_valid,
    wt_row_data,
    wt_row_bad,
    cv2_res_valid,
    cv2_res_sig,
    cv2_res_bright,
    cv2_res_satcnt,
    cv2_res_col,
    cv2_res_invalid,
    cv2_res_parity,
    cv2_tmr_fix
);

  `include "mlg_params.vh"

  localparam [MAP_WORD_SEL_W-1:0] FIRST_WORD = {MAP_WORD_SEL_W{1'b0}};
  localparam [MAP_WORD_SEL_W-1:0] LAST_MAP_WORD = MAP_SUMS_WORD - 1'b1;
  localparam [TILE_COORD_W-1:0] FIRST_COL = {TILE_COORD_W{1'b0}};
  localparam [WEIGHT_ROW_SEL_W-1:0] FIRST_ROW = {WEIGHT_ROW_SEL_W{1'b0}};
  localparam [WEIGHT_ROW_SEL_W-1:0] LAST_ROW = {WEIGHT_ROW_SEL_W{1'b1}};

  // Popcount tree of 16 groups of 9 bits, then 4 sums of 4 groups, then one
  localparam GROUP_BITS = 9;
  localparam GROUPS = MAP_W / GROUP_BITS;
  localparam GROUP_COUNT_W = 4;
  localparam GROUPS_PER_SUM = 4;
  localparam SUMS = GROUPS / GROUPS_PER_SUM;
  localparam SUM_W = 6;
  localparam TOTAL_W = CONV2_T2_W;

  input wire clk;
  input wire rst_n;
  input wire cfg_enable;

  // Rows and tiles from the encoder
  input wire enc_row_start;
  input wire enc_row_bit;
  input wire enc_tile_go;
  output wire cv2_tile_start;
  output wire [TILE_COORD_W-1:0] cv2_tile_col;
  output wire cv2_busy;

  // Pooled map reads
  output wire cv2_map_rd_req;
  output wire [TILE_COORD_W-1:0] cv2_map_rd_tile;
  output wire [MAP_WORD_SEL_W-1:0] cv2_map_rd_word;
  input wire map_rd_grant;
  input wire map_rd_valid;
  input wire [MAP_WORD_W-1:0] map_rd_data;

  // Weight rows
  output wire cv2_w_start;
  input wire wt_row_valid;
  input wire [WEIGHT_ROW_W-1:0] wt_row_data;
  input wire wt_row_bad;

  // Result
  output wire cv2_res_valid;
  output wire [SIG_W-1:0] cv2_res_sig;
  output wire [BRIGHT_W-1:0] cv2_res_bright;
  output wire [SAT_COUNT_W-1:0] cv2_res_satcnt;
  output wire [TILE_COORD_W-1:0] cv2_res_col;
  output wire cv2_res_invalid;
  output wire cv2_res_parity;
  output wire cv2_tmr_fix;

  function [GROUP_COUNT_W-1:0] group_ones;
    input [GROUP_BITS-1:0] group_bits;
    integer position;
    begin
      group_ones = {GROUP_COUNT_W{1'b0}};
      for (position = 0; position < GROUP_BITS; position = position + 1) begin
        group_ones = group_ones + {{(GROUP_COUNT_W - 1) {1'b0}}, group_bits[position]};
      end
    end
  endfunction

  // Tile column and row bit
  wire [    TILE_COORD_W-1:0] cv2_next_col_q;
  wire                        cv2_row_bit_q;
  wire                        cv2_tile_fix;
  wire                        cv2_row_fix;
  wire [    TILE_COORD_W-1:0] cv2_col_now;
  wire                        cv2_row_bit_now;

  // Tile in progress
  reg                         cv2_busy_r;
  reg  [    TILE_COORD_W-1:0] cv2_work_col_r;
  reg                         cv2_work_row_bit_r;
  reg                         cv2_parity_err_r;
  reg                         cv2_weight_bad_r;

  // Map reads
  reg                         cv2_req_active_r;
  reg  [  MAP_WORD_SEL_W-1:0] cv2_req_word_r;
  reg                         cv2_tag_valid_s1;
  reg  [  MAP_WORD_SEL_W-1:0] cv2_tag_word_s1;
  reg                         cv2_tag_valid_s2;
  reg  [  MAP_WORD_SEL_W-1:0] cv2_tag_word_s2;
  reg  [           MAP_W-1:0] cv2_map_r;
  reg  [        BRIGHT_W-1:0] cv2_bright_r;
  reg  [     SAT_COUNT_W-1:0] cv2_satcnt_r;
  wire                        cv2_req_taken;
  wire                        cv2_word_parity_err;
  wire                        cv2_word_fe_invalid;

  // Weight stream
  reg                         cv2_w_start_r;
  reg                         cv2_stream_r;
  reg  [WEIGHT_ROW_SEL_W-1:0] cv2_row_r;
  wire                        cv2_row_take;
  wire [           MAP_W-1:0] cv2_match;

  // Popcount pipeline
  reg                         cv2_pop_valid_p1;
  reg                         cv2_pop_last_p1;
  reg  [      CONV2_T2_W-1:0] cv2_t2_p1;
  reg  [   GROUP_COUNT_W-1:0] cv2_group_p1        [0:GROUPS-1];
  reg                         cv2_pop_valid_p2;
  reg                         cv2_pop_last_p2;
  reg  [      CONV2_T2_W-1:0] cv2_t2_p2;
  reg  [           SUM_W-1:0] cv2_sum             [  0:SUMS-1];
  reg  [           SUM_W-1:0] cv2_sum_p2          [  0:SUMS-1];
  wire [         TOTAL_W-1:0] cv2_total;
  wire                        cv2_sig_bit;
  reg  [           SIG_W-1:0] cv2_sig_r;
  reg                         cv2_res_valid_r;

  // A row start in the cycle of a tile start already counts for that tile
  assign cv2_col_now = enc_row_start ? FIRST_COL : cv2_next_col_q;
  assign cv2_row_bit_now = enc_row_start ? enc_row_bit : cv2_row_bit_q;
  assign cv2_tile_start = cfg_enable & enc_tile_go & ~cv2_busy_r;

  // Column of the next tile to start
  mlg_tmr_reg #(
      .WIDTH      (TILE_COORD_W),
      .RESET_VALUE(FIRST_COL)
  ) u_tile_tmr (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (~cfg_enable | enc_row_start | cv2_tile_start),
      .tmr_wr_data(cv2_tile_start ? cv2_col_now + 1'b1 : FIRST_COL),
      .tmr_q      (cv2_next_col_q),
      .tmr_fix    (cv2_tile_fix)
  );

  // Tile row bit of the rows being worked through
  mlg_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_row_tmr (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (~cfg_enable | enc_row_start),
      .tmr_wr_data(cfg_enable & enc_row_bit),
      .tmr_q      (cv2_row_bit_q),
      .tmr_fix    (cv2_row_fix)
  );

  assign cv2_tmr_fix = cv2_tile_fix | cv2_row_fix;

  // Tile in progress. The row start of the next row can come while the last
  // tile of a row is still being worked on, so the tile keeps its own copy
  // of the column and row bit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv2_busy_r         <= 1'b0;
      cv2_work_col_r     <= FIRST_COL;
      cv2_work_row_bit_r <= 1'b0;
    end else if (!cfg_enable) begin
      cv2_busy_r <= 1'b0;
    end else if (cv2_tile_start) begin
      cv2_busy_r         <= 1'b1;
      cv2_work_col_r     <= cv2_col_now;
      cv2_work_row_bit_r <= cv2_row_bit_now;
    end else if (cv2_pop_valid_p2 && cv2_pop_last_p2) begin
      cv2_busy_r <= 1'b0;
    end
  end

  // Map requests, words 0 to 3 in turn
  assign cv2_req_taken = cv2_req_active_r & map_rd_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv2_req_active_r <= 1'b0;
      cv2_req_word_r   <= FIRST_WORD;
      cv2_tag_valid_s1 <= 1'b0;
      cv2_tag_word_s1  <= FIRST_WORD;
      cv2_tag_valid_s2 <= 1'b0;
      cv2_tag_word_s2  <= FIRST_WORD;
      cv2_w_start_r    <= 1'b0;
    end else if (!cfg_enable) begin
      cv2_req_active_r <= 1'b0;
      cv2_tag_valid_s1 <= 1'b0;
      cv2_tag_valid_s2 <= 1'b0;
      cv2_w_start_r    <= 1'b0;
    end else begin
      if (cv2_tile_start) begin
        cv2_req_active_r <= 1'b1;
        cv2_req_word_r   <= FIRST_WORD;
      end else if (cv2_req_taken) begin
        cv2_req_active_r <= cv2_req_word_r != MAP_SUMS_WORD;
        cv2_req_word_r   <= cv2_req_word_r + 1'b1;
      end
      cv2_tag_valid_s1 <= cv2_req_taken;
      cv2_tag_word_s1  <= cv2_req_word_r;
      cv2_tag_valid_s2 <= cv2_tag_valid_s1;
      cv2_tag_word_s2  <= cv2_tag_word_s1;
      cv2_w_start_r    <= cv2_req_taken & (cv2_req_word_r == LAST_MAP_WORD);
    end
  end

  // Parity of the returned word over its field, the tile column and the row bit
  assign cv2_word_parity_err = (cv2_tag_word_s2 == MAP_SUMS_WORD) ?
      ^{map_rd_data[SUMS_PARITY_BIT:0], cv2_work_col_r, cv2_work_row_bit_r} :
      ^{map_rd_data, cv2_work_col_r, cv2_work_row_bit_r};
  assign cv2_word_fe_invalid = (cv2_tag_word_s2 == MAP_SUMS_WORD) & map_rd_data[SUMS_INVALID_BIT];

  integer word;

  always @(posedge clk) begin
    for (word = 0; word < POOL_POSITIONS; word = word + 1) begin
      if (cv2_tag_valid_s2 && cv2_tag_word_s2 == word[MAP_WORD_SEL_W-1:0]) begin
        cv2_map_r[word*POOL_ROW_W+:POOL_ROW_W] <= map_rd_data[POOL_ROW_W-1:0];
      end
    end
    if (cv2_tag_valid_s2 && cv2_tag_word_s2 == MAP_SUMS_WORD) begin
      cv2_bright_r <= map_rd_data[SUMS_TILE_LSB+TILESUM_W-1-:BRIGHT_W];
      cv2_satcnt_r <= map_rd_data[SUMS_SAT_LSB+:SAT_COUNT_W];
    end
  end

  // Invalid causes of the tile. A word that fails to come back counts as a
  // parity error, so a stale map is never used silently.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv2_parity_err_r <= 1'b0;
      cv2_weight_bad_r <= 1'b0;
    end else if (cv2_tile_start) begin
      cv2_parity_err_r <= 1'b0;
      cv2_weight_bad_r <= 1'b0;
    end else begin
      if (cv2_tag_valid_s2 && (!map_rd_valid || cv2_word_parity_err || cv2_word_fe_invalid)) begin
        cv2_parity_err_r <= 1'b1;
      end
      if (cv2_row_take && wt_row_bad) begin
        cv2_weight_bad_r <= 1'b1;
      end
    end
  end

  // Weight stream, requested in the cycle after the last pooled row is
  // granted. That row is in the map register two cycles after its grant, so
  // the weight memory must answer no sooner than two cycles after the start.
  assign cv2_row_take = cv2_stream_r & wt_row_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv2_stream_r <= 1'b0;
      cv2_row_r    <= FIRST_ROW;
    end else if (!cfg_enable) begin
      cv2_stream_r <= 1'b0;
    end else if (cv2_w_start_r) begin
      cv2_stream_r <= 1'b1;
      cv2_row_r    <= FIRST_ROW;
    end else if (cv2_row_take) begin
      cv2_stream_r <= cv2_row_r != LAST_ROW;
      cv2_row_r    <= cv2_row_r + 1'b1;
    end
  end

  // Popcount stage 1, matches per group of 9 map bits
  assign cv2_match = ~(wt_row_data[MAP_W-1:0] ^ cv2_map_r);

  integer group;
  integer part;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv2_pop_valid_p1 <= 1'b0;
      cv2_pop_last_p1  <= 1'b0;
      cv2_pop_valid_p2 <= 1'b0;
      cv2_pop_last_p2  <= 1'b0;
    end else if (!cfg_enable) begin
      cv2_pop_valid_p1 <= 1'b0;
      cv2_pop_last_p1  <= 1'b0;
      cv2_pop_valid_p2 <= 1'b0;
      cv2_pop_last_p2  <= 1'b0;
    end else begin
      cv2_pop_valid_p1 <= cv2_row_take;
      cv2_pop_last_p1  <= cv2_row_take & (cv2_row_r == LAST_ROW);
      cv2_pop_valid_p2 <= cv2_pop_valid_p1;
      cv2_pop_last_p2  <= cv2_pop_valid_p1 & cv2_pop_last_p1;
    end
  end

  always @(posedge clk) begin
    if (cv2_row_take) begin
      cv2_t2_p1 <= wt_row_data[MAP_W+:CONV2_T2_W];
      for (group = 0; group < GROUPS; group = group + 1) begin
        cv2_group_p1[group] <= group_ones(cv2_match[group*GROUP_BITS+:GROUP_BITS]);
      end
    end
  end

  // Popcount stage 2, four partial sums
  always @* begin
    for (group = 0; group < SUMS; group = group + 1) begin
      cv2_sum[group] = {SUM_W{1'b0}};
      for (part = 0; part < GROUPS_PER_SUM; part = part + 1) begin
        cv2_sum[group] = cv2_sum[group] +
            {{(SUM_W - GROUP_COUNT_W) {1'b0}}, cv2_group_p1[group*GROUPS_PER_SUM+part]};
      end
    end
  end

  always @(posedge clk) begin
    if (cv2_pop_valid_p1) begin
      cv2_t2_p2 <= cv2_t2_p1;
      for (group = 0; group < SUMS; group = group + 1) begin
        cv2_sum_p2[group] <= cv2_sum[group];
      end
    end
  end

  // Stage 3 compares the total with the threshold, shifted in from the top so that
  // row g ends in bit g
  assign cv2_total = {{(TOTAL_W - SUM_W) {1'b0}}, cv2_sum_p2[0]} +
      {{(TOTAL_W - SUM_W) {1'b0}}, cv2_sum_p2[1]} +
      {{(TOTAL_W - SUM_W) {1'b0}}, cv2_sum_p2[2]} +
      {{(TOTAL_W - SUM_W) {1'b0}}, cv2_sum_p2[3]};
  assign cv2_sig_bit = cv2_total >= cv2_t2_p2;

  always @(posedge clk) begin
    if (cv2_pop_valid_p2) begin
      cv2_sig_r <= {cv2_sig_bit, cv2_sig_r[SIG_W-1:1]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv2_res_valid_r <= 1'b0;
    end else begin
      cv2_res_valid_r <= cfg_enable & cv2_pop_valid_p2 & cv2_pop_last_p2;
    end
  end

  // Outputs. The result fields hold from the result pulse until the next
  // tile starts.
  assign cv2_tile_col = cv2_busy_r ? cv2_work_col_r : cv2_col_now;
  assign cv2_busy = cv2_busy_r;
  assign cv2_map_rd_req = cv2_req_active_r;
  assign cv2_map_rd_tile = cv2_work_col_r;
  assign cv2_map_rd_word = cv2_req_word_r;
  assign cv2_w_start = cv2_w_start_r & cfg_enable;
  assign cv2_res_valid = cv2_res_valid_r;
  assign cv2_res_sig = cv2_sig_r;
  assign cv2_res_bright = cv2_bright_r;
  assign cv2_res_satcnt = cv2_satcnt_r;
  assign cv2_res_col = cv2_work_col_r;
  assign cv2_res_invalid = cv2_parity_err_r | cv2_weight_bad_r;
  assign cv2_res_parity = cv2_parity_err_r;

endmodule
