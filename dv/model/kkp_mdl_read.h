/* ============================================================================
 * kkp_mdl_read.h : bit-true read chain from the ADC to the sync events
 * ============================================================================ */
#ifndef KKP_MDL_READ_H
#define KKP_MDL_READ_H

#ifdef __cplusplus
extern "C" {
#endif

#include <stdint.h>

#define RD_LANES   8
#define RD_READERS 2
#define RD_RING    256

/* ---------------------------------------------------------------------------
 * Register values the read chain uses
 * ------------------------------------------------------------------------- */
typedef struct {
    uint32_t ta_thr;
    uint32_t ta_guard;
    uint32_t sm_cfg;
    uint32_t sm_win;
    uint32_t loop_gain;
    uint32_t lms_gain;
    uint32_t skew;
    uint32_t fe_cfg;
    uint32_t zone[8];
    uint32_t np[9];      /* soft-detector table entries 0 to 8 */
} rd_cfg_t;

/* ---------------------------------------------------------------------------
 * Streams, one entry per cycle
 * ------------------------------------------------------------------------- */
typedef struct {
    int vld;
    int smp[RD_READERS][RD_LANES];
    int era[RD_READERS][RD_LANES];
    int sof;
    int sof_cmd;
    int eof;
    int sof_next;
    int in_frag;
} rd_fe_t;

typedef struct {
    int     cnt;
    int     smp[RD_READERS][RD_LANES];
    int     era[RD_LANES];
    int     sof;
    int     sof_cmd;
    int     eof;
    int64_t instant[RD_LANES]; /* reader 0's interpolation instant, in 1/64 sample
                                * from lane 0 of the ADC cycle, not a port */
} rd_bd_t;

typedef struct {
    int cnt;
    int smp[RD_LANES];
    int era[RD_LANES];
    int sof;
    int sof_cmd;
    int eof;
    int tgt[3];
    int mse_vld;
    int mse;
} rd_eq_t;

typedef struct {
    int cnt;
    int smp[RD_LANES];
    int dec[RD_LANES];
    int ideal[RD_LANES];
    int yg[RD_LANES][3];
    int era[RD_LANES];
    int sof;
    int sof_cmd;
    int eof;
} rd_ld_t;

typedef struct {
    int vld;
    int cnt;
    int smp[RD_LANES];
    int dec[RD_LANES];
    int era[RD_LANES];
    int sof;
    int sof_cmd;
    int eof;
} rd_pk_t;

typedef struct {
    int pre;
    int track;
    int align;
    int align_idx;
    int align_rec;
    int fail;
} rd_sm_t;

typedef struct {
    int vld;
    int cnt;
    int llr[RD_LANES];
    int sof;
    int eof;
} rd_sd_t;

/* Acquisition estimate of the latest fragment, for diagnostics */
typedef struct {
    int     done;        /* estimate complete */
    int     first;       /* anchor, lowest window of the lead reader's set, -1 none */
    int     last;        /* highest window of the set, -1 none */
    int     phase;       /* phase window, -1 none */
    int     set;         /* lead reader's window set after the outlier rule */
    int     dropped;     /* lead reader's outlier, -1 none */
    int     integ_ok;    /* frequency estimate valid */
    int     lead;        /* reader whose windows set the set and phase */
    int     dc[RD_READERS];
    int     dc_ok[RD_READERS];
    int     gain[RD_READERS];
    int     gain_ok[RD_READERS];
    int64_t pos;
    int64_t integ_load;
    int64_t s_load;
} rd_acq_t;

/* Counts over the fragments run so far, for diagnostics */
typedef struct {
    long long estimates;     /* fragments whose loads came from an estimate */
    long long nominal;       /* fragments left with nominal loads */
    int       loads_peak;    /* most fragments with loads made and not yet taken */
    int       sdet_peak;     /* most fragments with LLR groups still to leave */
    long long pk_sof_gap;    /* fewest cycles between two pk_sof groups */
    int       eq_cmd_peak;   /* most command entries in the equalizer queue */
} rd_count_t;

typedef struct rd_chain rd_chain_t;

rd_chain_t *rd_new(int readers, int lanes);
void rd_free(rd_chain_t *rd);

/* One clk cycle: the ADC samples and the gate levels of the cycle as the
 * block sees them on its ports. */
void rd_cycle(rd_chain_t *rd, const rd_cfg_t *cfg, int adc[RD_READERS][RD_LANES],
              int rd_gate, int cmd_first);

/* Streaming soft detector on (1, the default) or off. Off leaves the LLR
 * stream empty, so no sector decodes; only the timing runs use it. */
extern int rd_sdet_enable;

/* Stream values in the cycle just run. */
const rd_fe_t *rd_fe(const rd_chain_t *rd);
const rd_bd_t *rd_bd(const rd_chain_t *rd);
const rd_eq_t *rd_eq(const rd_chain_t *rd);
const rd_ld_t *rd_ld(const rd_chain_t *rd);
const rd_pk_t *rd_pk(const rd_chain_t *rd);
const rd_sm_t *rd_sm(const rd_chain_t *rd);
const rd_sd_t *rd_sd(const rd_chain_t *rd);
void rd_acq(const rd_chain_t *rd, rd_acq_t *out);
void rd_counts(const rd_chain_t *rd, rd_count_t *out);

/* The read chain inside a model made by kkp_model_new, for diagnostics. */
const rd_chain_t *kkp_model_chain(void *model);

/* Soft-detector LLRs of a whole fragment of packed bauds (streaming
 * instance, prior zero). tgt is the latched target and np the latched
 * table. */
void rd_sdet_fragment(const int *y, const int *era, int count, const int *tgt,
                      const uint32_t *np, int *llr);

/* The same with a prior LLR per baud (iterative instance). */
void rd_sdet_fragment_prior(const int *y, const int *era, const int *prior, int count,
                            const int *tgt, const uint32_t *np, int *llr);

#ifdef __cplusplus
}
#endif

#endif
