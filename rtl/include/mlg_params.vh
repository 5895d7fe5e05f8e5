// Shared widths, fields and codes. Included inside a module body after its
// parameter list, which must declare NUM_CHANNELS and BANK_DEPTH.

// Pixels and frames
localparam PIX_W = 12;
localparam PIX_BUS_W = 16;
localparam PIX_USER_W = 2;
localparam TILE_SIZE = 16;
localparam TILE_COORD_W = 6;
localparam FRAME_TILES_W = 7;
localparam MAX_WIDTH_PIX = 1024;
localparam PIX_COORD_W = 10;
localparam TILE_COUNT_W = 13;
localparam SAT_COUNT_W = 9;

// Tile features
localparam SIG_W = 64;
localparam BRIGHT_W = 4;
localparam TILESUM_W = 20;
localparam PRNG_W = 64;

// Encoder network
localparam BLOCKS_PER_TILE = 8;
localparam BLOCK_COL_W = PIX_COORD_W - 1;
localparam PAIR_SUM_W = 13;
localparam BLOCK_SUM_W = 14;
localparam CONV1_FILTERS = 16;
localparam CONV1_TAPS = 9;
localparam CONV1_KERNELS_W = CONV1_FILTERS * CONV1_TAPS;
localparam CONV1_RESP_W = 21;
localparam CONV1_THRESH_W = CONV1_FILTERS * CONV1_RESP_W;
localparam CONV1_POSITIONS = 6;
localparam POOL_POSITIONS = 3;
localparam POOL_ROW_W = POOL_POSITIONS * CONV1_FILTERS;
localparam MAP_W = POOL_POSITIONS * POOL_ROW_W;
localparam CONV2_FILTERS = SIG_W;
localparam CONV2_T2_W = 8;
localparam WEIGHT_ROW_W = MAP_W + CONV2_T2_W;
localparam WEIGHT_CHECK_W = 9;
localparam WEIGHT_CODE_W = WEIGHT_ROW_W + WEIGHT_CHECK_W;
localparam WEIGHT_ROWS = CONV2_FILTERS;
localparam WEIGHT_ROW_SEL_W = 6;
localparam [7:0] FILL_T2 = 8'd72;
localparam [CONV1_KERNELS_W-1:0] CONV1_KERNELS_RESET = {
  9'h0BA, 9'h155, 9'h0D8, 9'h036, 9'h1B0, 9'h01B, 9'h1EF, 9'h010,
  9'h054, 9'h111, 9'h092, 9'h038, 9'h124, 9'h049, 9'h1C0, 9'h007
};

// Line memory entry: pair sum and the two previous block rows, each field
// followed by its parity bit
localparam LINE_PAIR_LSB = 0;
localparam LINE_OLD_LSB = PAIR_SUM_W + 1;
localparam LINE_NEW_LSB = LINE_OLD_LSB + BLOCK_SUM_W + 1;
localparam LINE_WORD_W = LINE_NEW_LSB + BLOCK_SUM_W + 1;
localparam LINE_DEPTH = MAX_WIDTH_PIX / 2;

// Pooled map words: {half, tile column, word}. Words 0 to 2 hold pooled
// rows with parity in bit 48, word 3 the running sums.
localparam MAP_WORDS_PER_TILE = 4;
localparam MAP_WORD_SEL_W = 2;
localparam MAP_WORD_W = POOL_ROW_W + 1;
localparam MAP_ADDR_W = 1 + TILE_COORD_W + MAP_WORD_SEL_W;
localparam MAP_DEPTH = 2 * (MAX_WIDTH_PIX / TILE_SIZE) * MAP_WORDS_PER_TILE;
localparam [MAP_WORD_SEL_W-1:0] MAP_SUMS_WORD = 2'd3;
localparam SUMS_TILE_LSB = 0;
localparam SUMS_SAT_LSB = TILESUM_W;
localparam SUMS_INVALID_BIT = SUMS_SAT_LSB + SAT_COUNT_W;
localparam SUMS_PARITY_BIT = SUMS_INVALID_BIT + 1;

// Pending store word by tile column: the pooled bits of the last even conv
// row and their parity, then the running sums word and its parity
localparam PENDING_POOL_LSB = 0;
localparam PENDING_SUMS_LSB = POOL_ROW_W + 1;
localparam PENDING_WORD_W = PENDING_SUMS_LSB + SUMS_PARITY_BIT + 1;
localparam PENDING_DEPTH = MAX_WIDTH_PIX / TILE_SIZE;

// Encoder timing
localparam ENC_FRONT_DELAY = 16;
localparam CONV2_MAX_CYCLES = 80;
localparam WEIGHT_CMD_MAX_CYCLES = 8;
localparam WEIGHT_FILL_MAX_CYCLES = 80;
localparam WEIGHT_WALK_MAX_CYCLES = 8192;

