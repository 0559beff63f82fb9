// register map, byte addresses on the apb port

localparam [15:0] SFH_REG_ID = 16'h0000;
localparam [15:0] SFH_REG_CTRL = 16'h0004;
localparam [15:0] SFH_REG_STATUS = 16'h0008;
localparam [15:0] SFH_REG_IRQ_STATUS = 16'h000C;
localparam [15:0] SFH_REG_IRQ_ENABLE = 16'h0010;
localparam [15:0] SFH_REG_SESSION_LO = 16'h0014;
localparam [15:0] SFH_REG_SESSION_HI = 16'h0018;
localparam [15:0] SFH_REG_EXPECTED_LO = 16'h001C;
localparam [15:0] SFH_REG_EXPECTED_HI = 16'h0020;
localparam [15:0] SFH_REG_COMMIT_LO = 16'h0024;
localparam [15:0] SFH_REG_COMMIT_HI = 16'h0028;

localparam [15:0] SFH_REG_HDR_LEN = 16'h0040;
localparam [15:0] SFH_REG_SESSION_OFF = 16'h0044;
localparam [15:0] SFH_REG_SEQ_OFF = 16'h0048;
localparam [15:0] SFH_REG_COUNT_OFF = 16'h004C;
localparam [15:0] SFH_REG_TS_SHIFT = 16'h0050;
localparam [15:0] SFH_REG_TYPE_OFF = 16'h0054;
localparam [15:0] SFH_REG_BWAIT = 16'h0058;
localparam [15:0] SFH_REG_REQ_TIMEOUT = 16'h005C;
localparam [15:0] SFH_REG_RETRY_LIMIT = 16'h0060;

localparam [15:0] SFH_REG_GROUP_BASE = 16'h0080;
localparam [15:0] SFH_REG_LINE_CNT_BASE = 16'h0100;
localparam [15:0] SFH_REG_BLOCK_CNT_BASE = 16'h0200;
localparam [15:0] SFH_REG_LOST_BASE = 16'h0240;

localparam [15:0] SFH_REG_LOC_KEY = 16'h0300;
localparam [15:0] SFH_REG_LOC_DATA = 16'h0304;
localparam [15:0] SFH_REG_LOC_INDEX = 16'h0308;
localparam [15:0] SFH_REG_LOC_CMD = 16'h030C;

localparam [15:0] SFH_REG_TYPE_BASE = 16'h0400;
localparam [15:0] SFH_REG_EXP0_BASE = 16'h1000;
localparam [15:0] SFH_REG_EXP1_BASE = 16'h2000;
localparam [15:0] SFH_REG_EXP2_BASE = 16'h3000;
localparam [15:0] SFH_REG_BAND_BASE = 16'h4000;

localparam [31:0] SFH_ID_VALUE = 32'h5346_4801;

// ctrl bits
localparam integer SFH_CTRL_ENABLE = 0;
localparam integer SFH_CTRL_HEDGE_EN = 1;
localparam integer SFH_CTRL_INIT_STALE = 2;

// status bits
localparam integer SFH_STATUS_SWEEP_DONE = 0;
localparam integer SFH_STATUS_GAP_ACTIVE = 1;
localparam integer SFH_STATUS_OPEN_GAPS_LSB = 2;
localparam integer SFH_STATUS_WALKS = 5;
localparam integer SFH_STATUS_TABLE_BUSY = 6;
localparam integer SFH_STATUS_SESSION_VALID = 7;

// interrupt causes
localparam integer SFH_IRQ_W = 7;
localparam integer SFH_IRQ_GAP_OPENED = 0;
localparam integer SFH_IRQ_GAP_LOST = 1;
localparam integer SFH_IRQ_SESSION = 2;
localparam integer SFH_IRQ_LATE_FILL = 3;
localparam integer SFH_IRQ_LATE_SNAPSHOT = 4;
localparam integer SFH_IRQ_FIFO_OVERFLOW = 5;
localparam integer SFH_IRQ_RESERVED = 6;

// reset values
localparam [5:0] SFH_HDR_LEN_RESET = 6'd20;
localparam [4:0] SFH_SESSION_OFF_RESET = 5'd2;
localparam [4:0] SFH_SEQ_OFF_RESET = 5'd10;
localparam [4:0] SFH_COUNT_OFF_RESET = 5'd18;
localparam [15:0] SFH_BWAIT_RESET = 16'd470;
localparam [23:0] SFH_REQ_TIMEOUT_RESET = 24'd20000;
localparam [3:0] SFH_RETRY_LIMIT_RESET = 4'd2;
