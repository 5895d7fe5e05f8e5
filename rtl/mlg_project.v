// Projection engine of one channel. A tile takes 16 reads of the finished
// half: the eight column pairs give the tile sum, and the same pairs read
// again are centred and fed two columns per cycle into 64 accumulators, with
// the matrix signs made by the generator alongside. Tiles start back to back
// as long as the result queue has room for them when they finish.
module mlg_project #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_proj_seed,
    enc_row_start,
    enc_row_go,
    enc_row_half,
    enc_row_tiles,
    enc_res_count,
    enc_rd_valid,
    enc_rd_half,
    enc_rd_addr,
    enc_rd_sat_valid,
    enc_rd_data,
    enc_rd_sat,
    enc_res_valid,
    enc_res_sig,
    enc_res_bright,
    enc_res_satcnt,
    enc_res_col,
    enc_eng_busy
);

  `include "mlg_params.vh"

  localparam SEED_W = 32;
  localparam PAIR_ADDR_W = PIX_COORD_W - 1;
  localparam WORD_W = 2 * COLSUM_W;
  localparam PAIR_SEL_W = 3;
  localparam READS_PER_TILE = 16;
  localparam READ_CNT_W = 4;
  localparam integer LAST_READ_NUM = READS_PER_TILE - 1;
  localparam integer SAT_READ_NUM = READS_PER_TILE / 2;
  localparam [READ_CNT_W-1:0] LAST_READ = LAST_READ_NUM[READ_CNT_W-1:0];
  localparam [READ_CNT_W-1:0] SAT_READ = SAT_READ_NUM[READ_CNT_W-1:0];
  localparam [PAIR_SEL_W-1:0] FIRST_PAIR = 3'd0;
  localparam [PAIR_SEL_W-1:0] LAST_PAIR = 3'd7;
  localparam RES_DEPTH = 2;
  localparam RES_CNT_W = 2;
  localparam SCALE_SHIFT = 4;
  localparam PAIR_SUM_W = CENTERED_W + 1;
  localparam NUM_PROJ = SIG_W;
  localparam PROJ_LOW_W = 14;
  localparam PROJ_HIGH_W = PROJ_W - PROJ_LOW_W;

  input wire clk;
  input wire rst_n;
  input wire cfg_enable;
  input wire [SEED_W-1:0] cfg_proj_seed;

  // Finished row
  input wire enc_row_start;
  input wire enc_row_go;
  input wire enc_row_half;
  input wire [FRAME_TILES_W-1:0] enc_row_tiles;
  input wire [RES_CNT_W-1:0] enc_res_count;

  // Column-sum reads
  output wire enc_rd_valid;
  output wire enc_rd_half;
  output wire [PAIR_ADDR_W-1:0] enc_rd_addr;
  output wire enc_rd_sat_valid;
  input wire [WORD_W-1:0] enc_rd_data;
  input wire [SAT_COUNT_W-1:0] enc_rd_sat;

  // Tile result
  output wire enc_res_valid;
  output wire [SIG_W-1:0] enc_res_sig;
  output wire [BRIGHT_W-1:0] enc_res_bright;
  output wire [SAT_COUNT_W-1:0] enc_res_satcnt;
  output wire [TILE_COORD_W-1:0] enc_res_col;
  output wire enc_eng_busy;

  // Read sequencer
  reg  [FRAME_TILES_W-1:0] enc_next_tile_r;
  reg                      enc_reading_r;
  reg  [   READ_CNT_W-1:0] enc_read_cnt_r;
  reg  [ TILE_COORD_W-1:0] enc_read_tile_r;
  reg  [    RES_CNT_W-1:0] enc_in_flight_r;

  wire                     enc_seq_free;
  wire                     enc_room;
  wire                     enc_start;
  wire                     enc_done;

  // Stage 1: memory read cycle
  reg                      enc_valid_s1;
  reg                      enc_pass_s1;
  reg  [   PAIR_SEL_W-1:0] enc_pair_s1;
  reg  [ TILE_COORD_W-1:0] enc_tile_s1;

  // Stage 2: tile sum, then centring
  reg                      enc_valid_s2;
  reg                      enc_pass_s2;
  reg  [   PAIR_SEL_W-1:0] enc_pair_s2;
  reg  [ TILE_COORD_W-1:0] enc_tile_s2;
  reg  [    TILESUM_W-1:0] enc_tile_sum_r;

  wire [     COLSUM_W-1:0] enc_low_s2;
  wire [     COLSUM_W-1:0] enc_high_s2;
  wire [    TILESUM_W-1:0] enc_sum_base_s2;
  wire [   CENTERED_W-1:0] enc_tile_sum_wide_s2;

  // Stage 3: pair sum and difference, generator
  reg                      enc_valid_s3;
  reg  [   PAIR_SEL_W-1:0] enc_pair_s3;
  reg  [   CENTERED_W-1:0] enc_center_low_s3;
  reg  [   CENTERED_W-1:0] enc_center_high_s3;
  reg  [       PRNG_W-1:0] enc_gen_state_r;

  wire [       PRNG_W-1:0] enc_seed_state;
  wire [       PRNG_W-1:0] enc_gen_in_s3;
  wire [       PRNG_W-1:0] enc_gen_low_s3;
  wire [       PRNG_W-1:0] enc_gen_high_s3;

  // Stage 4: projection accumulators
  reg                      enc_valid_s4;
  reg                      enc_first_s4;
  reg  [   PAIR_SEL_W-1:0] enc_pair_s4;
  reg  [   PAIR_SUM_W-1:0] enc_pair_sum_s4;
  reg  [   PAIR_SUM_W-1:0] enc_pair_diff_s4;
  reg  [       PRNG_W-1:0] enc_sign_low_s4;
  reg  [       PRNG_W-1:0] enc_diff_sel_s4;

  // Stage 5: signs
  reg                      enc_valid_s5;

  // Tile attributes, caught at the start of the second pass. The next tile
  // overwrites them 16 cycles later, after this tile's result has left.
  reg  [     BRIGHT_W-1:0] enc_bright_r;
  reg  [  SAT_COUNT_W-1:0] enc_satcnt_r;
  reg  [ TILE_COORD_W-1:0] enc_col_r;

  // Read sequencer
  assign enc_seq_free = ~enc_reading_r | (enc_read_cnt_r == LAST_READ);
  assign enc_room = ({1'b0, enc_res_count} + {1'b0, enc_in_flight_r}) < RES_DEPTH;
  assign enc_start = enc_row_go & ~enc_row_start & enc_seq_free & enc_room &
      (enc_next_tile_r < enc_row_tiles);
  assign enc_done = enc_valid_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_next_tile_r <= {FRAME_TILES_W{1'b0}};
      enc_reading_r   <= 1'b0;
      enc_read_cnt_r  <= {READ_CNT_W{1'b0}};
      enc_read_tile_r <= {TILE_COORD_W{1'b0}};
      enc_in_flight_r <= {RES_CNT_W{1'b0}};
    end else if (!cfg_enable) begin
      enc_next_tile_r <= {FRAME_TILES_W{1'b0}};
      enc_reading_r   <= 1'b0;
      enc_read_cnt_r  <= {READ_CNT_W{1'b0}};
      enc_in_flight_r <= {RES_CNT_W{1'b0}};
    end else begin
      if (enc_row_start) begin
        enc_next_tile_r <= {FRAME_TILES_W{1'b0}};
      end else if (enc_start) begin
        enc_next_tile_r <= enc_next_tile_r + 1'b1;
      end

      if (enc_start) begin
        enc_reading_r   <= 1'b1;
        enc_read_cnt_r  <= {READ_CNT_W{1'b0}};
        enc_read_tile_r <= enc_next_tile_r[TILE_COORD_W-1:0];
      end else if (enc_reading_r) begin
        enc_reading_r  <= (enc_read_cnt_r != LAST_READ);
        enc_read_cnt_r <= enc_read_cnt_r + 1'b1;
      end

      enc_in_flight_r <= enc_in_flight_r + {{(RES_CNT_W - 1) {1'b0}}, enc_start} -
          {{(RES_CNT_W - 1) {1'b0}}, enc_done};
    end
  end

  assign enc_rd_valid = enc_reading_r;
  assign enc_rd_half = enc_row_half;
  assign enc_rd_addr = {enc_read_tile_r, enc_read_cnt_r[PAIR_SEL_W-1:0]};
  assign enc_rd_sat_valid = enc_reading_r & (enc_read_cnt_r == SAT_READ);
  assign enc_eng_busy = enc_reading_r | (enc_in_flight_r != {RES_CNT_W{1'b0}});

  // Stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_valid_s1 <= 1'b0;
      enc_valid_s2 <= 1'b0;
      enc_valid_s3 <= 1'b0;
      enc_valid_s4 <= 1'b0;
      enc_valid_s5 <= 1'b0;
    end else if (!cfg_enable) begin
      enc_valid_s1 <= 1'b0;
      enc_valid_s2 <= 1'b0;
      enc_valid_s3 <= 1'b0;
      enc_valid_s4 <= 1'b0;
      enc_valid_s5 <= 1'b0;
    end else begin
      enc_valid_s1 <= enc_reading_r;
      enc_valid_s2 <= enc_valid_s1;
      enc_valid_s3 <= enc_valid_s2 & enc_pass_s2;
      enc_valid_s4 <= enc_valid_s3;
      enc_valid_s5 <= enc_valid_s4 & (enc_pair_s4 == LAST_PAIR);
    end
  end

  // Read tags
  always @(posedge clk) begin
    enc_pass_s1 <= enc_read_cnt_r[PAIR_SEL_W];
    enc_pair_s1 <= enc_read_cnt_r[PAIR_SEL_W-1:0];
    enc_tile_s1 <= enc_read_tile_r;
    enc_pass_s2 <= enc_pass_s1;
    enc_pair_s2 <= enc_pair_s1;
    enc_tile_s2 <= enc_tile_s1;
  end

  // Tile sum over the first pass
  assign enc_low_s2 = enc_rd_data[COLSUM_W-1:0];
  assign enc_high_s2 = enc_rd_data[WORD_W-1:COLSUM_W];
  assign enc_sum_base_s2 = (enc_pair_s2 == FIRST_PAIR) ? {TILESUM_W{1'b0}} : enc_tile_sum_r;
  assign enc_tile_sum_wide_s2 = {{(CENTERED_W - TILESUM_W) {1'b0}}, enc_tile_sum_r};

  always @(posedge clk) begin
    if (enc_valid_s2 & ~enc_pass_s2) begin
      enc_tile_sum_r <= enc_sum_base_s2 + {{(TILESUM_W - COLSUM_W) {1'b0}}, enc_low_s2} +
          {{(TILESUM_W - COLSUM_W) {1'b0}}, enc_high_s2};
    end
  end

  // Centring, D = 16 * S - T
  always @(posedge clk) begin
    enc_pair_s3 <= enc_pair_s2;
    enc_center_low_s3 <= {{(CENTERED_W - COLSUM_W - SCALE_SHIFT) {1'b0}}, enc_low_s2,
                          {SCALE_SHIFT{1'b0}}} - enc_tile_sum_wide_s2;
    enc_center_high_s3 <= {{(CENTERED_W - COLSUM_W - SCALE_SHIFT) {1'b0}}, enc_high_s2,
                           {SCALE_SHIFT{1'b0}}} - enc_tile_sum_wide_s2;
  end

  always @(posedge clk) begin
    if (enc_valid_s2 & enc_pass_s2 & (enc_pair_s2 == FIRST_PAIR)) begin
      enc_bright_r <= enc_tile_sum_r[TILESUM_W-1:TILESUM_W-BRIGHT_W];
      enc_satcnt_r <= enc_rd_sat;
      enc_col_r    <= enc_tile_s2;
    end
  end

  // Generator, two rows per cycle from s0 = {~seed, seed}
  assign enc_seed_state = {~cfg_proj_seed, cfg_proj_seed};
  assign enc_gen_in_s3  = (enc_pair_s3 == FIRST_PAIR) ? enc_seed_state : enc_gen_state_r;

  mlg_prng_step #(
      .STEPS(1)
  ) u_gen_low (
      .prng_in (enc_gen_in_s3),
      .prng_out(enc_gen_low_s3)
  );

  mlg_prng_step #(
      .STEPS(1)
  ) u_gen_high (
      .prng_in (enc_gen_low_s3),
      .prng_out(enc_gen_high_s3)
  );

  always @(posedge clk) begin
    if (enc_valid_s3) begin
      enc_gen_state_r <= enc_gen_high_s3;
    end
  end

  // Pair sum and difference, shared by all projections
  always @(posedge clk) begin
    enc_pair_s4 <= enc_pair_s3;
    enc_first_s4 <= (enc_pair_s3 == FIRST_PAIR);
    enc_pair_sum_s4 <= {enc_center_low_s3[CENTERED_W-1], enc_center_low_s3} +
        {enc_center_high_s3[CENTERED_W-1], enc_center_high_s3};
    enc_pair_diff_s4 <= {enc_center_low_s3[CENTERED_W-1], enc_center_low_s3} -
        {enc_center_high_s3[CENTERED_W-1], enc_center_high_s3};
    enc_sign_low_s4 <= enc_gen_low_s3;
    enc_diff_sel_s4 <= enc_gen_low_s3 ^ enc_gen_high_s3;
  end

  // Projection accumulators. With matrix signs a (column 2k) and b (column
  // 2k+1), the term is +-(Da + Db) when a equals b and +-(Da - Db) otherwise,
  // negated when a is -1.
  //
  // Each accumulator is split into a low and a high part, and the carry out
  // of the low part reaches the high part one pair later, which halves the
  // carry chain. The last carry is added where the sign is taken.
  genvar proj;
  generate
    for (proj = 0; proj < NUM_PROJ; proj = proj + 1) begin : g_proj
      wire                   enc_use_diff_s4;
      wire                   enc_negate_s4;
      wire [ PAIR_SUM_W-1:0] enc_pick_s4;
      wire [     PROJ_W-1:0] enc_term_s4;
      wire [ PROJ_LOW_W-1:0] enc_low_base_s4;
      wire [PROJ_HIGH_W-1:0] enc_high_base_s4;
      wire                   enc_carry_in_s4;
      wire [   PROJ_LOW_W:0] enc_low_sum_s4;
      wire [PROJ_HIGH_W-1:0] enc_high_s5;
      reg  [ PROJ_LOW_W-1:0] enc_low_r;
      reg  [PROJ_HIGH_W-1:0] enc_high_r;
      reg                    enc_carry_r;

      assign enc_use_diff_s4 = enc_diff_sel_s4[proj];
      assign enc_negate_s4 = enc_sign_low_s4[proj];
      assign enc_pick_s4 = enc_use_diff_s4 ? enc_pair_diff_s4 : enc_pair_sum_s4;
      assign enc_term_s4 = {{(PROJ_W - PAIR_SUM_W) {enc_pick_s4[PAIR_SUM_W-1]}}, enc_pick_s4} ^
          {PROJ_W{enc_negate_s4}};

      // Split sum, restarted at the first pair
      assign enc_low_base_s4 = enc_first_s4 ? {PROJ_LOW_W{1'b0}} : enc_low_r;
      assign enc_high_base_s4 = enc_first_s4 ? {PROJ_HIGH_W{1'b0}} : enc_high_r;
      assign enc_carry_in_s4 = ~enc_first_s4 & enc_carry_r;
      assign enc_low_sum_s4 = {1'b0, enc_low_base_s4} + {1'b0, enc_term_s4[PROJ_LOW_W-1:0]} +
          {{PROJ_LOW_W{1'b0}}, enc_negate_s4};

      always @(posedge clk) begin
        if (enc_valid_s4) begin
          enc_low_r <= enc_low_sum_s4[PROJ_LOW_W-1:0];
          enc_carry_r <= enc_low_sum_s4[PROJ_LOW_W];
          enc_high_r  <= enc_high_base_s4 + enc_term_s4[PROJ_W-1:PROJ_LOW_W] +
              {{(PROJ_HIGH_W - 1) {1'b0}}, enc_carry_in_s4};
        end
      end

      // Signature bit: projection strictly positive
      assign enc_high_s5 = enc_high_r + {{(PROJ_HIGH_W - 1) {1'b0}}, enc_carry_r};
      assign enc_res_sig[proj] = ~enc_high_s5[PROJ_HIGH_W-1] & ((|enc_high_s5) | (|enc_low_r));
    end
  endgenerate

  assign enc_res_valid = enc_valid_s5;
  assign enc_res_bright = enc_bright_r;
  assign enc_res_satcnt = enc_satcnt_r;
  assign enc_res_col = enc_col_r;

endmodule
