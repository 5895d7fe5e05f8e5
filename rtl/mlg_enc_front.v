// Encoder front end of one channel. Pixels are summed in pairs, and a line
// memory with reads and writes on alternate cycles turns the pairs into block
// sums and keeps the two previous block rows, so every odd line delivers a
// block-sum column to conv1. The conv1 bits are pooled by OR, first across
// column pairs and then across conv rows through a pending store by tile
// column, which also keeps the running sums and is read and rewritten once
// at every tile end. Each finished pooled row and each tile's sums word is
// written to the pooled map.
module mlg_enc_front #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_conv1_kernels,
    cfg_conv1_thresh,
    fe_pix_valid,
    fe_pix_data,
    fe_pix_sat,
    fe_pix_x,
    fe_pix_line,
    fe_pix_row_bit,
    fe_map_wr_valid,
    fe_map_wr_tile,
    fe_map_wr_word,
    fe_map_wr_data,
    fe_busy
);

  `include "mlg_params.vh"

  localparam LINE_W = 4;
  localparam BLOCK_ROW_W = 3;
  localparam PAIR_IN_TILE_W = 3;
  localparam PIX_IN_TILE_W = 4;
  localparam [PIX_IN_TILE_W-1:0] FIRST_PIX = 4'd0;
  localparam [PIX_IN_TILE_W-1:0] LAST_PIX = 4'd15;
  localparam [PAIR_IN_TILE_W-1:0] FIRST_PAIR = 3'd0;
  localparam [PAIR_IN_TILE_W-1:0] LAST_PAIR = 3'd7;
  localparam [PAIR_IN_TILE_W-1:0] FIRST_WIN_PAIR = 3'd2;
  localparam [BLOCK_ROW_W-1:0] FIRST_CONV_ROW = 3'd2;
  localparam [LINE_W-1:0] FIRST_LINE = 4'd0;
  localparam [LINE_W-1:0] LAST_LINE = 4'd15;
  localparam READ_PHASE = 1'b0;

  // Line memory fields
  localparam LINE_PAIR_PARITY = LINE_PAIR_LSB + PAIR_SUM_W;
  localparam LINE_OLD_PARITY = LINE_OLD_LSB + BLOCK_SUM_W;
  localparam LINE_NEW_PARITY = LINE_NEW_LSB + BLOCK_SUM_W;

  // Per-line segment of a tile
  localparam SEGMENT_SUM_W = PIX_W + PIX_IN_TILE_W;
  localparam SEGMENT_SAT_W = PIX_IN_TILE_W + 1;

  // Pending store fields: pooled bits and parity, and the sums word without its zero bits
  localparam POOL_PENDING_W = POOL_ROW_W + 1;
  localparam SUMS_PENDING_W = SUMS_PARITY_BIT + 1;

  // Pair events from the line memory to the pending store
  localparam EVENT_PAIR_LSB = 0;
  localparam EVENT_TILE_LSB = EVENT_PAIR_LSB + PAIR_IN_TILE_W;
  localparam EVENT_LINE_LSB = EVENT_TILE_LSB + TILE_COORD_W;
  localparam EVENT_ROW_BIT = EVENT_LINE_LSB + LINE_W;
  localparam EVENT_ERROR_BIT = EVENT_ROW_BIT + 1;
  localparam EVENT_W = EVENT_ERROR_BIT + 1;

  input wire clk;
  input wire rst_n;
  input wire cfg_enable;
  input wire [CONV1_KERNELS_W-1:0] cfg_conv1_kernels;
  input wire [CONV1_THRESH_W-1:0] cfg_conv1_thresh;

  // Taken pixels
  input wire fe_pix_valid;
  input wire [PIX_W-1:0] fe_pix_data;
  input wire fe_pix_sat;
  input wire [PIX_COORD_W-1:0] fe_pix_x;
  input wire [LINE_W-1:0] fe_pix_line;
  input wire fe_pix_row_bit;

  // Pooled map writes, never stalled
  output wire fe_map_wr_valid;
  output wire [TILE_COORD_W-1:0] fe_map_wr_tile;
  output wire [MAP_WORD_SEL_W-1:0] fe_map_wr_word;
  output wire [MAP_WORD_W-1:0] fe_map_wr_data;

  output wire fe_busy;

  // Free-running read and write phase of the line memory
  reg                        fe_phase_r;

  // Stage 1: pixel in
  reg  [          PIX_W-1:0] fe_even_data_r;
  reg  [  SEGMENT_SUM_W-1:0] fe_segment_sum_r;
  reg  [  SEGMENT_SAT_W-1:0] fe_segment_sat_r;
  reg                        fe_hold_valid_r;
  reg  [  SEGMENT_SUM_W-1:0] fe_hold_sum_r;
  reg  [  SEGMENT_SAT_W-1:0] fe_hold_sat_r;

  wire                       fe_pair_s1;
  wire [  PIX_IN_TILE_W-1:0] fe_pix_in_tile_s1;
  wire [  SEGMENT_SUM_W-1:0] fe_segment_sum_s1;
  wire [  SEGMENT_SAT_W-1:0] fe_segment_sat_s1;
  wire                       fe_segment_last_s1;
  wire                       fe_hold_take;

  // Stage 2: pair waiting for a read cycle
  reg                        fe_valid_s2;
  reg  [     PAIR_SUM_W-1:0] fe_pair_s2;
  reg  [    BLOCK_COL_W-1:0] fe_addr_s2;
  reg  [         LINE_W-1:0] fe_line_s2;
  reg                        fe_row_bit_s2;

  wire                       fe_issue_s2;

  // Stage 3: line memory read
  reg                        fe_valid_s3;
  reg  [     PAIR_SUM_W-1:0] fe_pair_s3;
  reg  [    BLOCK_COL_W-1:0] fe_addr_s3;
  reg  [         LINE_W-1:0] fe_line_s3;
  reg                        fe_row_bit_s3;

  // Stage 4: block sum, parity checks and write-back data
  reg                        fe_valid_s4;
  reg  [     PAIR_SUM_W-1:0] fe_pair_s4;
  reg  [    BLOCK_COL_W-1:0] fe_addr_s4;
  reg  [         LINE_W-1:0] fe_line_s4;
  reg                        fe_row_bit_s4;
  reg  [    LINE_WORD_W-1:0] fe_line_q;
  reg                        fe_tile_error_r;

  wire [   TILE_COORD_W-1:0] fe_tile_s4;
  wire [ PAIR_IN_TILE_W-1:0] fe_pair_in_tile_s4;
  wire [    BLOCK_ROW_W-1:0] fe_block_row_s4;
  wire                       fe_odd_line_s4;
  wire                       fe_tag_s4;
  wire [     PAIR_SUM_W-1:0] fe_mem_pair_s4;
  wire [    BLOCK_SUM_W-1:0] fe_mem_old_s4;
  wire [    BLOCK_SUM_W-1:0] fe_mem_new_s4;
  wire [    BLOCK_SUM_W-1:0] fe_block_sum_s4;
  wire                       fe_pair_error_s4;
  wire                       fe_rows_error_s4;
  wire                       fe_tile_error_s4;
  wire [    LINE_WORD_W-1:0] fe_even_entry_s4;
  wire [    LINE_WORD_W-1:0] fe_odd_entry_s4;
  wire                       fe_col_shift_s4;
  wire                       fe_win_valid_s4;
  wire [        EVENT_W-1:0] fe_event_s4;

  // Stage 5: line memory write
  reg                        fe_wr_valid_s5;
  reg  [    BLOCK_COL_W-1:0] fe_wr_addr_s5;
  reg  [    LINE_WORD_W-1:0] fe_wr_data_s5;
  wire [    LINE_WORD_W-1:0] fe_line_rdata;

  // Stages 5 to 11: pair events beside conv1
  reg                        fe_event_valid_s5;
  reg                        fe_event_valid_s6;
  reg                        fe_event_valid_s7;
  reg                        fe_event_valid_s8;
  reg                        fe_event_valid_s9;
  reg                        fe_event_valid_s10;
  reg                        fe_event_valid_s11;
  reg  [        EVENT_W-1:0] fe_event_s5;
  reg  [        EVENT_W-1:0] fe_event_s6;
  reg  [        EVENT_W-1:0] fe_event_s7;
  reg  [        EVENT_W-1:0] fe_event_s8;
  reg  [        EVENT_W-1:0] fe_event_s9;
  reg  [        EVENT_W-1:0] fe_event_s10;
  reg  [        EVENT_W-1:0] fe_event_s11;

  // Stage 9: pending store read
  wire                       fe_tile_end_s9;
  wire                       fe_pend_rd_s9;
  wire [ PENDING_WORD_W-1:0] fe_pend_rdata;

  // Stage 10: conv1 bits and horizontal OR
  wire                       fe_bits_valid_s10;
  wire [  CONV1_FILTERS-1:0] fe_bits_s10;
  wire [ PAIR_IN_TILE_W-1:0] fe_pair_in_tile_s10;
  reg  [  CONV1_FILTERS-1:0] fe_even_bits_r;
  reg  [     POOL_ROW_W-1:0] fe_pool_row_r;

  // Stage 11: vertical OR and running sums
  wire                       fe_tile_end_s11;
  wire [   TILE_COORD_W-1:0] fe_tile_s11;
  wire [         LINE_W-1:0] fe_line_s11;
  wire [    BLOCK_ROW_W-1:0] fe_block_row_s11;
  wire                       fe_tag_s11;
  wire                       fe_pool_store_s11;
  wire                       fe_pool_out_s11;
  reg  [ PENDING_WORD_W-1:0] fe_pend_q;
  wire [ POOL_PENDING_W-1:0] fe_pend_pool_s11;
  wire                       fe_pool_error_s11;
  wire [     POOL_ROW_W-1:0] fe_pooled_s11;
  wire [ SUMS_PENDING_W-1:0] fe_pend_sums_s11;
  wire                       fe_sums_error_s11;
  wire [      TILESUM_W-1:0] fe_base_sum_s11;
  wire [    SAT_COUNT_W-1:0] fe_base_sat_s11;
  wire                       fe_base_invalid_s11;
  wire [      TILESUM_W-1:0] fe_tile_sum_s11;
  wire [    SAT_COUNT_W-1:0] fe_tile_sat_s11;
  wire                       fe_invalid_s11;
  wire [SUMS_PARITY_BIT-1:0] fe_sums_field_s11;

  // Stage 12: pending store write and the held sums word
  reg                        fe_pend_wr_s12;
  reg  [ POOL_PENDING_W-1:0] fe_pool_data_s12;
  reg                        fe_sums_out_s12;
  reg  [ SUMS_PENDING_W-1:0] fe_sums_data_s12;
  reg  [   TILE_COORD_W-1:0] fe_tile_s12;

  // Map write register
  reg                        fe_map_wr_valid_r;
  reg  [   TILE_COORD_W-1:0] fe_map_wr_tile_r;
  reg  [ MAP_WORD_SEL_W-1:0] fe_map_wr_word_r;
  reg  [     MAP_WORD_W-1:0] fe_map_wr_data_r;

  // Pairs and line segments
  assign fe_pair_s1 = fe_pix_valid & fe_pix_x[0];
  assign fe_pix_in_tile_s1 = fe_pix_x[PIX_IN_TILE_W-1:0];
  assign fe_segment_last_s1 = (fe_pix_in_tile_s1 == LAST_PIX);
  assign fe_segment_sum_s1 = ((fe_pix_in_tile_s1 == FIRST_PIX) ? {SEGMENT_SUM_W{1'b0}} : fe_segment_sum_r) +
      {{(SEGMENT_SUM_W - PIX_W) {1'b0}}, fe_pix_data};
  assign fe_segment_sat_s1 = ((fe_pix_in_tile_s1 == FIRST_PIX) ? {SEGMENT_SAT_W{1'b0}} : fe_segment_sat_r) +
      {{(SEGMENT_SAT_W - 1) {1'b0}}, fe_pix_sat};

  always @(posedge clk) begin
    if (fe_pix_valid & ~fe_pix_x[0]) begin
      fe_even_data_r <= fe_pix_data;
    end
    if (fe_pix_valid) begin
      fe_segment_sum_r <= fe_segment_sum_s1;
      fe_segment_sat_r <= fe_segment_sat_s1;
    end
    if (fe_pix_valid & fe_segment_last_s1) begin
      fe_hold_sum_r <= fe_segment_sum_s1;
      fe_hold_sat_r <= fe_segment_sat_s1;
    end
  end

  // Reads go out on read-phase cycles only. Pairs come at least two cycles
  // apart, so a pair waits at most one cycle and stage 2 is free for the next.
  assign fe_issue_s2 = fe_valid_s2 & (fe_phase_r == READ_PHASE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_phase_r     <= READ_PHASE;
      fe_valid_s2    <= 1'b0;
      fe_valid_s3    <= 1'b0;
      fe_valid_s4    <= 1'b0;
      fe_wr_valid_s5 <= 1'b0;
    end else if (!cfg_enable) begin
      fe_phase_r     <= READ_PHASE;
      fe_valid_s2    <= 1'b0;
      fe_valid_s3    <= 1'b0;
      fe_valid_s4    <= 1'b0;
      fe_wr_valid_s5 <= 1'b0;
    end else begin
      fe_phase_r     <= ~fe_phase_r;
      fe_valid_s2    <= fe_pair_s1 | (fe_valid_s2 & ~fe_issue_s2);
      fe_valid_s3    <= fe_issue_s2;
      fe_valid_s4    <= fe_valid_s3;
      fe_wr_valid_s5 <= fe_valid_s4;
    end
  end

  always @(posedge clk) begin
    if (fe_pair_s1) begin
      fe_pair_s2 <= {1'b0, fe_even_data_r} + {1'b0, fe_pix_data};
      fe_addr_s2 <= fe_pix_x[PIX_COORD_W-1:1];
      fe_line_s2 <= fe_pix_line;
      fe_row_bit_s2 <= fe_pix_row_bit;
    end

    fe_pair_s3 <= fe_pair_s2;
    fe_addr_s3 <= fe_addr_s2;
    fe_line_s3 <= fe_line_s2;
    fe_row_bit_s3 <= fe_row_bit_s2;

    fe_pair_s4 <= fe_pair_s3;
    fe_addr_s4 <= fe_addr_s3;
    fe_line_s4 <= fe_line_s3;
    fe_row_bit_s4 <= fe_row_bit_s3;
  end

  // Read data straight into flip-flops
  always @(posedge clk) begin
    fe_line_q <= fe_line_rdata;
  end

  // Line memory entry
  assign fe_tile_s4 = fe_addr_s4[BLOCK_COL_W-1:PAIR_IN_TILE_W];
  assign fe_pair_in_tile_s4 = fe_addr_s4[PAIR_IN_TILE_W-1:0];
  assign fe_block_row_s4 = fe_line_s4[LINE_W-1:1];
  assign fe_odd_line_s4 = fe_line_s4[0];
  assign fe_tag_s4 = ^{fe_tile_s4, fe_row_bit_s4};
  assign fe_mem_pair_s4 = fe_line_q[LINE_PAIR_LSB+:PAIR_SUM_W];
  assign fe_mem_old_s4 = fe_line_q[LINE_OLD_LSB+:BLOCK_SUM_W];
  assign fe_mem_new_s4 = fe_line_q[LINE_NEW_LSB+:BLOCK_SUM_W];
  assign fe_block_sum_s4 = {1'b0, fe_mem_pair_s4} + {1'b0, fe_pair_s4};

  // Parity: the pair sum on every odd line, the block rows from block row 2 on
  assign fe_pair_error_s4 = fe_odd_line_s4 & (^{fe_line_q[LINE_PAIR_PARITY:LINE_PAIR_LSB], fe_tag_s4});
  assign fe_rows_error_s4 = fe_odd_line_s4 & (fe_block_row_s4 >= FIRST_CONV_ROW) &
      ((^{fe_line_q[LINE_OLD_PARITY:LINE_OLD_LSB], fe_tag_s4}) |
       (^{fe_line_q[LINE_NEW_PARITY:LINE_NEW_LSB], fe_tag_s4}));
  assign fe_tile_error_s4 = ((fe_pair_in_tile_s4 == FIRST_PAIR) ? 1'b0 : fe_tile_error_r) |
      fe_pair_error_s4 | fe_rows_error_s4;

  always @(posedge clk) begin
    if (fe_valid_s4) begin
      fe_tile_error_r <= fe_tile_error_s4;
    end
  end

  // An even line rewrites the pair sum and keeps both block rows. An odd
  // line shifts the block rows and leaves the pair sum for the next even line.
  assign fe_even_entry_s4 = {
    fe_line_q[LINE_NEW_PARITY:LINE_OLD_LSB], ^{fe_pair_s4, fe_tag_s4}, fe_pair_s4
  };
  assign fe_odd_entry_s4 = {
    ^{fe_block_sum_s4, fe_tag_s4},
    fe_block_sum_s4,
    fe_line_q[LINE_NEW_PARITY:LINE_NEW_LSB],
    fe_line_q[LINE_PAIR_PARITY:LINE_PAIR_LSB]
  };

  always @(posedge clk) begin
    fe_wr_addr_s5 <= fe_addr_s4;
    fe_wr_data_s5 <= fe_odd_line_s4 ? fe_odd_entry_s4 : fe_even_entry_s4;
  end

  mlg_ram_1p #(
      .DEPTH (LINE_DEPTH),
      .WIDTH (LINE_WORD_W),
      .ADDR_W(BLOCK_COL_W)
  ) u_line_ram (
      .clk      (clk),
      .ram_ce   (fe_issue_s2 | fe_wr_valid_s5),
      .ram_we   (fe_wr_valid_s5),
      .ram_addr (fe_wr_valid_s5 ? fe_wr_addr_s5 : fe_addr_s2),
      .ram_wdata(fe_wr_data_s5),
      .ram_rdata(fe_line_rdata)
  );

  // Conv1, on the block-sum columns of odd lines
  assign fe_col_shift_s4 = fe_valid_s4 & fe_odd_line_s4;
  assign fe_win_valid_s4 = (fe_block_row_s4 >= FIRST_CONV_ROW) &
      (fe_pair_in_tile_s4 >= FIRST_WIN_PAIR);

  mlg_enc_conv1 #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_conv1 (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_conv1_kernels(cfg_conv1_kernels),
      .cfg_conv1_thresh (cfg_conv1_thresh),
      .cv1_col_shift    (fe_col_shift_s4),
      .cv1_col_data     ({fe_block_sum_s4, fe_mem_new_s4, fe_mem_old_s4}),
      .cv1_win_valid    (fe_win_valid_s4),
      .cv1_bits_valid   (fe_bits_valid_s10),
      .cv1_bits         (fe_bits_s10)
  );

  // Pair events
  assign fe_event_s4 = {
    fe_tile_error_s4, fe_row_bit_s4, fe_line_s4, fe_tile_s4, fe_pair_in_tile_s4
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_event_valid_s5  <= 1'b0;
      fe_event_valid_s6  <= 1'b0;
      fe_event_valid_s7  <= 1'b0;
      fe_event_valid_s8  <= 1'b0;
      fe_event_valid_s9  <= 1'b0;
      fe_event_valid_s10 <= 1'b0;
      fe_event_valid_s11 <= 1'b0;
    end else if (!cfg_enable) begin
      fe_event_valid_s5  <= 1'b0;
      fe_event_valid_s6  <= 1'b0;
      fe_event_valid_s7  <= 1'b0;
      fe_event_valid_s8  <= 1'b0;
      fe_event_valid_s9  <= 1'b0;
      fe_event_valid_s10 <= 1'b0;
      fe_event_valid_s11 <= 1'b0;
    end else begin
      fe_event_valid_s5  <= fe_valid_s4;
      fe_event_valid_s6  <= fe_event_valid_s5;
      fe_event_valid_s7  <= fe_event_valid_s6;
      fe_event_valid_s8  <= fe_event_valid_s7;
      fe_event_valid_s9  <= fe_event_valid_s8;
      fe_event_valid_s10 <= fe_event_valid_s9;
      fe_event_valid_s11 <= fe_event_valid_s10;
    end
  end

  always @(posedge clk) begin
    fe_event_s5  <= fe_event_s4;
    fe_event_s6  <= fe_event_s5;
    fe_event_s7  <= fe_event_s6;
    fe_event_s8  <= fe_event_s7;
    fe_event_s9  <= fe_event_s8;
    fe_event_s10 <= fe_event_s9;
    fe_event_s11 <= fe_event_s10;
  end

  // Pending read two cycles ahead of the tile's last pair. The macro's read
  // data arrives late in the cycle, so it goes straight into fe_pend_q and
  // stage 11 works from that register.
  assign fe_tile_end_s9 = fe_event_valid_s9 &
      (fe_event_s9[EVENT_PAIR_LSB+:PAIR_IN_TILE_W] == LAST_PAIR);
  assign fe_pend_rd_s9 = fe_tile_end_s9;

  always @(posedge clk) begin
    fe_pend_q <= fe_pend_rdata;
  end

  // Horizontal OR over conv column pairs, collected into the tile's pooled row
  assign fe_pair_in_tile_s10 = fe_event_s10[EVENT_PAIR_LSB+:PAIR_IN_TILE_W];

  always @(posedge clk) begin
    if (fe_bits_valid_s10 & ~fe_pair_in_tile_s10[0]) begin
      fe_even_bits_r <= fe_bits_s10;
    end
  end

  // Pairs 3, 5 and 7 close pooled columns 0, 1 and 2
  genvar pool_col;
  generate
    for (pool_col = 0; pool_col < POOL_POSITIONS; pool_col = pool_col + 1) begin : g_pool_col
      localparam [PAIR_IN_TILE_W-1:0] CLOSE_PAIR = 2 * pool_col + 3;

      always @(posedge clk) begin
        if (fe_bits_valid_s10 & (fe_pair_in_tile_s10 == CLOSE_PAIR)) begin
          fe_pool_row_r[pool_col*CONV1_FILTERS+:CONV1_FILTERS] <= fe_bits_s10 | fe_even_bits_r;
        end
      end
    end
  endgenerate

  // Tile end: conv rows 0, 2 and 4 park their pooled bits, conv rows 1, 3
  // and 5 finish pooled row 0, 1 or 2, and every line adds its segment to
  // the running sums
  assign fe_tile_end_s11 = fe_event_valid_s11 &
      (fe_event_s11[EVENT_PAIR_LSB+:PAIR_IN_TILE_W] == LAST_PAIR);
  assign fe_tile_s11 = fe_event_s11[EVENT_TILE_LSB+:TILE_COORD_W];
  assign fe_line_s11 = fe_event_s11[EVENT_LINE_LSB+:LINE_W];
  assign fe_block_row_s11 = fe_line_s11[LINE_W-1:1];
  assign fe_tag_s11 = ^{fe_tile_s11, fe_event_s11[EVENT_ROW_BIT]};
  assign fe_pool_store_s11 = fe_tile_end_s11 & fe_line_s11[0] & ~fe_block_row_s11[0] &
      (fe_block_row_s11 >= FIRST_CONV_ROW);
  assign fe_pool_out_s11 = fe_tile_end_s11 & fe_line_s11[0] & fe_block_row_s11[0] &
      (fe_block_row_s11 > FIRST_CONV_ROW);

  assign fe_pend_pool_s11 = fe_pend_q[PENDING_POOL_LSB+:POOL_PENDING_W];
  assign fe_pend_sums_s11 = fe_pend_q[PENDING_SUMS_LSB+:SUMS_PENDING_W];
  assign fe_pool_error_s11 = fe_pool_out_s11 & (^{fe_pend_pool_s11, fe_tag_s11});
  assign fe_pooled_s11 = fe_pool_row_r | fe_pend_pool_s11[POOL_ROW_W-1:0];

  assign fe_sums_error_s11 = (fe_line_s11 != FIRST_LINE) & (^{fe_pend_sums_s11, fe_tag_s11});
  assign fe_base_sum_s11 = (fe_line_s11 == FIRST_LINE) ? {TILESUM_W{1'b0}} :
      fe_pend_sums_s11[SUMS_TILE_LSB+:TILESUM_W];
  assign fe_base_sat_s11 = (fe_line_s11 == FIRST_LINE) ? {SAT_COUNT_W{1'b0}} :
      fe_pend_sums_s11[SUMS_SAT_LSB+:SAT_COUNT_W];
  assign fe_base_invalid_s11 = (fe_line_s11 != FIRST_LINE) & fe_pend_sums_s11[SUMS_INVALID_BIT];
  assign fe_tile_sum_s11 = fe_base_sum_s11 + {{(TILESUM_W - SEGMENT_SUM_W) {1'b0}}, fe_hold_sum_r};
  assign fe_tile_sat_s11 = fe_base_sat_s11 + {{(SAT_COUNT_W - SEGMENT_SAT_W) {1'b0}}, fe_hold_sat_r};
  assign fe_invalid_s11 = fe_base_invalid_s11 | fe_sums_error_s11 | fe_pool_error_s11 |
      fe_event_s11[EVENT_ERROR_BIT];
  assign fe_sums_field_s11 = {fe_invalid_s11, fe_tile_sat_s11, fe_tile_sum_s11};

  assign fe_hold_take = fe_pix_valid & fe_segment_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_hold_valid_r <= 1'b0;
      fe_pend_wr_s12  <= 1'b0;
      fe_sums_out_s12 <= 1'b0;
    end else if (!cfg_enable) begin
      fe_hold_valid_r <= 1'b0;
      fe_pend_wr_s12  <= 1'b0;
      fe_sums_out_s12 <= 1'b0;
    end else begin
      fe_hold_valid_r <= fe_hold_take | (fe_hold_valid_r & ~fe_tile_end_s11);
      fe_pend_wr_s12  <= fe_tile_end_s11 & (fe_line_s11 != LAST_LINE);
      fe_sums_out_s12 <= fe_tile_end_s11 & (fe_line_s11 == LAST_LINE);
    end
  end

  // The whole word is rewritten, so a line that parks no pooled bits writes
  // back the ones it read.
  always @(posedge clk) begin
    fe_pool_data_s12 <= fe_pool_store_s11 ? {^{fe_pool_row_r, fe_tag_s11}, fe_pool_row_r} : fe_pend_pool_s11;
    fe_sums_data_s12 <= {^{fe_sums_field_s11, fe_tag_s11}, fe_sums_field_s11};
    fe_tile_s12 <= fe_tile_s11;
  end

  // Pending store by tile column. Tile ends are at least 16 cycles apart, so
  // a read in stage 9 never meets a write in stage 12.
  mlg_ram_1p #(
      .DEPTH (PENDING_DEPTH),
      .WIDTH (PENDING_WORD_W),
      .ADDR_W(TILE_COORD_W)
  ) u_pend_ram (
      .clk      (clk),
      .ram_ce   (fe_pend_rd_s9 | fe_pend_wr_s12),
      .ram_we   (fe_pend_wr_s12),
      .ram_addr (fe_pend_wr_s12 ? fe_tile_s12 : fe_event_s9[EVENT_TILE_LSB+:TILE_COORD_W]),
      .ram_wdata({fe_sums_data_s12, fe_pool_data_s12}),
      .ram_rdata(fe_pend_rdata)
  );

  // Map writes: a finished pooled row after stage 11, the last line's sums
  // word one cycle later, so that it carries a parity error of that row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_map_wr_valid_r <= 1'b0;
    end else if (!cfg_enable) begin
      fe_map_wr_valid_r <= 1'b0;
    end else begin
      fe_map_wr_valid_r <= fe_pool_out_s11 | fe_sums_out_s12;
    end
  end

  always @(posedge clk) begin
    if (fe_sums_out_s12) begin
      fe_map_wr_tile_r <= fe_tile_s12;
      fe_map_wr_word_r <= MAP_SUMS_WORD;
      fe_map_wr_data_r <= {{(MAP_WORD_W - SUMS_PENDING_W) {1'b0}}, fe_sums_data_s12};
    end else begin
      fe_map_wr_tile_r <= fe_tile_s11;
      fe_map_wr_word_r <= fe_block_row_s11[BLOCK_ROW_W-1:1] - 2'd1;
      fe_map_wr_data_r <= {^{fe_pooled_s11, fe_tag_s11}, fe_pooled_s11};
    end
  end

  assign fe_map_wr_valid = fe_map_wr_valid_r;
  assign fe_map_wr_tile = fe_map_wr_tile_r;
  assign fe_map_wr_word = fe_map_wr_word_r;
  assign fe_map_wr_data = fe_map_wr_data_r;

  assign fe_busy = fe_valid_s2 | fe_valid_s3 | fe_valid_s4 | fe_wr_valid_s5 | fe_event_valid_s5 |
      fe_event_valid_s6 | fe_event_valid_s7 | fe_event_valid_s8 | fe_event_valid_s9 | fe_event_valid_s10 |
      fe_event_valid_s11 | fe_hold_valid_r | fe_pend_wr_s12 | fe_sums_out_s12 | fe_map_wr_valid_r;

endmodule
