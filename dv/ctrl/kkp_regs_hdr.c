/* ============================================================================
 * kkp_regs_hdr.c : register header values for the testbench
 * ============================================================================ */

#include <stdint.h>
#include "../../sw/include/kkp_regs.h"

/* Some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Offsets in the order of the testbench's list */
static const uint32_t offsets[] = {
    KKP_R_ID,        KKP_R_BUILD,      KKP_R_CTRL,      KKP_R_STATUS,    KKP_R_IRQ_STAT,
    KKP_R_IRQ_EN,    KKP_R_TIMEOUT,    KKP_R_ERR_GATE,  KKP_R_ERR_CMD,   KKP_R_ERR_ABORT,
    KKP_R_SNR_THR,   KKP_R_TA_THR,     KKP_R_TA_GUARD,  KKP_R_SM_CFG,    KKP_R_SM_WIN,
    KKP_R_LOOP_GAIN, KKP_R_LMS_GAIN,   KKP_R_SKEW,      KKP_R_DEC_CFG,   KKP_R_FE_CFG,
    KKP_R_NP_IDX,    KKP_R_NP_DATA,    KKP_R_ZONE_CMD,  KKP_R_ZONE_VLD0, KKP_R_ZONE_VLD1,
    KKP_R_ZONE_W(0), KKP_R_STAT_SNAP,  KKP_R_STAT_OK,   KKP_R_STAT_FAIL, KKP_R_STAT_SNR,
    KKP_R_STAT_HIST(0), KKP_R_PCOMP,  KKP_R_SV_SAM,    KKP_R_SV_WIN,    KKP_R_SV_FMT,
    KKP_R_SV_BURST,  KKP_R_AVG_STAT,   KKP_R_AVG_LBA};

int kkp_hdr_offset(int index) {
  if (index < 0 || index >= (int)(sizeof(offsets) / sizeof(offsets[0]))) return -1;
  return (int)offsets[index];
}

/* Commands of the customer's examples, and averaged retries */
long long kkp_hdr_cmd_example(int which) {
  switch (which) {
    case 0:  return (long long)KKP_CMD_RW(KKP_OP_READ, 14, 32, 1, 9, 1874);
    case 1:  return (long long)KKP_CMD_RW(KKP_OP_WRITE, 63, 256, 1, 255, 4352);
    case 2:  return (long long)KKP_CMD_SERVO(417);
    case 4:  return (long long)(KKP_CMD_RW(KKP_OP_READ, 14, 1, 0, 0, 0) | KKP_C_AVG | KKP_C_KEEP);
    case 5:  return (long long)(KKP_CMD_RW(KKP_OP_READ, 3, 1, 1, 0, 900) | KKP_C_KEEP);
    default: return (long long)KKP_CMD_LBA(0xFFFFFFFFFFFFFFFFull);
  }
}

/* Status fields of a word */
int kkp_hdr_status_field(long long word, int field) {
  uint64_t w = (uint64_t)word;
  switch (field) {
    case 0:  return (int)KKP_S_KIND(w);
    case 1:  return (int)KKP_S_OK(w);
    case 2:  return (int)KKP_S_FLAGS(w);
    case 3:  return (int)KKP_S_ITER(w);
    case 4:  return (int)KKP_S_UNSAT(w);
    default: return (int)KKP_S_LBA(w);
  }
}

/* Zone entry word 0 fields */
int kkp_hdr_zone_w0(int step, int budget, int freeze, int valid) {
  uint32_t w = ((uint32_t)step & KKP_Z_STEP_MASK) |
               (((uint32_t)budget << KKP_Z_BUDGET_SHIFT) & KKP_Z_BUDGET_MASK) |
               (freeze ? KKP_Z_FREEZE : 0u) | (valid ? KKP_Z_VALID : 0u);
  return (int)w;
}

/* Servo register fields */
int kkp_hdr_sv_reg(int which, int a, int b, int c, int d) {
  switch (which) {
    case 0:  return (int)KKP_SV_SAM(a, b);
    case 1:  return (int)KKP_SV_WIN(a, b);
    case 2:  return (int)KKP_SV_FMT(a, b, c, d);
    default: return (int)KKP_SV_BURST(a, b, c);
  }
}

/* Release, store clear, AVG_STAT and user fields */
int kkp_hdr_avg_field(int which, int value) {
  uint32_t v = (uint32_t)value;
  switch (which) {
    case 0:  return (int)KKP_ID_VALUE;
    case 1:  return (int)KKP_CTRL_AVG_CLR;
    case 2:  return (int)KKP_AVG_STAT_READS(v);
    case 3:  return (v & KKP_AVG_STAT_CLR_PEND) ? 1 : 0;
    case 4:  return (int)KKP_AVG_STAT_LBA_HI(v);
    case 5:  return (int)KKP_U_READS(v);
    default: return (int)(v & (KKP_U_USED | KKP_U_UPDATED | KKP_U_FULL | KKP_U_BUSY));
  }
}

/* Reset values the header gives, and the offsets of their registers */
int kkp_hdr_reset_value(int which) {
  switch (which) {
    case 0:  return (int)KKP_SV_RRO_RESET;
    case 1:  return (int)KKP_SV_RWIN_RESET;
    case 2:  return (int)KKP_SV_RMARK_RESET;
    case 3:  return (int)KKP_ID_VALUE;
    case 4:  return (int)KKP_R_SV_RRO;
    case 5:  return (int)KKP_R_SV_RWIN;
    default: return (int)KKP_R_SV_RMARK;
  }
}

#ifdef __cplusplus
}
#endif
