// Ackee-PDC shared definitions
//
// Included inside every module body. It has no include guard on purpose: a
// `define guard would hide the localparams from every module after the first.

// Block sizes
localparam integer AK_LINKS = 16;
localparam integer AK_LINK_W = 4;
localparam integer AK_ZONES = 8;
localparam integer AK_BANKS = 4;
localparam integer AK_BANK_W = 2;

// Crossing numbers
localparam integer AK_CN_W = 12;
localparam integer AK_CID_W = 10;
localparam integer AK_TS_W = 8;
localparam integer AK_WINDOW_W = 5;
localparam integer AK_LATENCY_W = 10;
localparam integer AK_WINDOW_MIN = 1;
localparam integer AK_WINDOW_MAX = 30;
localparam integer AK_LATENCY_MAX = 1000;
localparam integer AK_AGE_MAX = 32;

// Hit fields
localparam integer AK_DEV_W = 6;
localparam integer AK_COL_W = 5;
localparam integer AK_ROW_W = 8;
localparam integer AK_GRP_W = 6;
localparam integer AK_PH_W = 4;
localparam integer AK_NPH = 4;
localparam integer AK_PHS_W = 16;
localparam integer AK_XY_W = 15;
localparam integer AK_ZONE_W = 4;
localparam integer AK_SUBPIX_W = 5;
localparam integer AK_ROWPOS_W = 14;

// Link words
localparam integer AK_WORD_W = 32;
localparam integer AK_KIND_W = 4;
localparam [3:0] AK_KIND_IDLE = 4'h0;
localparam [3:0] AK_KIND_CHIT = 4'h1;
localparam [3:0] AK_KIND_CGRP = 4'h2;
localparam [3:0] AK_KIND_FTD = 4'h3;
localparam [3:0] AK_KIND_SYNC = 4'h5;
localparam [3:0] AK_KIND_CTX = 4'h6;
localparam [3:0] AK_KIND_MARK = 4'h7;
localparam [31:0] AK_WORD_IDLE = 32'h0000_0000;
localparam [31:0] AK_WORD_SYNC = 32'h5A3C_96E1;
localparam [15:0] AK_CRC16_INIT = 16'hFFFF;
localparam integer AK_FRAME_BODY_MAX = 62;

// Fixed single hit: bit 31 set
localparam integer AK_FHIT_TS_LSB = 23;
localparam integer AK_FHIT_DEV_LSB = 17;
localparam integer AK_FHIT_COL_LSB = 12;
localparam integer AK_FHIT_ROW_LSB = 4;
localparam integer AK_FHIT_PH_LSB = 0;

// Context, fixed time-and-device and marker words
localparam integer AK_CTX_TS_LSB = 20;
localparam integer AK_CTX_DEV_LSB = 14;
localparam integer AK_MARK_TS_LSB = 16;
localparam integer AK_MARK_CRC_LSB = 0;

// Context hit words
localparam integer AK_CHIT_COL_LSB = 23;
localparam integer AK_CHIT_ROW_LSB = 15;
localparam integer AK_CHIT_PH_LSB = 11;
localparam integer AK_CGRP_COL_LSB = 23;
localparam integer AK_CGRP_GRP_LSB = 17;
localparam integer AK_CGRP_PH_LSB = 0;

// Receiver output words: {token, word}
localparam integer AK_RXW_W = 33;
localparam integer AK_RXW_TOKEN_BIT = 32;

// Crossing flags
localparam integer AK_FLAGS_W = 16;
localparam integer AK_FLAG_CRC = 0;
localparam integer AK_FLAG_ALIGN = 1;
localparam integer AK_FLAG_OVERFLOW = 2;
localparam integer AK_FLAG_MALFORMED = 3;
localparam integer AK_FLAG_TIMESTAMP = 4;
localparam integer AK_FLAG_INCOMPLETE = 5;
localparam integer AK_FLAG_LATE = 6;
localparam integer AK_FLAG_FULL = 7;
localparam integer AK_FLAG_ECC_CORR = 8;
localparam integer AK_FLAG_ECC_UNC = 9;
localparam integer AK_FLAG_TRIG_OVERFLOW = 10;
localparam integer AK_FLAG_EXPIRED = 11;
localparam integer AK_FLAG_RESYNC = 12;
localparam integer AK_DESC_FLAGS_W = 10;

// Receiver error-token causes, in the low bits of the token word
localparam integer AK_RXERR_CRC = 0;
localparam integer AK_RXERR_ALIGN = 1;
localparam integer AK_RXERR_OVERFLOW = 2;
localparam integer AK_RXERR_LONG = 3;

// Cluster record
localparam integer AK_CLU_W = 58;
localparam integer AK_CLU_CN_LSB = 0;
localparam integer AK_CLU_DEV_LSB = 12;
localparam integer AK_CLU_COL_LSB = 18;
localparam integer AK_CLU_ROW_LSB = 23;
localparam integer AK_CLU_PH_LSB = 31;
localparam integer AK_CLU_HMASK_LSB = 47;
localparam integer AK_CLU_CUT_BIT = 51;
localparam integer AK_CLU_CORR_BIT = 52;
localparam integer AK_CLU_UNC_BIT = 53;
localparam integer AK_CLU_LINK_LSB = 54;

