// ============================================================================
// kkp_regs.vh : register map, zone entry, command and status fields
// ============================================================================

// Every unit includes this file and uses only some of its constants.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------------------
// Identification and release
// ---------------------------------------------------------------------------
localparam [15:0] KKP_ID_CODE       = 16'h4B4B;
localparam [7:0]  KKP_RELEASE_MAJOR = 8'd1;
localparam [7:0]  KKP_RELEASE_MINOR = 8'd2;

// ---------------------------------------------------------------------------
// Register addresses (byte offsets, 32-bit registers)
// ---------------------------------------------------------------------------
localparam [11:0] KKP_R_ID          = 12'h000;
localparam [11:0] KKP_R_BUILD       = 12'h004;
localparam [11:0] KKP_R_CTRL        = 12'h008;
localparam [11:0] KKP_R_STATUS      = 12'h00C;
localparam [11:0] KKP_R_IRQ_STAT    = 12'h010;
localparam [11:0] KKP_R_IRQ_EN      = 12'h014;
localparam [11:0] KKP_R_TIMEOUT     = 12'h018;
localparam [11:0] KKP_R_ERR_GATE    = 12'h01C;
localparam [11:0] KKP_R_ERR_CMD     = 12'h020;
localparam [11:0] KKP_R_ERR_ABORT   = 12'h024;
localparam [11:0] KKP_R_SNR_THR     = 12'h028;
localparam [11:0] KKP_R_AVG_STAT    = 12'h030;
localparam [11:0] KKP_R_AVG_LBA     = 12'h034;

localparam [11:0] KKP_R_TA_THR      = 12'h040;
localparam [11:0] KKP_R_TA_GUARD    = 12'h044;
localparam [11:0] KKP_R_SM_CFG      = 12'h048;
localparam [11:0] KKP_R_SM_WIN      = 12'h04C;
localparam [11:0] KKP_R_LOOP_GAIN   = 12'h050;
localparam [11:0] KKP_R_LMS_GAIN    = 12'h054;
localparam [11:0] KKP_R_SKEW        = 12'h058;
localparam [11:0] KKP_R_DEC_CFG     = 12'h05C;
localparam [11:0] KKP_R_FE_CFG      = 12'h060;
localparam [11:0] KKP_R_PCOMP       = 12'h064;
localparam [11:0] KKP_R_NP_IDX      = 12'h068;
localparam [11:0] KKP_R_NP_DATA     = 12'h06C;
localparam [11:0] KKP_R_SV_SAM      = 12'h070;
localparam [11:0] KKP_R_SV_WIN      = 12'h074;
localparam [11:0] KKP_R_SV_FMT      = 12'h078;
localparam [11:0] KKP_R_SV_BURST    = 12'h07C;

localparam [11:0] KKP_R_ZONE_CMD    = 12'h080;
localparam [11:0] KKP_R_ZONE_VLD0   = 12'h084; // valid entries 0 to 31
localparam [11:0] KKP_R_ZONE_VLD1   = 12'h088; // valid entries 32 to 63
localparam [11:0] KKP_R_SV_RRO      = 12'h090;
localparam [11:0] KKP_R_SV_RWIN     = 12'h094;
localparam [11:0] KKP_R_SV_RMARK    = 12'h098;
localparam [11:0] KKP_R_ZONE_W0     = 12'h0A0; // W0 to W7 at 0x0A0 to 0x0BC

localparam [11:0] KKP_R_STAT_SNAP   = 12'h0C0;
localparam [11:0] KKP_R_STAT_OK     = 12'h0C4;
localparam [11:0] KKP_R_STAT_FAIL   = 12'h0C8;
localparam [11:0] KKP_R_STAT_SNR    = 12'h0CC;
localparam [11:0] KKP_R_STAT_HIST   = 12'h0D0; // 16 bins at 0x0D0 to 0x10C

