// Band hasher lane of one channel. A tile is taken into a single slot and its
// band keys are hashed against six generator rows per cycle, the first six in
// the cycle of acceptance, so all 68 rows are done after 12 cycles. The rows
// are the same for every tile, so each cycle's six are computed a cycle ahead,
// and only their bits of the word index and the bit positions are kept.
// Markers take the slot for one cycle and pass unchanged.
module mlg_hasher #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_hash_seed,
    cfg_bands,
    cfg_part_size,
    core_time,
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
    hsh_out_valid,
    hsh_out_ready,
    hsh_out_kind,
    hsh_out_idx,
    hsh_out_pos,
    hsh_out_bright,
    hsh_out_satcnt,
    hsh_out_col,
    hsh_out_row,
    hsh_out_cfg,
    hsh_out_flags,
    hsh_out_invalid,
    hsh_out_stamp
);

  `include "mlg_params.vh"

  localparam SEED_W = 32;
  localparam TIME_W = 16;
  localparam BYTE_W = 8;
  localparam SIG_BYTES = SIG_W / BYTE_W;
  localparam HASH_KEEP_W = HASH_IDX_W + POS_VEC_W;
  localparam HASH_CYCLES = (HASH_ROWS + HASH_ROWS_PER_CYCLE - 1) / HASH_ROWS_PER_CYCLE;
  localparam CYCLE_W = 4;
  localparam KEY_PAD_W = (1 << CYCLE_W) * HASH_ROWS_PER_CYCLE;
  localparam integer LAST_CYCLE_NUM = HASH_CYCLES - 1;
  localparam [CYCLE_W-1:0] LAST_CYCLE = LAST_CYCLE_NUM[CYCLE_W-1:0];
  localparam IDX_BASE_W = 6;
  localparam ROWS_KEEP_W = HASH_ROWS_PER_CYCLE * HASH_KEEP_W;
  localparam CHAINS = 3;
  localparam CHAIN_SEED = 0;
  localparam CHAIN_START = 1;
  localparam CHAIN_STEP = 2;

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire cfg_enable;
  input wire [SEED_W-1:0] cfg_hash_seed;
  input wire [BAND_CNT_W-1:0] cfg_bands;
  input wire [PART_SIZE_W-1:0] cfg_part_size;
  input wire [TIME_W-1:0] core_time;

  // Tiles from the encoder
  input wire enc_out_valid;
  output wire enc_out_ready;
  input wire [KIND_W-1:0] enc_out_kind;
  input wire [SIG_W-1:0] enc_out_sig;
  input wire [BRIGHT_W-1:0] enc_out_bright;
  input wire [SAT_COUNT_W-1:0] enc_out_satcnt;
  input wire [TILE_COORD_W-1:0] enc_out_col;
  input wire [TILE_COORD_W-1:0] enc_out_row;
  input wire [FCFG_W-1:0] enc_out_cfg;
  input wire [FFLAG_W-1:0] enc_out_flags;
  input wire enc_out_invalid;

  // Hashed tiles to learning control
  output wire hsh_out_valid;
  input wire hsh_out_ready;
  output wire [KIND_W-1:0] hsh_out_kind;
  output wire [MAX_BANDS*HASH_IDX_W-1:0] hsh_out_idx;
  output wire [MAX_BANDS*POS_VEC_W-1:0] hsh_out_pos;
  output wire [BRIGHT_W-1:0] hsh_out_bright;
  output wire [SAT_COUNT_W-1:0] hsh_out_satcnt;
  output wire [TILE_COORD_W-1:0] hsh_out_col;
  output wire [TILE_COORD_W-1:0] hsh_out_row;
  output wire [FCFG_W-1:0] hsh_out_cfg;
  output wire [FFLAG_W-1:0] hsh_out_flags;
  output wire hsh_out_invalid;
  output wire [TIME_W-1:0] hsh_out_stamp;

  // Slot control
  reg                                              hsh_full_r;
  reg                                              hsh_done_r;
  reg  [                              CYCLE_W-1:0] hsh_cycle_r;
  wire                                             hsh_accept;
  wire                                             hsh_accept_tile;
  wire                                             hsh_last_cycle;
  wire                                             hsh_step;
  wire                                             hsh_out_take;

  // Item held in the slot
  reg  [                               KIND_W-1:0] hsh_kind_r;
  reg  [                                SIG_W-1:0] hsh_sig_r;
  reg  [                             BRIGHT_W-1:0] hsh_bright_r;
  reg  [                          SAT_COUNT_W-1:0] hsh_satcnt_r;
  reg  [                         TILE_COORD_W-1:0] hsh_col_r;
  reg  [                         TILE_COORD_W-1:0] hsh_row_r;
  reg  [                               FCFG_W-1:0] hsh_cfg_r;
  reg  [                              FFLAG_W-1:0] hsh_flags_r;
  reg                                              hsh_invalid_r;
  reg  [                               TIME_W-1:0] hsh_stamp_r;

  // Generator rows, as kept bits per row and the last row's whole state
  wire [                        CHAINS*PRNG_W-1:0] hsh_chain_in;
  wire [CHAINS*(HASH_ROWS_PER_CYCLE-1)*PRNG_W-1:0] hsh_chain_links;
  wire [                   CHAINS*ROWS_KEEP_W-1:0] hsh_chain_keep;
  wire [                        CHAINS*PRNG_W-1:0] hsh_chain_last;
  reg  [                          ROWS_KEEP_W-1:0] hsh_start_keep_r;
  reg  [                               PRNG_W-1:0] hsh_start_last_r;
  reg  [                          ROWS_KEEP_W-1:0] hsh_step_keep_r;
  reg  [                               PRNG_W-1:0] hsh_step_last_r;
  wire [                          ROWS_KEEP_W-1:0] hsh_keep_now;

  // Band accumulators
  reg  [                MAX_BANDS*HASH_KEEP_W-1:0] hsh_acc_r;
  wire [                MAX_BANDS*HASH_KEEP_W-1:0] hsh_acc_next;
  wire [                            MAX_BANDS-1:0] hsh_band_on;
  wire [                           HASH_IDX_W-1:0] hsh_idx_mask;

  // Handshake
  assign hsh_accept = enc_out_valid & ~hsh_full_r;
  assign hsh_accept_tile = hsh_accept & (enc_out_kind == KIND_TILE);
  assign hsh_last_cycle = (hsh_cycle_r == LAST_CYCLE);
  assign hsh_step = hsh_full_r & ~hsh_done_r;
  assign hsh_out_take = hsh_full_r & hsh_done_r & hsh_out_ready;

  // Slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hsh_full_r  <= 1'b0;
      hsh_done_r  <= 1'b0;
      hsh_cycle_r <= {CYCLE_W{1'b0}};
    end else if (!cfg_enable) begin
      hsh_full_r  <= 1'b0;
      hsh_done_r  <= 1'b0;
      hsh_cycle_r <= {CYCLE_W{1'b0}};
    end else if (hsh_accept) begin
      hsh_full_r  <= 1'b1;
      hsh_done_r  <= ~hsh_accept_tile;
      hsh_cycle_r <= {{(CYCLE_W - 1) {1'b0}}, 1'b1};
    end else if (hsh_step) begin
      hsh_done_r  <= hsh_last_cycle;
      hsh_cycle_r <= hsh_cycle_r + 1'b1;
    end else if (hsh_out_take) begin
      hsh_full_r <= 1'b0;
      hsh_done_r <= 1'b0;
    end
  end

  // Item capture
  always @(posedge clk) begin
    if (hsh_accept) begin
      hsh_kind_r    <= enc_out_kind;
      hsh_sig_r     <= enc_out_sig;
      hsh_bright_r  <= enc_out_bright;
      hsh_satcnt_r  <= enc_out_satcnt;
      hsh_col_r     <= enc_out_col;
      hsh_row_r     <= enc_out_row;
      hsh_cfg_r     <= enc_out_cfg;
      hsh_flags_r   <= enc_out_flags;
      hsh_invalid_r <= enc_out_invalid;
      hsh_stamp_r   <= core_time;
    end
  end

  // Generator rows
  // Three chains of six steps: the rows of the acceptance cycle from the
  // seed, those of the first step from the last of these, and those of each
  // later step from the last row held for the current one. The seed is
  // locked while the channel is enabled, so the acceptance rows are simply
  // refreshed every cycle.
  assign hsh_chain_in[CHAIN_SEED*PRNG_W+:PRNG_W]  = {~cfg_hash_seed, cfg_hash_seed};
  assign hsh_chain_in[CHAIN_START*PRNG_W+:PRNG_W] = hsh_start_last_r;
  assign hsh_chain_in[CHAIN_STEP*PRNG_W+:PRNG_W]  = hsh_step_last_r;

  genvar chain;
  genvar row;
  generate
    for (chain = 0; chain < CHAINS; chain = chain + 1) begin : g_chain
      for (row = 0; row < HASH_ROWS_PER_CYCLE; row = row + 1) begin : g_row
        localparam ROW_INDEX = chain * HASH_ROWS_PER_CYCLE + row;
        localparam LINK_INDEX = chain * (HASH_ROWS_PER_CYCLE - 1) + row;
        wire [PRNG_W-1:0] hsh_row_in;
        wire [PRNG_W-1:0] hsh_row_out;

        if (row == 0) begin : g_first
          assign hsh_row_in = hsh_chain_in[chain*PRNG_W+:PRNG_W];
        end else begin : g_next
          assign hsh_row_in = hsh_chain_links[(LINK_INDEX-1)*PRNG_W+:PRNG_W];
        end

        mlg_prng_step #(
            .STEPS(1)
        ) u_step (
            .prng_in (hsh_row_in),
            .prng_out(hsh_row_out)
        );

        assign hsh_chain_keep[ROW_INDEX*HASH_KEEP_W+:HASH_KEEP_W] = {
          hsh_row_out[HASH_POS_LSB+:POS_VEC_W], hsh_row_out[0+:HASH_IDX_W]
        };

        if (row == HASH_ROWS_PER_CYCLE - 1) begin : g_last
          assign hsh_chain_last[chain*PRNG_W+:PRNG_W] = hsh_row_out;
        end else begin : g_link
          assign hsh_chain_links[LINK_INDEX*PRNG_W+:PRNG_W] = hsh_row_out;
        end
      end
    end
  endgenerate

  // Rows of the acceptance cycle
  always @(posedge clk) begin
    hsh_start_keep_r <= hsh_chain_keep[CHAIN_SEED*ROWS_KEEP_W+:ROWS_KEEP_W];
    hsh_start_last_r <= hsh_chain_last[CHAIN_SEED*PRNG_W+:PRNG_W];
  end

  // Rows of the next step
  always @(posedge clk) begin
    if (hsh_step) begin
      hsh_step_keep_r <= hsh_chain_keep[CHAIN_STEP*ROWS_KEEP_W+:ROWS_KEEP_W];
      hsh_step_last_r <= hsh_chain_last[CHAIN_STEP*PRNG_W+:PRNG_W];
    end else if (hsh_accept_tile) begin
      hsh_step_keep_r <= hsh_chain_keep[CHAIN_START*ROWS_KEEP_W+:ROWS_KEEP_W];
      hsh_step_last_r <= hsh_chain_last[CHAIN_START*PRNG_W+:PRNG_W];
    end
  end

  assign hsh_keep_now = hsh_step ? hsh_step_keep_r : hsh_start_keep_r;

  // Band keys and accumulation
  genvar band;
  generate
    for (band = 0; band < MAX_BANDS; band = band + 1) begin : g_band
      reg     [          KEY_PAD_W-1:0] hsh_key;
      wire    [HASH_ROWS_PER_CYCLE-1:0] hsh_key_bits;
      wire    [HASH_ROWS_PER_CYCLE-1:0] hsh_first_bits;
      reg     [        HASH_KEEP_W-1:0] hsh_sum;
      integer                           pos_m;
      integer                           bands_n;
      integer                           row_j;

      // Key of this band
      // Byte m of the key is signature byte band + m * n. The loops only
      // unroll over constants, so each key byte is a small select on n.
      always @(*) begin
        hsh_key = {KEY_PAD_W{1'b0}};
        hsh_key[SIG_W+:BRIGHT_W] = hsh_bright_r;
        for (pos_m = 0; pos_m < SIG_BYTES; pos_m = pos_m + 1) begin
          for (bands_n = 1; bands_n <= MAX_BANDS; bands_n = bands_n + 1) begin
            if ((cfg_bands == bands_n[BAND_CNT_W-1:0]) && (band + pos_m * bands_n < SIG_BYTES)) begin
              hsh_key[pos_m*BYTE_W+:BYTE_W] = hsh_sig_r[(band+pos_m*bands_n)*BYTE_W+:BYTE_W];
            end
          end
        end
      end

      // In the acceptance cycle the rows cover key byte 0, which is signature
      // byte b for every n.
      assign hsh_first_bits = enc_out_sig[band*BYTE_W+:HASH_ROWS_PER_CYCLE];
      assign hsh_key_bits = hsh_step ? hsh_key[hsh_cycle_r*HASH_ROWS_PER_CYCLE+:HASH_ROWS_PER_CYCLE] :
          hsh_first_bits;

      always @(*) begin
        hsh_sum = hsh_step ? hsh_acc_r[band*HASH_KEEP_W+:HASH_KEEP_W] : {HASH_KEEP_W{1'b0}};
        for (row_j = 0; row_j < HASH_ROWS_PER_CYCLE; row_j = row_j + 1) begin
          hsh_sum = hsh_sum ^ ({HASH_KEEP_W{hsh_key_bits[row_j]}} &
              hsh_keep_now[row_j*HASH_KEEP_W+:HASH_KEEP_W]);
        end
      end

      assign hsh_acc_next[band*HASH_KEEP_W+:HASH_KEEP_W] = hsh_sum;
      assign hsh_band_on[band] = (band < cfg_bands);
    end
  endgenerate

  // Markers leave the accumulators at zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hsh_acc_r <= {(MAX_BANDS * HASH_KEEP_W) {1'b0}};
    end else if (hsh_accept) begin
      hsh_acc_r <= hsh_accept_tile ? hsh_acc_next : {(MAX_BANDS * HASH_KEEP_W) {1'b0}};
    end else if (hsh_step) begin
      hsh_acc_r <= hsh_acc_next;
    end
  end

  // Index mask and band selection
  assign hsh_idx_mask = ~({HASH_IDX_W{1'b1}} << (IDX_BASE_W + cfg_part_size));

  generate
    for (band = 0; band < MAX_BANDS; band = band + 1) begin : g_out
      wire [HASH_KEEP_W-1:0] hsh_hash;

      assign hsh_hash = hsh_acc_r[band*HASH_KEEP_W+:HASH_KEEP_W];
      assign hsh_out_idx[band*HASH_IDX_W+:HASH_IDX_W] =
          {HASH_IDX_W{hsh_band_on[band]}} & hsh_idx_mask & hsh_hash[0+:HASH_IDX_W];
      assign hsh_out_pos[band*POS_VEC_W+:POS_VEC_W] =
          {POS_VEC_W{hsh_band_on[band]}} & hsh_hash[HASH_IDX_W+:POS_VEC_W];
    end
  endgenerate

  // Outputs
  assign enc_out_ready   = ~hsh_full_r;
  assign hsh_out_valid   = hsh_full_r & hsh_done_r;
  assign hsh_out_kind    = hsh_kind_r;
  assign hsh_out_bright  = hsh_bright_r;
  assign hsh_out_satcnt  = hsh_satcnt_r;
  assign hsh_out_col     = hsh_col_r;
  assign hsh_out_row     = hsh_row_r;
  assign hsh_out_cfg     = hsh_cfg_r;
  assign hsh_out_flags   = hsh_flags_r;
  assign hsh_out_invalid = hsh_invalid_r;
  assign hsh_out_stamp   = hsh_stamp_r;

endmodule
