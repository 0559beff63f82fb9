// shared widths, fields and codes of the feed handler
// included inside every module body, so it carries no include guard

// clock and line interfaces
localparam integer SFH_AXIS_W = 64;
localparam integer SFH_AXIS_KEEP_W = 8;
localparam integer SFH_REC_W = 128;
localparam integer SFH_HEDGE_W = 64;
localparam integer SFH_GAPREQ_W = 160;
localparam integer SFH_APB_ADDR_W = 16;
localparam integer SFH_APB_DATA_W = 32;
localparam integer SFH_APB_PROT_W = 3;
localparam integer SFH_R_TUSER_W = 2;

// lines
localparam integer SFH_LINE_W = 2;
localparam [1:0] SFH_LINE_A = 2'd0;
localparam [1:0] SFH_LINE_B = 2'd1;
localparam [1:0] SFH_LINE_R = 2'd2;
localparam integer SFH_NUM_LINES = 3;

// sequence space
localparam integer SFH_SEQ_W = 64;
localparam integer SFH_SESSION_W = 64;
localparam integer SFH_COUNT_W = 16;
localparam integer SFH_HDR_MAX = 32;
localparam integer SFH_HDR_LEN_W = 6;
localparam integer SFH_HDR_OFF_W = 5;

// frames and the message path
localparam integer SFH_WORD_W = 128;
localparam integer SFH_WORD_BYTES = 16;
localparam integer SFH_WORD_BYTES_W = 5;
localparam integer SFH_FRAME_MAX_BYTES = 1522;
localparam integer SFH_PAYLOAD_MAX_BYTES = 1472;
localparam integer SFH_PAYLOAD_LEN_W = 11;
localparam integer SFH_FRAME_WORDS_W = 7;
localparam integer SFH_FIFO_WORDS = 512;
localparam integer SFH_FIFO_ADDR_W = 9;
localparam integer SFH_DESC_DEPTH = 16;
localparam integer SFH_DESC_ADDR_W = 4;
localparam integer SFH_MSG_INDEX_W = 16;
localparam integer SFH_MSG_MAX_PER_FRAME = 512;

// symbols and messages
// the unit benches may build with fewer symbols, the field width stays at SFH_SYM_W
`ifdef SFH_BENCH_SYMBOLS
localparam integer SFH_NUM_SYMBOLS = `SFH_BENCH_SYMBOLS;
`else
localparam integer SFH_NUM_SYMBOLS = 4096;
`endif
localparam integer SFH_SYM_W = 12;
localparam integer SFH_LOC_W = 32;
localparam integer SFH_PRICE_W = 32;
localparam integer SFH_QTY_W = 32;
localparam integer SFH_TICK_W = 64;
localparam integer SFH_TS_W = 64;
localparam integer SFH_TYPE_W = 8;

localparam integer SFH_ACTION_W = 3;
localparam [2:0] SFH_ACT_NOOP = 3'd0;
localparam [2:0] SFH_ACT_BID = 3'd1;
localparam [2:0] SFH_ACT_ASK = 3'd2;
localparam [2:0] SFH_ACT_TRADE = 3'd3;
localparam [2:0] SFH_ACT_SNAPSHOT = 3'd4;
localparam [2:0] SFH_ACT_SIDE = 3'd5;

// message classes, set per message by the arbiter's keep intervals
localparam integer SFH_CLASS_W = 3;
localparam [2:0] SFH_CLASS_PROV = 3'd0;
localparam [2:0] SFH_CLASS_LIVE = 3'd1;
localparam [2:0] SFH_CLASS_POST = 3'd2;
localparam [2:0] SFH_CLASS_FILL = 3'd3;
localparam [2:0] SFH_CLASS_SNAP = 3'd4;