// ---------------------------------------------------------------------------
// Configuration register reset values
// ---------------------------------------------------------------------------
localparam [31:0] KKP_RST_TA_THR    = 32'h0000_02BC;
localparam [31:0] KKP_RST_TA_GUARD  = 32'h0000_1020;
localparam [31:0] KKP_RST_SM_CFG    = 32'h0000_2002;
localparam [31:0] KKP_RST_SM_WIN    = 32'h0A02_8096;
localparam [31:0] KKP_RST_LOOP_GAIN = 32'hF006_9944;
localparam [31:0] KKP_RST_LMS_GAIN  = 32'h0000_0000;
localparam [31:0] KKP_RST_SKEW      = 32'h0000_0000;
localparam [31:0] KKP_RST_DEC_CFG   = 32'h0000_0004;
localparam [31:0] KKP_RST_FE_CFG    = 32'h0030_0000;
localparam [31:0] KKP_RST_PCOMP     = 32'h0000_0090;
localparam [31:0] KKP_RST_SV_SAM    = 32'h0960_46F8;
localparam [31:0] KKP_RST_SV_WIN    = 32'h01FF_017F;
localparam [31:0] KKP_RST_SV_FMT    = 32'h1004_0110;
localparam [31:0] KKP_RST_SV_BURST  = 32'h0504_0111;
localparam [31:0] KKP_RST_SV_RRO    = 32'h04B0_0C00;
localparam [31:0] KKP_RST_SV_RWIN   = 32'h02A0_0280;
localparam [31:0] KKP_RST_SV_RMARK  = 32'h0000_00E4;

// ---------------------------------------------------------------------------
// Zone entry (256 bits, eight 32-bit words)
// ---------------------------------------------------------------------------
localparam integer KKP_ZONE_BITS    = 256;
localparam integer KKP_Z_STEP_LSB   = 0;   // W0[23:0]  NCO step, LSB 2^-22
localparam integer KKP_Z_BUDGET_LSB = 24;  // W0[27:24] global-iteration budget
localparam integer KKP_Z_FREEZE     = 28;  // W0[28]    adaptation frozen
localparam integer KKP_Z_VALID      = 31;  // W0[31]    entry valid
localparam integer KKP_Z_TGT_LSB    = 32;  // W1[23:0]  target g0, g1, g2
localparam integer KKP_Z_SEED0_LSB  = 64;  // W2 to W4  reader 0 seed, tap 0 first
localparam integer KKP_Z_SEED1_LSB  = 160; // W5 to W7  reader 1 seed

// ---------------------------------------------------------------------------
// Command words
// ---------------------------------------------------------------------------
localparam [3:0]  KKP_OP_READ       = 4'h1;
localparam [3:0]  KKP_OP_WRITE      = 4'h2;
localparam [3:0]  KKP_OP_SERVO      = 4'h3;
localparam integer KKP_C_OP_LSB     = 60;  // [63:60]
localparam integer KKP_C_ZONE_LSB   = 54;  // [59:54]
localparam integer KKP_C_COUNT_LSB  = 45;  // [53:45] 1 to 256
localparam integer KKP_C_SPLIT      = 44;  // [44]
localparam integer KKP_C_SSECT_LSB  = 36;  // [43:36]
localparam integer KKP_C_SBYTE_LSB  = 23;  // [35:23]
localparam integer KKP_C_KEEP       = 22;  // read only
localparam integer KKP_C_AVG        = 21;  // read only
localparam integer KKP_C_WEDGE_LSB  = 44;  // [59:44] servo wedge number

// ---------------------------------------------------------------------------
// Status words
// ---------------------------------------------------------------------------
localparam [3:0]  KKP_ST_READ       = 4'h1;
localparam [3:0]  KKP_ST_WRITE      = 4'h2;
localparam integer KKP_S_KIND_LSB   = 60;  // [63:60]
localparam integer KKP_S_OK         = 59;
localparam integer KKP_S_FLAG_LSB   = 48;  // [57:48]
localparam integer KKP_S_ITER_LSB   = 44;  // [47:44]
localparam integer KKP_S_UNSAT_LSB  = 32;  // [43:32]
localparam integer KKP_S_LBA_LSB    = 0;   // [31:0]

localparam integer KKP_F_RECOVERED  = 0;
localparam integer KKP_F_TRUNCATED  = 1;
localparam integer KKP_F_FORCED     = 2;
localparam integer KKP_F_OVERRUN    = 3;
localparam integer KKP_F_SYNCFAIL   = 4;
localparam integer KKP_F_MISCORR    = 5;
localparam integer KKP_F_ILLEGAL    = 6;
localparam integer KKP_F_ABORTED    = 7;
localparam integer KKP_F_WFAULT     = 8;
localparam integer KKP_FLAGS        = 10;

