// Compressor widths, sizes and codes. Included inside a module body.

// Tiles and beats
localparam CMP_PIX_W = 12;
localparam CMP_PIX_BUS_W = 16;
localparam CMP_BEAT_W = 32;
localparam CMP_PIX_PER_BEAT = 2;
localparam CMP_TILE_SIZE = 16;
localparam CMP_BEATS_PER_TILE = 128;
localparam CMP_BEAT_INDEX_W = 7;
localparam CMP_BEATS_PER_BLOCK = 8;
localparam CMP_BLOCKS_PER_TILE = 16;
localparam CMP_BLOCK_INDEX_W = 4;
localparam CMP_BLOCK_BEAT_W = CMP_BEAT_INDEX_W - CMP_BLOCK_INDEX_W;
localparam [CMP_PIX_W-1:0] CMP_PIX_MAX = 12'd4095;

// Descriptor fields
localparam CMP_DESC_W = 32;
localparam CMP_DESC_RESERVED_MSB = 31;
localparam CMP_DESC_RESERVED_LSB = 30;
localparam CMP_DESC_CHANNEL_MSB = 29;
localparam CMP_DESC_CHANNEL_LSB = 28;
localparam CMP_DESC_FRAME_MSB = 27;
localparam CMP_DESC_FRAME_LSB = 16;
localparam CMP_DESC_ROW_MSB = 15;
localparam CMP_DESC_ROW_LSB = 10;
localparam CMP_DESC_COLUMN_MSB = 9;
localparam CMP_DESC_COLUMN_LSB = 4;
localparam CMP_DESC_SCORE_MSB = 3;
localparam CMP_DESC_SCORE_LSB = 0;
localparam CMP_CHANNELS = 4;
localparam CMP_CHANNEL_W = 2;

// Mapped values and block options
localparam CMP_DELTA_W = 12;
localparam CMP_K_MAX = 10;
localparam CMP_K_W = 4;
localparam CMP_SE_PAIR_LIMIT = 32;
localparam CMP_ID_W = 4;
localparam CMP_LOW_ID_W = 5;
localparam [CMP_LOW_ID_W-1:0] CMP_ID_ZERO_RUN = 5'b00000;
localparam [CMP_LOW_ID_W-1:0] CMP_ID_SECOND_EXT = 5'b00001;
localparam [CMP_ID_W-1:0] CMP_ID_FS = 4'b0001;
localparam [CMP_ID_W-1:0] CMP_ID_NO_COMP = 4'b1111;
localparam CMP_NO_COMP_BITS = 196;
localparam CMP_BLOCK_MAX_BITS = 217;
localparam CMP_OPTION_COST_W = 9;
localparam CMP_COST_W = 16;

// Code, pieces and words
localparam CMP_PIECE_W = 64;
localparam CMP_PIECE_LEN_W = 7;
localparam CMP_WORD_W = 32;
localparam CMP_CODE_BITS_W = 16;
localparam CMP_TILE_MAX_WORDS = 99;
localparam CMP_TILE_WORDS_W = 7;
localparam CMP_CUT_CODE_BITS = 3168;

// Packet ring and queue
localparam CMP_RING_DEPTH = 512;
localparam CMP_RING_ADDR_W = 9;
localparam CMP_RING_CHECK_W = 7;
localparam CMP_RING_CODE_W = CMP_WORD_W + CMP_RING_CHECK_W;
localparam CMP_QUEUE_DEPTH = 8;
localparam CMP_QUEUE_INDEX_W = 3;
localparam CMP_QUEUE_COUNT_W = 4;
localparam CMP_RING_COUNT_W = 10;
localparam CMP_HEADER_WORDS = 4;
localparam CMP_PACKET_MAX_WORDS = 104;
localparam CMP_APID_W = 11;
localparam CMP_SEQ_W = 14;
localparam CMP_CRC_W = 16;
localparam [CMP_CRC_W-1:0] CMP_CRC_POLY = 16'h1021;
localparam [CMP_CRC_W-1:0] CMP_CRC_INIT = 16'hFFFF;

// Drop kinds, one counter each
localparam CMP_DROP_KINDS = 9;
localparam CMP_DROP_NO_DESCRIPTOR = 0;
localparam CMP_DROP_DESC_IN_TILE = 1;
localparam CMP_DROP_EARLY_LAST = 2;
localparam CMP_DROP_MISSING_LAST = 3;
localparam CMP_DROP_LAST_ON_DESCRIPTOR = 4;
localparam CMP_DROP_RESERVED = 5;
localparam CMP_DROP_PIXEL_RANGE = 6;
localparam CMP_DROP_CHANNEL_OFF = 7;
localparam CMP_DROP_DISABLED = 8;

// Counters and hold-off
localparam CMP_COUNTER_W = 32;
localparam CMP_HOLDOFF_W = 24;