// Link beat: clusters and tokens of one link
localparam integer AK_LBEAT_W = 60;
localparam integer AK_LBEAT_TYPE_LSB = 58;
localparam [1:0] AK_LBEAT_CLUSTER = 2'd0;
localparam [1:0] AK_LBEAT_FRAME_END = 2'd1;
localparam [1:0] AK_LBEAT_ERROR = 2'd2;
localparam [1:0] AK_LBEAT_RANGE = 2'd3;

// Token fields, in link beats and on the stream side band
localparam integer AK_TOK_W = 44;
localparam integer AK_TOK_FIRST_LSB = 0;
localparam integer AK_TOK_LAST_LSB = 12;
localparam integer AK_TOK_CAUSE_LSB = 24;
localparam integer AK_TOK_LINK_LSB = 40;

// Hit record after translation and centroid
localparam integer AK_HIT_W = 70;
localparam integer AK_HIT_CN_LSB = 0;
localparam integer AK_HIT_X_LSB = 12;
localparam integer AK_HIT_Y_LSB = 27;
localparam integer AK_HIT_Z_BIT = 42;
localparam integer AK_HIT_ZONE_LSB = 43;
localparam integer AK_HIT_PH_LSB = 47;
localparam integer AK_HIT_CUT_BIT = 63;
localparam integer AK_HIT_CORR_BIT = 64;
localparam integer AK_HIT_UNC_BIT = 65;
localparam integer AK_HIT_LINK_LSB = 66;

// Translator entry
localparam integer AK_XLT_DEPTH = 2048;
localparam integer AK_XLT_IDX_W = 11;
localparam integer AK_XLT_X_LSB = 0;
localparam integer AK_XLT_Y_LSB = 15;
localparam integer AK_XLT_Z_BIT = 30;
localparam integer AK_XLT_AXIS_BIT = 31;
localparam integer AK_XLT_SIGN_BIT = 32;
localparam integer AK_XLT_ZONE_LSB = 33;
localparam integer AK_XLT_BOUND_LSB = 36;
localparam integer AK_XLT_BOUND_W = 9;
localparam integer AK_XLT_MARGIN_LSB = 45;
localparam integer AK_XLT_MARGIN_W = 4;

// Store pages and records
localparam integer AK_PAGES = 4096;
localparam integer AK_PAGE_W = 12;
localparam integer AK_PAGE_IDX_W = 10;
localparam integer AK_SLOT_W = 2;
localparam integer AK_BANK_DEPTH = 4096;
localparam integer AK_BANK_ADDR_W = 12;
localparam integer AK_REC_W = 64;
localparam integer AK_ECC_W = 72;
localparam integer AK_REC_LINK_LSB = 0;
localparam integer AK_REC_X_LSB = 12;
localparam integer AK_REC_Y_LSB = 27;
localparam integer AK_REC_Z_BIT = 42;
localparam integer AK_REC_ZONE_LSB = 43;
localparam integer AK_REC_PH_LSB = 47;
localparam integer AK_REC_CUT_BIT = 63;
localparam integer AK_LATE_ENTRIES = 8;
localparam integer AK_COUNT_W = 14;
localparam integer AK_FREE_LISTS = 4;

// Writer ECC results, one bit per free list and one for the descriptor table
localparam integer AK_WR_ECC_W = AK_FREE_LISTS + 1;
localparam integer AK_WR_ECC_DESC_BIT = AK_FREE_LISTS;

// Writer log entries dropped in one cycle, by the table and by tokens
localparam integer AK_WR_LOG_DROP_W = 2;

// Crossing descriptor
localparam integer AK_DESC_DEPTH = 1024;
localparam integer AK_DESC_HEAD_LSB = 0;
localparam integer AK_DESC_TAIL_LSB = 12;
localparam integer AK_DESC_PREV_LSB = 24;
localparam integer AK_DESC_COUNT_LSB = 36;
localparam integer AK_DESC_FLAGS_LSB = 50;
localparam integer AK_DESC_EXPIRED_BIT = 60;
localparam integer AK_DESC_CNHI_LSB = 61;
localparam integer AK_DESC_VALID_BIT = 63;

// Descriptor table access kinds
localparam integer AK_DT_KIND_W = 3;
localparam [2:0] AK_DT_KIND_L1 = 3'd0;
localparam [2:0] AK_DT_KIND_APB = 3'd1;
localparam [2:0] AK_DT_KIND_LATE = 3'd2;
localparam [2:0] AK_DT_KIND_EXPIRE = 3'd3;
localparam [2:0] AK_DT_KIND_SCRUB = 3'd4;
localparam [2:0] AK_DT_KIND_L1_WRITE = 3'd5;

