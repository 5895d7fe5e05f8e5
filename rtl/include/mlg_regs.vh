// APB register map: byte offsets and field positions

localparam REG_ADDR_W = 12;
localparam CH_BLOCK_BASE = 12'h100;
localparam CH_BLOCK_SHIFT = 8;

// Global block
localparam REG_ID = 8'h00;
localparam REG_BUILD = 8'h04;
localparam REG_STATUS = 8'h08;
localparam REG_SLOT_TABLE0 = 8'h10;
localparam REG_SLOT_TABLE1 = 8'h14;
localparam REG_SCRUB_CTRL = 8'h18;
localparam REG_IRQ_ERR_STATUS = 8'h20;
localparam REG_IRQ_ERR_ENABLE = 8'h24;
localparam REG_IRQ_EVT_STATUS = 8'h28;
localparam REG_IRQ_EVT_ENABLE = 8'h2C;
localparam REG_SCRUB_ECC = 8'h30;
localparam REG_SCRUB_PASSES = 8'h34;
localparam REG_TMR_FIXES = 8'h38;
localparam REG_HOST_ECC = 8'h3C;
localparam REG_AXI_ERRORS = 8'h40;

localparam [31:0] ID_VALUE = 32'h4D4C_4741;
localparam [63:0] SLOT_TABLE_RESET = 64'h3210_5432_1054_3210;
localparam [15:0] SCRUB_INTERVAL_RESET = 16'd32;
localparam [15:0] SCRUB_INTERVAL_MIN = 16'd8;

// SCRUB_CTRL fields
localparam SCRUB_INTERVAL_LSB = 0;
localparam SCRUB_EN_BIT = 16;

// STATUS fields
localparam STATUS_INIT_DONE_BIT = 0;
localparam STATUS_ENABLED_LSB = 4;
localparam STATUS_BUSY_LSB = 8;

// Error interrupt causes
localparam IRQ_ERR_W = 10;
localparam ERR_MALFORMED = 0;
localparam ERR_OVERRUN = 1;
localparam ERR_CORRECTED = 2;
localparam ERR_UNCORRECTABLE = 3;
localparam ERR_TMR = 4;
localparam ERR_WATCHDOG = 5;
localparam ERR_CONFIG = 6;
localparam ERR_AXI = 7;
localparam ERR_DROP = 8;
localparam ERR_ENCODER = 9;

// Event interrupt causes
localparam IRQ_EVT_W = 8;
localparam EVT_TRIGGER_LSB = 0;
localparam EVT_DEGRADED_LSB = 4;

// Channel block, at CH_BLOCK_BASE + channel * 0x100
localparam REG_CH_CTRL = 8'h00;
localparam REG_CH_STATUS = 8'h04;
localparam REG_CH_FRAME_SIZE = 8'h08;
localparam REG_CH_PARTITION = 8'h0C;
localparam REG_CH_HASH_SEED = 8'h14;
localparam REG_CH_HASH_CFG = 8'h18;
localparam REG_CH_PIXEL = 8'h1C;
localparam REG_CH_LEARN = 8'h20;
localparam REG_CH_TRIG_LEVEL = 8'h24;
localparam REG_CH_TRIG_THRESH = 8'h28;
localparam REG_CH_TOKEN_RATE = 8'h2C;
localparam REG_CH_TOKEN_DEPTH = 8'h30;
localparam REG_CH_APID = 8'h34;
localparam REG_CH_WATCHDOG = 8'h38;
localparam REG_CH_DEAD0 = 8'h40;
localparam REG_CH_ERR_LINE = 8'h80;
localparam REG_CH_ERR_FRAME = 8'h84;
localparam REG_CH_ERR_EOF = 8'h88;
localparam REG_CH_ERR_PIPE = 8'h8C;
localparam REG_CH_FRAMES = 8'h90;
localparam REG_CH_TILES = 8'h94;
localparam REG_CH_PACKETS = 8'h98;
localparam REG_CH_BP_DROPS = 8'h9C;
localparam REG_CH_ECC_LOOKUP = 8'hA0;
localparam REG_CH_ECC_INSERT = 8'hA4;
localparam REG_CH_LATENCY = 8'hA8;
localparam REG_CH_AGING = 8'hAC;
localparam DEAD_ENTRIES = 16;
localparam DEAD_ENTRY_W = 32;
localparam DEAD_TABLE_W = DEAD_ENTRIES * DEAD_ENTRY_W;