// ---------------------------------------------------------------------------
// CTRL bits, averaging store status and the status user field
// ---------------------------------------------------------------------------
localparam integer KKP_CTRL_ABORT     = 0;   // write only
localparam integer KKP_CTRL_STAT_CLR  = 1;
localparam integer KKP_CTRL_ERR_CLR   = 2;
localparam integer KKP_CTRL_AVG_CLR   = 3;
localparam integer KKP_AS_READS_LSB   = 0;   // AVG_STAT[3:0]   reads in the store
localparam integer KKP_AS_CLR_PEND    = 8;   // AVG_STAT[8]     clear pending
localparam integer KKP_AS_LBA_LSB     = 16;  // AVG_STAT[31:16] store LBA bits 47:32
localparam integer KKP_AVG_READS_MAX  = 8;   // reads the store can hold

localparam integer KKP_U_READS_LSB    = 0;   // [3:0] reads combined
localparam integer KKP_U_USED         = 4;
localparam integer KKP_U_UPDATED      = 5;
localparam integer KKP_U_FULL         = 6;
localparam integer KKP_U_BUSY         = 7;
localparam integer KKP_U_W            = 8;

// ---------------------------------------------------------------------------
// Servo registers and result word
// ---------------------------------------------------------------------------
localparam integer KKP_SV_PATTERN_LSB = 0;   // SV_SAM[15:0]    mark pattern
localparam integer KKP_SV_THR_LSB     = 16;  // SV_SAM[31:16]   correlation threshold
localparam integer KKP_SV_START_LSB   = 0;   // SV_WIN[11:0]    first candidate sample
localparam integer KKP_SV_END_LSB     = 16;  // SV_WIN[27:16]   last candidate sample
localparam integer KKP_SV_GRAY_LSB    = 0;   // SV_FMT[4:0]     Gray bits
localparam integer KKP_SV_PERIOD_LSB  = 8;   // SV_FMT[9:8]     burst period
localparam integer KKP_SV_CONF_LSB    = 16;  // SV_FMT[23:16]   low-confidence threshold
localparam integer KKP_SV_GAIN_LSB    = 24;  // SV_FMT[31:24]   gain, LSB 1/16
localparam integer KKP_SV_BOFF_LSB    = 0;   // SV_BURST[11:0]  burst A offset from the mark
localparam integer KKP_SV_BLEN_LSB    = 12;  // SV_BURST[19:12] burst length
localparam integer KKP_SV_BSP_LSB     = 20;  // SV_BURST[28:20] burst spacing
localparam integer KKP_SV_RRO_EN      = 0;   // SV_RRO[0]       RRO fields enabled
localparam integer KKP_SV_RBITS_LSB   = 8;   // SV_RRO[12:8]    bits per RRO value
localparam integer KKP_SV_RTHR_LSB    = 16;  // SV_RRO[31:16]   RRO correlation threshold
localparam integer KKP_SV_RSTART_LSB  = 0;   // SV_RWIN[11:0]   first RRO candidate, from the mark
localparam integer KKP_SV_REND_LSB    = 16;  // SV_RWIN[27:16]  last RRO candidate, from the mark
localparam integer KKP_SV_RPAT_LSB    = 0;   // SV_RMARK[7:0]   RRO mark pattern

localparam integer KKP_SVR_WEDGE_LSB  = 48;  // [63:48]
localparam integer KKP_SVR_TRACK_LSB  = 32;  // [47:32]
localparam integer KKP_SVR_PES_LSB    = 16;  // [31:16]
localparam integer KKP_SVR_CONF_LSB   = 8;   // [15:8]
localparam integer KKP_SVR_FLAGS_LSB  = 0;   // [7:0]
localparam integer KKP_SVR_RREAD_LSB  = 32;  // [47:32] RRO word
localparam integer KKP_SVR_RWRITE_LSB = 16;  // [31:16] RRO word
localparam integer KKP_SVR_F_MISSING  = 0;
localparam integer KKP_SVR_F_LOWCONF  = 1;
localparam integer KKP_SVR_F_RPARITY  = 2;   // RRO word
localparam integer KKP_SVR_F_WPARITY  = 3;   // RRO word
localparam integer KKP_SVR_F_TYPE     = 7;   // 0 PES word, 1 RRO word

/* verilator lint_on UNUSEDPARAM */
