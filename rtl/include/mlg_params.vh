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
localparam COLSUM_W = 16;
localparam TILESUM_W = 20;
localparam CENTERED_W = 22;
localparam PROJ_W = 27;
localparam PRNG_W = 64;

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