// keep intervals of one frame, relative to its first message
localparam integer SFH_KEEP_INTERVALS = 5;
localparam integer SFH_KEEP_IV_W = 2 * SFH_MSG_INDEX_W + SFH_CLASS_W + 2;
localparam integer SFH_KEEP_W = SFH_KEEP_INTERVALS * SFH_KEEP_IV_W;
localparam integer SFH_KIV_LO_LSB = 0;
localparam integer SFH_KIV_HI_LSB = 16;
localparam integer SFH_KIV_CLASS_LSB = 32;
localparam integer SFH_KIV_GAP_LSB = 35;

// type table
localparam integer SFH_NUM_TYPES = 16;
localparam integer SFH_NUM_FIELDS = 8;
localparam integer SFH_TYPE_CTRL_W = 32;
localparam integer SFH_TYPE_COND_W = 8;
localparam integer SFH_TYPE_OFF_W = 4;
localparam integer SFH_TS_SHIFT_W = 6;
localparam integer SFH_FIELD_LOC = 0;
localparam integer SFH_FIELD_PRICE = 1;
localparam integer SFH_FIELD_SIZE = 2;
localparam integer SFH_FIELD_TIME = 3;
localparam integer SFH_FIELD_SIDE = 4;
localparam integer SFH_FIELD_ASK_PRICE = 5;
localparam integer SFH_FIELD_ASK_SIZE = 6;
localparam integer SFH_FIELD_COND = 7;
localparam integer SFH_FIELD_DESC_W = 10;
localparam integer SFH_MSG_WINDOW_BYTES = 64;

// replay buffer and chains
localparam integer SFH_REPLAY_DEPTH = 8192;
localparam integer SFH_SLOT_W = 13;
localparam integer SFH_TAG_W = 16;
localparam integer SFH_ROW_W = 128;
localparam integer SFH_ROW_TICK_LSB = 0;
localparam integer SFH_ROW_TICK_W = 32;
localparam integer SFH_ROW_SIZE_LSB = 32;
localparam integer SFH_ROW_PRICE_LSB = 64;
localparam integer SFH_ROW_ACTION_LSB = 96;
localparam integer SFH_ROW_SYM_LSB = 99;
localparam integer SFH_ROW_FILL_LSB = 111;
localparam integer SFH_ROW_TAG_LSB = 112;

// gap table
localparam integer SFH_NUM_GAPS = 4;
localparam integer SFH_GAP_ID_W = 2;
localparam integer SFH_NUM_LOST_KEPT = 4;
localparam integer SFH_GAP_STATE_W = 2;
localparam [1:0] SFH_GAP_FREE = 2'd0;
localparam [1:0] SFH_GAP_HELD = 2'd1;
localparam [1:0] SFH_GAP_REAL = 2'd2;
localparam [1:0] SFH_GAP_LOST = 2'd3;