// Bands and hashing
localparam NUM_BANKS = 8;
localparam BANK_SEL_W = 3;
localparam MAX_BANDS = 8;
localparam BAND_CNT_W = 4;
localparam KEY_W = SIG_W + BRIGHT_W;
localparam MAX_K = 4;
localparam K_CODE_W = 2;
localparam BITPOS_W = 6;
localparam POS_VEC_W = MAX_K * BITPOS_W;
localparam HASH_IDX_W = 11;
localparam HASH_POS_LSB = 16;
localparam SCORE_W = 4;

// Memory words
localparam DATA_W = 64;
localparam CHECK_W = 8;
localparam CODE_W = DATA_W + CHECK_W;
localparam BANK_ADDR_W = (BANK_DEPTH > 1024) ? 12 : 10;
localparam WORD_ADDR_W = BANK_ADDR_W + BANK_SEL_W;
localparam TOTAL_WORDS = BANK_DEPTH * NUM_BANKS;
localparam PART_UNIT_WORDS = 1024;
localparam PART_BASE_W = 5;
localparam PART_SIZE_W = 3;

// Requesters at a bank arbiter
localparam SRC_W = 3;
localparam SRC_SCRUB = 3'd4;
localparam SRC_HOST = 3'd5;
localparam SRC_NONE = 3'd7;
localparam NUM_SLOTS = 16;
localparam SLOT_SEL_W = 4;
localparam SLOT_OWNER_W = 4;
localparam WRITE_DELAY = 5;

// Tile stream item kinds
localparam KIND_W = 2;
localparam KIND_TILE = 2'd0;
localparam KIND_END = 2'd1;
localparam KIND_ABORT = 2'd2;

// Frame flags carried by the end and abort markers
localparam FFLAG_W = 3;
localparam FFLAG_OVERRUN = 0;
localparam FFLAG_WATCHDOG = 1;
localparam FFLAG_INGEST = 2;

// Per-frame settings sampled at the start of frame
localparam FCFG_LEARN = 0;
localparam FCFG_AGING = 1;
localparam FCFG_SWAP = 2;
localparam FCFG_LTHRESH_LSB = 3;
localparam FCFG_SATLIM_LSB = 7;
localparam FCFG_NOVELTY_LSB = 16;
localparam FCFG_TRIG_ON_LSB = 20;
localparam FCFG_TRIG_OFF_LSB = 33;
localparam FCFG_PERIOD_LSB = 46;
localparam FCFG_W = 54;

// Malformed frame kinds, in priority order on one pixel
localparam MAL_W = 3;
localparam MAL_SOF_IN_FRAME = 3'd0;
localparam MAL_SHORT_LINE = 3'd1;
localparam MAL_LONG_LINE = 3'd2;
localparam MAL_EARLY_EOF = 3'd3;
localparam MAL_LATE_EOF = 3'd4;
localparam MAL_MISSING_SOF = 3'd5;

// Telemetry packet
localparam PKT_BYTES = 104;
localparam PKT_WORDS = PKT_BYTES / 4;
localparam PKT_DATA_LEN = PKT_BYTES - 7;
localparam APID_W = 11;
localparam SEQ_W = 14;
localparam TOP_N = 16;
localparam HIST_BINS = 10;
localparam HIST_INVALID = 9;
localparam CNT_W = 16;
localparam TOKEN_W = 32;
localparam TOKEN_FRAC_W = 16;
localparam TOKEN_DECISION_DELAY = 2;
localparam TLM_DATA_W = 32;

// Frame record from the scorer to telemetry
localparam TOP_ENTRY_W = SCORE_W + BRIGHT_W + 2 * TILE_COORD_W + 1;
localparam REC_W = HIST_BINS * TILE_COUNT_W + TOP_N * TOP_ENTRY_W + TILE_COUNT_W + 6;

// Host ports and global settings
localparam REG_DATA_W = 32;
localparam APB_STRB_W = 4;
localparam APB_PROT_W = 3;
localparam AXI_ID_W = 4;
localparam AXI_ADDR_W = 18;
localparam AXI_LEN_W = 8;
localparam AXI_SIZE_W = 3;
localparam AXI_BURST_W = 2;
localparam AXI_RESP_W = 2;
localparam AXI_DATA_W = DATA_W;
localparam AXI_STRB_W = AXI_DATA_W / 8;
localparam SLOT_TABLE_W = NUM_SLOTS * SLOT_OWNER_W;
localparam SCRUB_INTERVAL_W = 16;
localparam TOKEN_CFG_W = 16;
localparam LATENCY_W = 16;
localparam CH_FIX_W = 6;
localparam STAMP_W = 16;

// Slot table owner codes
localparam OWNER_SCRUB = 4'd4;
localparam OWNER_HOST = 4'd5;
localparam OWNER_NONE = 4'd15;

// Pseudo-random generators
localparam PRNG_SEED_W = 32;
localparam [31:0] SEED_PAD = 32'hFFFF_FFFF;
localparam PRNG_SHIFT_A = 13;
localparam PRNG_SHIFT_B = 7;
localparam PRNG_SHIFT_C = 17;
localparam HASH_ROWS = KEY_W;
localparam HASH_ROWS_PER_CYCLE = 6;