// Zone stream beats
localparam integer AK_AXIS_W = 64;
localparam integer AK_ZBEAT_TYPE_LSB = 62;
localparam [1:0] AK_ZBEAT_RECORD = 2'b01;
localparam [1:0] AK_ZBEAT_END = 2'b10;
localparam integer AK_ZBEAT_CID_LSB = 52;
localparam integer AK_ZREC_X_LSB = 37;
localparam integer AK_ZREC_Y_LSB = 22;
localparam integer AK_ZREC_Z_BIT = 21;
localparam integer AK_ZREC_ZONE_LSB = 17;
localparam integer AK_ZREC_CUT_BIT = 16;
localparam integer AK_ZREC_CORR_BIT = 15;
localparam integer AK_ZREC_UNC_BIT = 14;
localparam integer AK_ZEND_COUNT_LSB = 38;
localparam integer AK_ZEND_FLAGS_LSB = 22;

// Event beats
localparam [3:0] AK_EVT_HEAD_MAGIC = 4'hE;
localparam integer AK_EVT_MAGIC_LSB = 60;
localparam integer AK_EVT_CID_LSB = 50;
localparam integer AK_EVT_COUNT_LSB = 36;
localparam integer AK_EVT_FLAGS_LSB = 20;
localparam integer AK_EVT_NUM_LSB = 12;
localparam integer AK_EVT_NUM_W = 8;
localparam integer AK_EVT_RCORR_BIT = 0;
localparam integer AK_EVT_RUNC_BIT = 1;
localparam [1:0] AK_EVT_TRAIL_MAGIC = 2'b11;
localparam integer AK_EVT_TCOUNT_LSB = 48;
localparam integer AK_EVT_TFLAGS_LSB = 32;
localparam integer AK_EVT_TCRC_LSB = 0;
localparam [31:0] AK_CRC32_INIT = 32'hFFFF_FFFF;
localparam [31:0] AK_CRC32_XOROUT = 32'hFFFF_FFFF;
localparam [AK_CID_W-1:0] AK_EVT_OVERFLOW_CID = 10'h3FF;
localparam integer AK_L1_QUEUE_DEPTH = 32;

// Noisy-pixel mask and hit map
localparam integer AK_MASK_BANK_DEPTH = 2048;
localparam integer AK_MASK_ADDR_W = 11;
localparam integer AK_HMAP_WORDS = 2048;
localparam integer AK_HMAP_WORD_W = 256;
localparam integer AK_HMAP_BANKS = 8;
localparam integer AK_HMAP_QUEUE_DEPTH = 6;

// Error-log sources above the link numbers
localparam integer AK_SRC_W = 5;
localparam [4:0] AK_SRC_MRG = 5'd16;
localparam [4:0] AK_SRC_XLT = 5'd17;
localparam [4:0] AK_SRC_WR = 5'd18;
localparam [4:0] AK_SRC_STO = 5'd19;
localparam [4:0] AK_SRC_ZRD = 5'd20;
localparam [4:0] AK_SRC_L1 = 5'd21;
localparam [4:0] AK_SRC_MON = 5'd22;
localparam [4:0] AK_SRC_CSR = 5'd23;
localparam integer AK_CAUSE_W = 5;
localparam [4:0] AK_CAUSE_RETIRED = 5'd16;
localparam [4:0] AK_CAUSE_LONG = 5'd17;
localparam [4:0] AK_CAUSE_TMR = 5'd18;
localparam [4:0] AK_CAUSE_HMAP_DROP = 5'd19;

// Configuration defaults
localparam [AK_WINDOW_W-1:0] AK_DEFAULT_WINDOW = 5'd8;
localparam [AK_LATENCY_W-1:0] AK_DEFAULT_LATENCY = 10'd1000;
localparam [6:0] AK_DEFAULT_MRG_BUSY = 7'd48;
localparam [5:0] AK_DEFAULT_L1_BUSY = 6'd24;
localparam [7:0] AK_DEFAULT_STARVE = 8'd16;
localparam [15:0] AK_DEFAULT_MON_PERIOD = 16'd1024;
localparam [15:0] AK_DEFAULT_SCRUB_INTERVAL = 16'd16;

// Timing figures of the specification
localparam integer AK_SWEEP_CYCLES = 4096;
localparam integer AK_TRANSPORT_MAX = 64;
localparam integer AK_TICK_DELAY_MAX = 16;
localparam integer AK_RESYNC_MAX = 40000;
localparam integer AK_RESYNC_SETTLE = 4;
localparam integer AK_READ_LATENCY_MAX = 4;
localparam integer AK_DT_READ_LATENCY = 3;
localparam integer AK_DT_WAIT_MAX = 12;
localparam integer AK_DT_SCRUB_WAIT = 16;
localparam integer AK_DT_SCRUB_GRANT_MAX = 19;
localparam integer AK_DT_CLOSE_FORCE = 6;
localparam integer AK_DT_CLOSE_HOLD_MAX = 7;
localparam integer AK_DESC_READ_MAX = AK_DT_WAIT_MAX + AK_DT_READ_LATENCY;
localparam integer AK_ZONE_FIFO_DEPTH = 16;
localparam integer AK_FREE_BUFFER_DEPTH = 8;
localparam integer AK_FREE_LOW = 4;
localparam integer AK_ERRLOG_DEPTH = 32;
