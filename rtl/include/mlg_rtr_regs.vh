// Router APB register map: byte offsets and fields

localparam RTR_REG_ADDR_W = 12;

// Global registers
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_ID = 12'h000;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_IN_ENABLE = 12'h004;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_OUT_ENABLE = 12'h008;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_STATUS = 12'h00C;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_MAX_WORDS0 = 12'h010;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_HOLDOFF0 = 12'h020;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_DEFAULT_ROUTE = 12'h028;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_BUILD = 12'h02C;
localparam RTR_BUILD_INPUTS_LSB = 0;
localparam RTR_BUILD_OUTPUTS_LSB = 4;
localparam RTR_BUILD_RING_ADDR_LSB = 8;
localparam RTR_STATUS_EMPTY_LSB = 0;
localparam RTR_STATUS_CLOSED_LSB = 8;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_IRQ_ERR_STATUS = 12'h030;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_IRQ_ERR_ENABLE = 12'h034;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_IRQ_EVT_STATUS = 12'h038;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_IRQ_EVT_ENABLE = 12'h03C;
// QUANTUM of input i and output o at QUANTUM0 + 8 i + 4 o
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_QUANTUM0 = 12'h040;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_CORRECTED = 12'h060;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_UNCORRECTABLE = 12'h064;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_TMR_FIXES = 12'h068;

// Route entry n: ROUTE_MATCH at ROUTE0 + 8 n, ROUTE_DEST at ROUTE0 + 8 n + 4
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_ROUTE0 = 12'h100;
localparam RTR_ROUTE_STRIDE = 8;
localparam RTR_MATCH_APID_LSB = 0;
localparam RTR_MATCH_MASK_LSB = 16;
localparam RTR_MATCH_VALID_BIT = 31;
localparam RTR_DEST_INPUTS_LSB = 0;
localparam RTR_DEST_OUTPUTS_LSB = 8;

// Input counters at INPUT_COUNTERS0 + 0x40 i, output counters at
// OUTPUT_COUNTERS0 + 0x20 o, one word each in the order below
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_INPUT_COUNTERS0 = 12'h200;
localparam RTR_INPUT_COUNTER_STRIDE = 12'h040;
localparam RTR_IN_COUNT_PACKETS = 0;
localparam RTR_IN_COUNT_WORDS = 1;
// Drop kind k at word 2 + k
localparam RTR_IN_COUNT_DROP0 = 2;
localparam RTR_IN_COUNTERS = 12;
localparam [RTR_REG_ADDR_W-1:0] RTR_REG_OUTPUT_COUNTERS0 = 12'h300;
localparam RTR_OUTPUT_COUNTER_STRIDE = 12'h020;
localparam RTR_OUT_COUNT_PACKETS = 0;
localparam RTR_OUT_COUNT_WORDS = 1;
localparam RTR_OUT_COUNT_FLUSHED = 2;
localparam RTR_OUT_COUNT_POISONED = 3;
localparam RTR_OUT_COUNT_FLUSHES = 4;
localparam RTR_OUT_COUNTERS = 5;

localparam [31:0] RTR_ID_VALUE = 32'h4D4C_4752;

// Error causes
localparam RTR_ERR_CAUSES = 6;
localparam RTR_ERR_MALFORMED = 0;
localparam RTR_ERR_UNROUTED = 1;
localparam RTR_ERR_CORRECTED = 2;
localparam RTR_ERR_UNCORRECTABLE = 3;
localparam RTR_ERR_TMR = 4;
localparam RTR_ERR_POISONED = 5;

// Event causes: bit o is the hold-off flush of output o
localparam RTR_EVT_CAUSES = 2;
localparam RTR_EVT_FLUSH0 = 0;
