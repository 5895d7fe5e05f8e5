// Compressor APB register map: byte offsets and fields

localparam CMP_REG_ADDR_W = 12;

localparam [CMP_REG_ADDR_W-1:0] CMP_REG_ID = 12'h000;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_CTRL = 12'h004;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_CHANNEL_MASK = 12'h008;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_STATUS = 12'h00C;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_APID0 = 12'h010;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_HOLDOFF_LIMIT = 12'h020;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_IRQ_ERR_STATUS = 12'h030;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_IRQ_ERR_ENABLE = 12'h034;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_IRQ_EVT_STATUS = 12'h038;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_IRQ_EVT_ENABLE = 12'h03C;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_TILES_ACCEPTED = 12'h040;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_PACKETS_SENT = 12'h044;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_WORDS_SENT = 12'h048;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_RING_CORRECTED = 12'h04C;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_RING_UNCORRECTABLE = 12'h050;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_POISONED = 12'h054;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_PARITY_ERRORS = 12'h058;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_TMR_FIXES = 12'h05C;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_OVERRUNS = 12'h060;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_HOLDOFFS = 12'h064;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_DROP0 = 12'h080;
localparam [CMP_REG_ADDR_W-1:0] CMP_REG_SEQ_COUNT0 = 12'h0C0;

localparam [31:0] CMP_ID_VALUE = 32'h4D4C_4743;
localparam [10:0] CMP_APID_RESET = 11'h7E0;

// Error causes
localparam CMP_ERR_CAUSES = 7;
localparam CMP_ERR_MALFORMED = 0;
localparam CMP_ERR_CORRECTED = 1;
localparam CMP_ERR_UNCORRECTABLE = 2;
localparam CMP_ERR_PARITY = 3;
localparam CMP_ERR_TMR = 4;
localparam CMP_ERR_POISONED = 5;
localparam CMP_ERR_OVERRUN = 6;

// Event causes
localparam CMP_EVT_CAUSES = 2;
localparam CMP_EVT_HOLDOFF = 0;
localparam CMP_EVT_PACKET = 1;