// items the speculation controller has taken, as told to the arbiter
localparam integer SFH_TAKEN_W = 2;
localparam integer SFH_TAKEN_END = 0;
localparam integer SFH_TAKEN_LOST = 1;
// delivered map, one bit per replay row, indexed by sequence number modulo its row count
`ifdef FORMAL
// the proof harness keeps every sequence number at or below 8, so 16 rows hold them without wrapping
localparam integer SFH_MAP_ROWS = 16;
localparam integer SFH_MAP_WORD_W = 8;
`else
localparam integer SFH_MAP_ROWS = SFH_REPLAY_DEPTH;
localparam integer SFH_MAP_WORD_W = 32;
`endif
localparam integer SFH_MAP_WORDS = SFH_MAP_ROWS / SFH_MAP_WORD_W;
localparam integer SFH_MAP_INDEX_W = $clog2(SFH_MAP_ROWS);
localparam integer SFH_MAP_WORD_INDEX_W = $clog2(SFH_MAP_WORDS);
localparam integer SFH_MAP_BIT_INDEX_W = $clog2(SFH_MAP_WORD_W);
localparam integer SFH_MAP_LEN_W = SFH_MAP_INDEX_W + 1;

// per-symbol states
localparam integer SFH_SST_W = 3;
localparam [2:0] SFH_SST_CLEAN = 3'd0;
localparam [2:0] SFH_SST_SPEC = 3'd1;
localparam [2:0] SFH_SST_POISONED = 3'd2;
localparam [2:0] SFH_SST_LAGGING = 3'd3;
localparam [2:0] SFH_SST_RESTORING = 3'd4;
localparam [2:0] SFH_SST_STALE = 3'd5;

// fair value arithmetic
localparam integer SFH_FV_W = 48;
localparam integer SFH_FV_FRAC = 16;
localparam integer SFH_ALPHA_W = 25;
localparam integer SFH_ALPHA_FRAC = 24;
localparam integer SFH_EXP_ENTRIES = 1024;
localparam integer SFH_EXP_ADDR_W = 10;
localparam integer SFH_EXP_TABLES = 3;
localparam integer SFH_EXP_TABLE_W = 2;
localparam integer SFH_DT_W = 30;
localparam integer SFH_RECIP_ENTRIES = 1024;
localparam integer SFH_RECIP_W = 16;
localparam integer SFH_W_FRAC = 24;

// symbol state entry, one per symbol per bank
localparam integer SFH_SST_BID_PX_LSB = 0;
localparam integer SFH_SST_BID_SZ_LSB = 32;
localparam integer SFH_SST_ASK_PX_LSB = 64;
localparam integer SFH_SST_ASK_SZ_LSB = 96;
localparam integer SFH_SST_FV_LSB = 128;
localparam integer SFH_SST_TICK_LSB = 176;
localparam integer SFH_SST_APPLIED_LSB = 208;
localparam integer SFH_SST_FV_VALID_BIT = 272;
localparam integer SFH_SST_TICK_VALID_BIT = 273;
localparam integer SFH_SST_TICK_HIGH_LSB = 274;
localparam integer SFH_STATE_W = 306;

// message item (units after the arbiter); a marker overlays seq, loc and price
localparam integer SFH_ITEM_KIND_BIT = 0;
localparam integer SFH_ITEM_CLASS_LSB = 1;
localparam integer SFH_ITEM_GAP_LSB = 4;
localparam integer SFH_ITEM_LINE_LSB = 6;
localparam integer SFH_ITEM_ACTION_LSB = 8;
localparam integer SFH_ITEM_FLAGS_LSB = 11;
localparam integer SFH_ITEM_SYM_LSB = 15;
localparam integer SFH_ITEM_SEQ_LSB = 27;
localparam integer SFH_ITEM_LOC_LSB = 91;
localparam integer SFH_ITEM_PRICE_LSB = 123;
localparam integer SFH_ITEM_SIZE_LSB = 155;
localparam integer SFH_ITEM_TICK_LSB = 187;
localparam integer SFH_ITEM_ASK_PRICE_LSB = 219;
localparam integer SFH_ITEM_ASK_SIZE_LSB = 251;
localparam integer SFH_ITEM_TICK_HIGH_LSB = 283;
localparam integer SFH_ITEM_W = 315;
localparam integer SFH_ITEM_MARKER_LSB = 27;
localparam integer SFH_MARKER_W = 128;

localparam integer SFH_ITEM_FLAGS_W = 4;
localparam integer SFH_IFLAG_UNKNOWN_TYPE = 0;
localparam integer SFH_IFLAG_UNKNOWN_LOC = 1;
localparam integer SFH_IFLAG_LAST = 2;
localparam integer SFH_IFLAG_FIRST = 3;

// in-band markers
localparam integer SFH_MK_KIND_W = 4;
localparam [3:0] SFH_MK_FRAME_END = 4'd1;
localparam [3:0] SFH_MK_GAP_SET = 4'd2;
localparam [3:0] SFH_MK_SESSION = 4'd3;
localparam [3:0] SFH_MK_SNAP_END = 4'd4;
localparam integer SFH_MK_KIND_LSB = 0;
localparam integer SFH_MK_GOOD_BIT = 4;
localparam integer SFH_MK_CUT_BIT = 5;
localparam integer SFH_MK_LINE_LSB = 6;
localparam integer SFH_MK_GAP_ID_LSB = 4;
localparam integer SFH_MK_GAP_STATE_LSB = 6;
localparam integer SFH_MK_COUNT_LSB = 8;
localparam integer SFH_MK_SPAN_W = 48;
localparam integer SFH_MK_SEQ_LSB = 64;

// record stream
localparam integer SFH_RK_W = 4;
localparam [3:0] SFH_RK_MSG_COMMITTED = 4'd0;
localparam [3:0] SFH_RK_MSG_PROVISIONAL = 4'd1;
localparam [3:0] SFH_RK_MSG_SPECULATIVE = 4'd2;
localparam [3:0] SFH_RK_MSG_REPLAY = 4'd3;
localparam [3:0] SFH_RK_VERDICT = 4'd4;
localparam [3:0] SFH_RK_CORRECTION = 4'd5;
localparam [3:0] SFH_RK_COMMIT = 4'd6;
localparam [3:0] SFH_RK_SYM_COMMIT = 4'd7;
localparam [3:0] SFH_RK_LOST = 4'd8;
localparam [3:0] SFH_RK_STALE = 4'd9;
localparam [3:0] SFH_RK_RESTORE = 4'd10;
localparam [3:0] SFH_RK_SESSION = 4'd11;
localparam integer SFH_REC_SEQ_LSB = 0;
localparam integer SFH_REC_FV_LSB = 64;
localparam integer SFH_REC_SYM_LSB = 112;
localparam integer SFH_REC_KIND_LSB = 124;

// fair-value item operations
localparam integer SFH_FVOP_W = 3;
localparam [2:0] SFH_FVOP_APPLY = 3'd0;
localparam [2:0] SFH_FVOP_READ = 3'd1;
localparam [2:0] SFH_FVOP_SNAP = 3'd2;
localparam [2:0] SFH_FVOP_MARK = 3'd3;

// speculation controller: replay candidate sources and walk-context operations
localparam integer SFH_SPC_SRC_W = 2;
localparam [1:0] SFH_SPC_SRC_SCAN = 2'd0;
localparam [1:0] SFH_SPC_SRC_ROW = 2'd1;
localparam [1:0] SFH_SPC_SRC_START = 2'd2;
localparam [1:0] SFH_SPC_SRC_FIN = 2'd3;
localparam integer SFH_SPC_CTX_OP_W = 2;
localparam [1:0] SFH_SPC_CTX_KEEP = 2'd0;
localparam [1:0] SFH_SPC_CTX_FREE = 2'd1;
localparam [1:0] SFH_SPC_CTX_ROW = 2'd2;
localparam [1:0] SFH_SPC_CTX_HEAD = 2'd3;

// hedge classes carried with each record item
localparam integer SFH_HEDGE_CODE_W = 2;
localparam [1:0] SFH_HEDGE_NONE = 2'd0;
localparam [1:0] SFH_HEDGE_NOW = 2'd1;
localparam [1:0] SFH_HEDGE_HOLD = 2'd2;
localparam [1:0] SFH_HEDGE_SUPPRESS = 2'd3;
localparam integer SFH_BAND_W = 32;

// hedge stream
localparam integer SFH_HDG_FV_LSB = 0;
localparam integer SFH_HDG_SYM_LSB = 48;
localparam integer SFH_HDG_UP_BIT = 60;

// gap request stream
localparam integer SFH_GREQ_SESSION_LSB = 0;
localparam integer SFH_GREQ_FIRST_LSB = 64;
localparam integer SFH_GREQ_COUNT_LSB = 128;
localparam integer SFH_GREQ_ATTEMPT_LSB = 144;
localparam integer SFH_GREQ_GAP_LSB = 152;

// locator table
localparam integer SFH_LOC_BANKS = 2;
localparam integer SFH_LOC_SETS = 512;
localparam integer SFH_LOC_SET_W = 9;
localparam integer SFH_LOC_WAYS = 4;
localparam integer SFH_LOC_ENTRY_W = 1 + SFH_LOC_W + SFH_SYM_W;
localparam integer SFH_LOC_ROW_W = SFH_LOC_WAYS * SFH_LOC_ENTRY_W;
localparam integer SFH_LOC_STASH = 128;
localparam integer SFH_LOC_STASH_W = 7;
localparam [31:0] SFH_LOC_HASH1_XOR = 32'h5BD1_E995;

// group filter
localparam integer SFH_NUM_GROUPS = 8;
localparam integer SFH_GROUP_IP_W = 32;
localparam integer SFH_GROUP_PORT_W = 16;

// counters
localparam integer SFH_CNT_W = 32;
localparam integer SFH_LINE_CNT = 16;
localparam integer SFH_LC_FRAMES = 0;
localparam integer SFH_LC_BAD_FCS = 1;
localparam integer SFH_LC_IP_HDR = 2;
localparam integer SFH_LC_IP_CSUM = 3;
localparam integer SFH_LC_UDP_LEN = 4;
localparam integer SFH_LC_GROUP_MISS = 5;
localparam integer SFH_LC_TRUNC = 6;
localparam integer SFH_LC_OVERRUN = 7;
localparam integer SFH_LC_COUNT = 8;
localparam integer SFH_LC_FIFO_OVF = 9;
localparam integer SFH_LC_UNKNOWN_TYPE = 10;
localparam integer SFH_LC_UNKNOWN_LOC = 11;
localparam integer SFH_LC_DUPLICATE = 12;
localparam integer SFH_LC_RETIRED = 13;
localparam integer SFH_LC_DROPPED = 14;
localparam integer SFH_LC_MESSAGES = 15;

localparam integer SFH_BLOCK_CNT = 16;
localparam integer SFH_BC_RECORDS = 0;
localparam integer SFH_BC_HEDGES = 1;
localparam integer SFH_BC_SUPPRESSED = 2;
localparam integer SFH_BC_GAPS = 3;
localparam integer SFH_BC_REQUESTS = 4;
localparam integer SFH_BC_RETRIES = 5;
localparam integer SFH_BC_LOST = 6;
localparam integer SFH_BC_LATE_FILLS = 7;
localparam integer SFH_BC_LATE_SNAPS = 8;
localparam integer SFH_BC_REPLAYED = 9;
localparam integer SFH_BC_CORRECTIONS = 10;
localparam integer SFH_BC_FLIPS = 11;
localparam integer SFH_BC_WALKS = 12;
localparam integer SFH_BC_WINDOW = 13;
localparam integer SFH_BC_NO_ENTRY = 14;
localparam integer SFH_BC_SESSIONS = 15;

// frame fifos of lines A and B, sized for a full B-wait hold
localparam integer SFH_LINE_FIFO_WORDS = 1024;
localparam integer SFH_LINE_FIFO_ADDR_W = 10;
localparam integer SFH_LINE_DESC_DEPTH = 256;
localparam integer SFH_LINE_DESC_ADDR_W = 8;

// scan end without speculation: distance to expected at which the next frame is held
localparam integer SFH_SCAN_HOLD = 16;

// arbiter ports and gap requests
localparam integer SFH_BWAIT_W = 16;
localparam integer SFH_TIMEOUT_W = 24;
localparam integer SFH_RETRY_W = 4;
localparam integer SFH_OPEN_GAPS_W = 3;
localparam integer SFH_GREQ_ATTEMPT_W = 8;
localparam integer SFH_GAP_LIFE_SLACK = 16;
