// register map, descriptor format and codes shared by rtl and testbench
// every module includes the whole set and uses a few of them
/* verilator lint_off UNUSEDPARAM */

// register offsets
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_CTRL = 12'h004;
localparam [11:0] REG_STATUS = 12'h008;
localparam [11:0] REG_QUEUE_PUSH = 12'h00C;
localparam [11:0] REG_IRQ_STATUS = 12'h010;
localparam [11:0] REG_IRQ_ENABLE = 12'h014;
localparam [11:0] REG_LAYER_STATUS = 12'h018;
localparam [11:0] REG_ERR_ADDR = 12'h01C;
localparam [11:0] REG_LAYER_CYCLES = 12'h020;
localparam [11:0] REG_CNT_LAYERS = 12'h024;
localparam [11:0] REG_CNT_CORRECTED = 12'h028;
localparam [11:0] REG_CNT_RETRIES = 12'h02C;
localparam [11:0] REG_CNT_UNCORR = 12'h030;
localparam [11:0] REG_CNT_LOG_DROPPED = 12'h034;
localparam [11:0] REG_LOG_STATUS = 12'h040;
localparam [11:0] REG_LOG_POP = 12'h044;
localparam [11:0] REG_LOG_ENTRY0 = 12'h048;
localparam [11:0] REG_LOG_ENTRY1 = 12'h04C;
localparam [11:0] REG_LOG_ENTRY2 = 12'h050;
localparam [11:0] REG_LOG_ENTRY3 = 12'h054;

// ID register
localparam [15:0] ID_MAGIC = 16'h4D4E;
localparam [7:0] ID_VERSION = 8'h01;

// CTRL bits, write-one pulses
localparam integer CTRL_RESUME = 0;
localparam integer CTRL_ABORT = 1;
localparam integer CTRL_FLUSH = 2;
localparam integer CTRL_FAULT_CLR = 3;

// STATUS fields
localparam integer STATUS_BUSY = 0;
localparam integer STATUS_HALTED = 1;
localparam integer STATUS_FAULT = 2;
localparam integer STATUS_ABORTING = 3;
localparam integer STATUS_QLEVEL_LSB = 8;
localparam integer STATUS_QLEVEL_W = 5;

// IRQ bits
localparam integer IRQ_LAYER_DONE = 0;
localparam integer IRQ_LAYER_ERROR = 1;
localparam integer IRQ_CORRECTED = 2;
localparam integer IRQ_LOG_OVERFLOW = 3;
localparam integer IRQ_W = 4;

// LAYER_STATUS fields
localparam integer LSTAT_CODE_LSB = 0;
localparam integer LSTAT_CODE_W = 4;
localparam integer LSTAT_CLIENT_LSB = 8;
localparam integer LSTAT_CLIENT_W = 3;
localparam integer LSTAT_LAYER_LSB = 16;

// layer status codes
localparam [3:0] CODE_OK = 4'd0;
localparam [3:0] CODE_REJECTED = 4'd1;
localparam [3:0] CODE_RD_SLVERR = 4'd2;
localparam [3:0] CODE_RD_DECERR = 4'd3;
localparam [3:0] CODE_WR_SLVERR = 4'd4;
localparam [3:0] CODE_WR_DECERR = 4'd5;
localparam [3:0] CODE_ABORTED = 4'd6;
localparam [3:0] CODE_UNCORRECTABLE = 4'd7;

// error log
localparam integer LOG_DEPTH = 16;
localparam integer LOG_LEVEL_W = 5;
localparam integer LOG_CHANNEL_LSB = 16;
localparam integer LOG_KIND_LSB = 28;
localparam integer LOG_RETRY_BIT = 27;

// checker-fault sources, reported in the syndrome field
localparam integer CHK_SRC_COPIES = 0;
localparam integer CHK_SRC_WEIGHT = 1;
localparam integer CHK_SRC_EXIT = 2;
localparam integer CHK_SRC_SIDEBAND = 3;
localparam integer CHK_SRC_DRAIN = 4;
localparam integer CHK_SRC_SCHED = 5;
localparam integer CHK_SRC_OUTPUT = 6;
localparam integer CHK_SRC_W = 4;

// progress bounds, reported in the syndrome field of a TIMEOUT entry
localparam integer TMO_SRC_TILE = 0;
localparam integer TMO_SRC_STALL = 1;

// verdict kinds, also the log entry kind
localparam [2:0] VRD_CLEAN = 3'd0;
localparam [2:0] VRD_CORRECTED = 3'd1;
localparam [2:0] VRD_ROW_CHECK = 3'd2;
localparam [2:0] VRD_COL_CHECK = 3'd3;
localparam [2:0] VRD_UNCORR = 3'd4;
localparam [2:0] VRD_CHECKER = 3'd5;
localparam [2:0] VRD_TIMEOUT = 3'd6;
localparam integer VRD_W = 3;

// descriptor word indices
localparam integer DW_CONFIG = 0;
localparam integer DW_CHANNELS = 1;
localparam integer DW_IN_SIZE = 2;
localparam integer DW_OUT_SIZE = 3;
localparam integer DW_IN_BASE = 4;
localparam integer DW_IN_PLANE = 5;
localparam integer DW_IN_ROW = 6;
localparam integer DW_WGT_BASE = 7;
localparam integer DW_PARAM_BASE = 8;
localparam integer DW_OUT_BASE = 9;
localparam integer DW_OUT_PLANE = 10;
localparam integer DW_OUT_ROW = 11;
localparam integer DESC_WORDS = 16;

// CONFIG word fields
localparam integer DCFG_LAYER_LSB = 0;
localparam integer DCFG_LAYER_W = 16;
localparam integer DCFG_KSIZE_LSB = 16;
localparam integer DCFG_STRIDE2 = 18;
localparam integer DCFG_PAD_TOP_LSB = 20;
localparam integer DCFG_PAD_LEFT_LSB = 24;
localparam integer DCFG_PAD_W = 3;
localparam integer DCFG_RELU = 28;
localparam integer DCFG_RAW = 29;

// CHANNELS, IN_SIZE and OUT_SIZE fields
localparam integer DCH_C_LSB = 0;
localparam integer DCH_K_LSB = 16;
localparam integer DSZ_H_LSB = 0;
localparam integer DSZ_W_LSB = 16;

// kernel size codes
localparam [1:0] KSIZE_1 = 2'd0;
localparam [1:0] KSIZE_3 = 2'd1;
localparam [1:0] KSIZE_5 = 2'd2;
localparam [1:0] KSIZE_7 = 2'd3;
/* verilator lint_on UNUSEDPARAM */
