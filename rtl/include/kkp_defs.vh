// ============================================================================
// kkp_defs.vh : global widths, code and sector format constants
// ============================================================================

// Every unit includes this file and uses only some of its constants.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------------------
// Sample and message widths
// ---------------------------------------------------------------------------
localparam integer KKP_ADC_W      = 8;   // ADC sample, signed
localparam integer KKP_FE_W       = 10;  // front-end output sample, signed
localparam integer KKP_BAUD_W     = 10;  // interpolated baud sample, signed
localparam integer KKP_EQ_W       = 8;   // equalized sample, signed
localparam integer KKP_LLR_W      = 6;   // soft-detector and decoder LLR, signed
localparam integer KKP_TGT_W      = 8;   // target tap, signed, LSB 1/32
localparam integer KKP_TAP_W      = 8;   // equalizer seed tap, signed, LSB 1/64
localparam integer KKP_EQ_TAPS    = 12;
localparam integer KKP_TGT_TAPS   = 3;
localparam integer KKP_STEP_W     = 24;  // NCO step, unsigned, LSB 2^-22 sample
localparam integer KKP_PHASES     = 64;
localparam integer KKP_BIDX_W     = 16;  // baud index within a fragment

// ---------------------------------------------------------------------------
// Front-end acquisition delay line, KKP_DLY_SAMPLES / LANES + KKP_DLY_EXTRA cycles
// ---------------------------------------------------------------------------
localparam integer KKP_DLY_SAMPLES = 384;  // estimator windows at ratio 0.5
localparam integer KKP_DLY_EXTRA   = 48;   // flag guard and estimator computation

// ---------------------------------------------------------------------------
// Legal NCO step (ratio 0.99 down to 0.5)
// ---------------------------------------------------------------------------
localparam [23:0]  KKP_STEP_MIN   = 24'd4236671;
localparam [23:0]  KKP_STEP_MAX   = 24'd8388608;

// ---------------------------------------------------------------------------
// Ratio floor(2^46 / step) kept with each zone entry, LSB 2^-24
// ---------------------------------------------------------------------------
localparam integer KKP_RATIO_W    = 24;
localparam [23:0]  KKP_RATIO_MIN  = 24'h80_0000;  // ratio of KKP_STEP_MAX

// ---------------------------------------------------------------------------
// LDPC code
// ---------------------------------------------------------------------------
localparam integer KKP_Z          = 384;
localparam integer KKP_COLS       = 96;
localparam integer KKP_ROWS       = 10;
localparam integer KKP_INFO_COLS  = 86;
localparam integer KKP_CIRCS      = 279;
localparam integer KKP_CW_BITS    = 36864;
localparam integer KKP_INFO_BITS  = 33024;
localparam integer KKP_USER_BITS  = 32768;
localparam integer KKP_CRC_BITS   = 32;
localparam integer KKP_PAD_BITS   = 224;
localparam integer KKP_UNSAT_W    = 12;
localparam integer KKP_COL_W      = 7;

// ---------------------------------------------------------------------------
// Sector format
// ---------------------------------------------------------------------------
localparam integer KKP_PRE_BITS   = 128;  // 2T preamble, NRZ 1100 repeated
localparam integer KKP_MARK_BITS  = 32;
localparam [31:0]  KKP_SM1        = 32'h80F5_B4A3;
localparam [31:0]  KKP_SM2        = 32'h548C_1BE0;
localparam integer KKP_SM2_GAP    = 1024; // data bits from a fragment's SM1 to its SM2
localparam integer KKP_POST_BITS  = 16;
localparam integer KKP_SPLIT_MIN  = 256;  // legal split offset, bytes
localparam integer KKP_SPLIT_MAX  = 4352;
localparam integer KKP_BEATS      = 512;  // 64-bit user beats per sector
localparam integer KKP_SECT_BAUDS = 37072; // unsplit fragment, preamble to postamble

// ---------------------------------------------------------------------------
// Scrambler and CRC
// ---------------------------------------------------------------------------
localparam [22:0]  KKP_SCR_POLY   = 23'h42_0001; // x^23 + x^18 + 1, taps 23 and 18
localparam [22:0]  KKP_SCR_SEED   = 23'h7F_FFFF;
localparam [31:0]  KKP_CRC_POLY   = 32'h04C1_1DB7;

/* verilator lint_on UNUSEDPARAM */
