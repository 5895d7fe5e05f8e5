// Router widths, sizes and codes. Included inside a module body.

// Streams and packets
localparam RTR_WORD_W = 32;
localparam RTR_MAX_INPUTS = 4;
localparam RTR_MAX_OUTPUTS = 2;
localparam RTR_INPUT_INDEX_W = 2;
localparam RTR_OUTPUT_INDEX_W = 1;
localparam RTR_OUT_USER_W = 2;
localparam RTR_USER_START = 0;
localparam RTR_USER_POISON = 1;

// Primary header fields, word 0 and word 1
localparam RTR_VERSION_MSB = 31;
localparam RTR_VERSION_LSB = 29;
localparam RTR_APID_MSB = 26;
localparam RTR_APID_LSB = 16;
localparam RTR_APID_W = 11;
localparam [RTR_APID_W-1:0] RTR_APID_IDLE = 11'h7FF;
localparam RTR_DATA_LENGTH_MSB = 31;
localparam RTR_DATA_LENGTH_LSB = 16;
localparam RTR_DATA_LENGTH_W = 16;
// A packet of L words carries a data length of 4 L - 7
localparam RTR_LENGTH_OFFSET = 7;

// Packet lengths in words
localparam RTR_LENGTH_W = 9;
localparam RTR_MIN_WORDS = 2;
localparam RTR_MAX_WORDS_CAP = 256;
localparam RTR_QUANTUM_W = 12;
localparam RTR_QUANTUM_RESET = 256;

// Ring: two packet words and SECDED check bits per ring word
localparam RTR_PAIR_W = 2 * RTR_WORD_W;
localparam RTR_CHECK_W = 8;
localparam RTR_RING_W = RTR_PAIR_W + RTR_CHECK_W;
localparam RTR_RING_ADDR_MAX_W = 9;

// Packet queue
localparam RTR_QUEUE_DEPTH = 16;
localparam RTR_QUEUE_INDEX_W = 4;
localparam RTR_QUEUE_COUNT_W = 5;

// Route table
localparam RTR_ROUTES = 16;
localparam RTR_ROUTE_INDEX_W = 4;

// Drop kinds per input, one counter each
localparam RTR_DROP_KINDS = 10;
localparam RTR_DROP_NO_START = 0;
localparam RTR_DROP_CUT = 1;
localparam RTR_DROP_VERSION = 2;
localparam RTR_DROP_LENGTH = 3;
localparam RTR_DROP_EARLY_LAST = 4;
localparam RTR_DROP_MISSING_LAST = 5;
localparam RTR_DROP_DISABLED = 6;
localparam RTR_DROP_IDLE = 7;
localparam RTR_DROP_UNROUTED = 8;
localparam RTR_DROP_UNPERMITTED = 9;

// Counters and hold-off
localparam RTR_COUNTER_W = 32;
localparam RTR_HOLDOFF_W = 24;
