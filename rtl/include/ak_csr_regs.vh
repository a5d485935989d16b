// Ackee-PDC register map

// Identification and control
localparam [15:0] AK_REG_ID = 16'h0000;
localparam [15:0] AK_REG_VERSION = 16'h0004;
localparam [15:0] AK_REG_CTRL = 16'h0008;
localparam [15:0] AK_REG_STATUS = 16'h000C;
localparam [15:0] AK_REG_LINK_ENABLE = 16'h0010;
localparam [15:0] AK_REG_LINK_FORMAT = 16'h0014;
localparam [15:0] AK_REG_HIT_MODE = 16'h0018;
localparam [15:0] AK_REG_WINDOW = 16'h001C;
localparam [15:0] AK_REG_LATENCY = 16'h0020;
localparam [15:0] AK_REG_MRG_BUSY_THRESH = 16'h0024;
localparam [15:0] AK_REG_L1_BUSY_THRESH = 16'h0028;
localparam [15:0] AK_REG_STARVE_LIMIT = 16'h002C;
localparam [15:0] AK_REG_MON_PERIOD = 16'h0030;
localparam [15:0] AK_REG_SCRUB = 16'h0034;
localparam [15:0] AK_REG_XLT_SWAP_CN = 16'h0038;
localparam [15:0] AK_REG_CROSSING = 16'h003C;
localparam [15:0] AK_REG_IRQ_STATUS = 16'h0040;
localparam [15:0] AK_REG_IRQ_ENABLE = 16'h0044;
localparam [15:0] AK_REG_ERRLOG0 = 16'h0048;
localparam [15:0] AK_REG_ERRLOG1 = 16'h004C;
localparam [15:0] AK_REG_ERRLOG_STATUS = 16'h0050;
localparam [15:0] AK_REG_STORE_USED = 16'h0054;
localparam [15:0] AK_REG_STORE_PEAK = 16'h0058;
localparam [15:0] AK_REG_RETIRED = 16'h005C;
localparam [15:0] AK_REG_TMR_ERRORS = 16'h0060;
localparam [15:0] AK_REG_HMAP_STATUS = 16'h0064;

// Counters
localparam [15:0] AK_REG_FLAG_COUNT = 16'h0100;
localparam [15:0] AK_REG_LATE_HITS = 16'h0140;
localparam [15:0] AK_REG_FULL_DROPS = 16'h0144;
localparam [15:0] AK_REG_ECC_CORRECTED = 16'h0148;
localparam [15:0] AK_REG_ECC_UNCORRECTABLE = 16'h014C;
localparam [15:0] AK_REG_ACCEPTS = 16'h0150;
localparam [15:0] AK_REG_EVENTS = 16'h0154;
localparam [15:0] AK_REG_HMAP_DROPS = 16'h0158;
localparam [15:0] AK_REG_SWEEP_DISCARDS = 16'h015C;
localparam [15:0] AK_REG_MASKED_HITS = 16'h0160;
localparam [15:0] AK_REG_CLUSTERS = 16'h0164;
localparam [15:0] AK_REG_CLOSED = 16'h0168;
localparam [15:0] AK_REG_ACCEPTS_LOST = 16'h016C;
localparam [15:0] AK_REG_LINK_BASE = 16'h0200;
localparam [15:0] AK_REG_LINK_STRIDE = 16'h0020;

// Global counter numbers and increments from several sources
localparam integer AK_CNT_ECC_CORR = 15;
localparam integer AK_CNT_ECC_UNC = 16;
localparam integer AK_CNT_SWEEP_DISCARDS = 20;
localparam integer AK_CNT_MASKED = 21;
localparam integer AK_CNT_ACCEPTS_LOST = 24;
localparam integer AK_GLOBAL_COUNTERS = 25;
localparam integer AK_CNT_INC_W = 7;
localparam integer AK_ECC_SOURCES = 13;
localparam integer AK_MASKED_W = 3;

// Per-link counter offsets
localparam [4:0] AK_LREG_WORDS = 5'h00;
localparam [4:0] AK_LREG_FRAMES = 5'h04;
localparam [4:0] AK_LREG_CRC = 5'h08;
localparam [4:0] AK_LREG_ALIGN = 5'h0C;
localparam [4:0] AK_LREG_OVERFLOW = 5'h10;
localparam [4:0] AK_LREG_LONG = 5'h14;
localparam [4:0] AK_LREG_MALFORMED = 5'h18;
localparam [4:0] AK_LREG_TIMESTAMP = 5'h1C;

// Table access
localparam [15:0] AK_REG_TBL_ADDR = 16'h0800;
localparam [15:0] AK_REG_TBL_WDATA_LO = 16'h0804;
localparam [15:0] AK_REG_TBL_WDATA_HI = 16'h0808;
localparam [15:0] AK_REG_TBL_RDATA_LO = 16'h080C;
localparam [15:0] AK_REG_TBL_RDATA_HI = 16'h0810;
localparam [15:0] AK_REG_TBL_STATUS = 16'h0814;
localparam [2:0] AK_TBL_XLT_SHADOW = 3'd0;
localparam [2:0] AK_TBL_XLT_ACTIVE = 3'd1;
localparam [2:0] AK_TBL_MASK = 3'd2;
localparam [2:0] AK_TBL_HMAP = 3'd3;
localparam [2:0] AK_TBL_DESC = 3'd4;

// Field values
localparam [31:0] AK_ID_VALUE = 32'h414B_5044;
localparam [31:0] AK_VERSION_VALUE = 32'h0001_0000;
localparam integer AK_CTRL_RESYNC = 0;
localparam integer AK_CTRL_SWAP = 1;
localparam integer AK_CTRL_ERRLOG_CLEAR = 2;
localparam integer AK_CTRL_COUNTER_CLEAR = 3;
localparam integer AK_STATUS_READY = 0;
localparam integer AK_STATUS_RESYNC_BUSY = 1;
localparam integer AK_STATUS_SWAP_PENDING = 2;
localparam integer AK_STATUS_BUSY = 3;
localparam integer AK_STATUS_MRG_BUSY = 4;
localparam integer AK_STATUS_L1_BUSY = 5;
localparam integer AK_STATUS_ERRLOG_NONEMPTY = 6;
localparam integer AK_STATUS_RETIRED = 7;
localparam integer AK_STATUS_RESYNC_WAIT_MARK = 8;
localparam integer AK_IRQ_ERRLOG = 0;
localparam integer AK_IRQ_COUNTER = 1;
localparam integer AK_IRQ_RETIRED = 2;
localparam integer AK_IRQ_RESYNC_DONE = 3;
localparam integer AK_IRQ_SWAP_DONE = 4;
localparam integer AK_IRQ_TMR = 5;
