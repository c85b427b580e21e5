// derived sizes, included inside a module that has parameter N
// every module includes the whole set and uses a few of them
/* verilator lint_off UNUSEDPARAM */

// array and tile
localparam integer LOG_N = $clog2(N);
localparam integer LANES = N + 1;
localparam integer TILE_PIX = 8 * N;
localparam integer PIX_W = $clog2(TILE_PIX);
localparam integer PIX_CNT_W = PIX_W + 1;

// words and bytes
localparam integer WORD_W = 8 * N;
localparam integer STRB_W = N;
localparam integer BEAT_BYTES = N;
localparam integer BEAT_SHIFT = LOG_N;

// check widths
localparam integer PSUM_W = 16 + LOG_N;
localparam integer FILT_W = 8 + LOG_N;
localparam integer CSUM_W = 16 + 2 * LOG_N;
localparam integer ISUM_W = 8 + $clog2(8 * N);
localparam integer ISUM_TOTAL_W = ISUM_W + LOG_N;
localparam integer ACC_W = 32;

// residues of the output checks are taken modulo 2^OUT_RES_K - 1, OUT_RES_K one of 2, 4 and 8
localparam integer OUT_RES_K = 4;

// weight store
localparam integer SLOTS = 64;
localparam integer SLOT_W = 6;
localparam integer PASS_MAX = 64;
localparam integer PASS_W = 7;
localparam integer WROW_W = SLOT_W + LOG_N;

// scratchpad
localparam integer SP_WORDS = (N >= 32) ? 8192 : 256 * N;
localparam integer SP_ADDR_W = $clog2(SP_WORDS);
localparam integer SP_BANKS = 8;

// layer limits and field widths
localparam integer DIM_MAX = 512;
localparam integer DIM_W = 10;
localparam integer CH_MAX = 2048;
localparam integer CH_W = 13;
localparam integer CG_W = 8;
localparam integer KG_W = 9;
localparam integer TILE_IDX_W = 13;
localparam integer LAYER_PIX_W = 18;
localparam integer LAYER_TILE_W = 20;
localparam integer ADDR_W = 32;

// axi
localparam integer AXI_ID_W = 4;
localparam integer AXI_LEN_MAX = 16;
localparam integer DMA_RD_OUT_MAX = 8;
localparam integer DMA_WR_OUT_MAX = 8;

// read clients and their ARID
localparam integer CLIENT_DESC = 0;
localparam integer CLIENT_PARAM = 1;
localparam integer CLIENT_WGT = 2;
localparam integer CLIENT_ACT = 3;
localparam integer CLIENT_WRITE = 4;
localparam integer CLIENT_W = 3;

// code of the dma error report for a request that failed its parity, never a layer code
localparam [3:0] CODE_REQ_CHECK = 4'd8;

// pipeline contract between units
localparam integer ARR_SH_LAT = 2;
localparam integer ARR_OUT_LAT = N + 2;
localparam integer ARR_SWAP_GUARD = N + 1;
localparam integer PASS_MIN_PERIOD = 16;
localparam integer ACC_RMW_MAX = 12;
localparam integer ISUM_MAX_LAT = N + 4;
localparam integer RCK_MAX_LAT = N + 16;
localparam integer LAST_OVERLAP_MIN = N + 64;
localparam integer ACC_RD_LAT = 2;
localparam integer VERDICT_MAX_LAT = 48;

// progress bounds
localparam integer TILE_VERDICT_MAX = 1024;
localparam integer LAYER_STALL_MAX = 4096;
localparam integer ABORT_IDLE_MAX = 1024;

// descriptor
localparam integer DESC_BYTES = 64;
localparam integer DESC_BEATS = DESC_BYTES / BEAT_BYTES;
localparam integer PARAM_BEATS = 9;
/* verilator lint_on UNUSEDPARAM */