// CTRL fields
localparam CTRL_ENABLE_BIT = 0;
localparam CTRL_LEARN_BIT = 1;
localparam CTRL_AGING_BIT = 2;
localparam CTRL_SWAP_BIT = 3;
localparam CTRL_CLEAR_BIT = 4;
localparam CTRL_PERIOD_LSB = 8;

// Channel STATUS fields
localparam CHST_ENABLED_BIT = 0;
localparam CHST_BUSY_BIT = 1;
localparam CHST_ACTIVE_HALF_BIT = 2;
localparam CHST_DEGRADED_BIT = 3;
localparam CHST_TRIGGER_BIT = 4;
localparam CHST_CLEARING_BIT = 5;
localparam CHST_SHADOW_ON_BIT = 6;
localparam CHST_SWAP_PENDING_BIT = 7;
localparam CHST_WEIGHT_BUSY_BIT = 8;

// Field positions of the remaining channel registers
localparam FRAME_WIDTH_LSB = 0;
localparam FRAME_HEIGHT_LSB = 16;
localparam PART_BASE_LSB = 0;
localparam PART_SIZE_LSB = 8;
localparam HASH_BANDS_LSB = 0;
localparam HASH_K_LSB = 8;
localparam PIXEL_SAT_LSB = 0;
localparam PIXEL_FILL_LSB = 16;
localparam LEARN_THRESH_LSB = 0;
localparam LEARN_SATLIM_LSB = 16;
localparam TRIG_ON_LSB = 0;
localparam TRIG_OFF_LSB = 16;
localparam DEAD_COLUMN_LSB = 0;
localparam DEAD_ROW_LSB = 16;
localparam DEAD_WHOLE_BIT = 30;
localparam DEAD_VALID_BIT = 31;

// Reset values of channel fields
localparam [6:0] FRAME_TILES_RESET = 7'd16;
localparam [31:0] WEIGHT_SEED_RESET = 32'h3B1D_0000;
localparam [31:0] HASH_SEED_RESET = 32'h4A5B_0000;
localparam [3:0] BANDS_RESET = 4'd8;
localparam [2:0] K_RESET = 3'd4;
localparam [11:0] SAT_LEVEL_RESET = 12'hFFF;
localparam [3:0] LEARN_THRESH_RESET = 4'd9;
localparam [8:0] SAT_LIMIT_RESET = 9'd256;
localparam [3:0] NOVELTY_RESET = 4'd8;
localparam [12:0] TRIG_ON_RESET = 13'd16;
localparam [12:0] TRIG_OFF_RESET = 13'd8;
localparam [15:0] TOKEN_RATE_RESET = 16'h0100;
localparam [15:0] TOKEN_DEPTH_RESET = 16'd1024;
localparam [10:0] APID_BASE_RESET = 11'h100;
localparam [23:0] WATCHDOG_RESET = 24'h10_0000;

// Encoder block, at ENC_BLOCK_BASE + channel * 0x100
localparam ENC_BLOCK_BASE = 12'h800;
localparam REG_ENC_CONV1_KERNEL = 8'h00;
localparam REG_ENC_CONV1_THRESH = 8'h20;
localparam REG_ENC_WEIGHT_SEED = 8'h60;
localparam REG_ENC_WEIGHT_ROW = 8'h64;
localparam REG_ENC_WEIGHT_DATA = 8'h68;
localparam REG_ENC_WEIGHT_CMD = 8'h7C;
localparam REG_ENC_WEIGHT_STATUS = 8'h80;
localparam REG_ENC_WEIGHT_ECC = 8'h84;
localparam REG_ENC_ERRORS = 8'h88;
localparam WEIGHT_DATA_WORDS = 5;
localparam KERNEL_LOW_LSB = 0;
localparam KERNEL_HIGH_LSB = 16;
localparam WCMD_WRITE_BIT = 0;
localparam WCMD_READ_BIT = 1;
localparam WCMD_FILL_BIT = 2;
localparam WSTATUS_ERROR_BIT = 0;
localparam WSTATUS_READ_ERROR_BIT = 1;
