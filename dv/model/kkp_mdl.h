/* ============================================================================
 * kkp_mdl.h : reference model internals shared between its files
 * ============================================================================ */
#ifndef KKP_MDL_H
#define KKP_MDL_H

#ifdef __cplusplus
extern "C" {
#endif

#include <stdint.h>
#include <stddef.h>

/* ---------------------------------------------------------------------------
 * Code and sector format
 * ------------------------------------------------------------------------- */
#define KKP_Z          384
#define KKP_COLS       96
#define KKP_ROWS       10
#define KKP_INFO_COLS  86
#define KKP_CIRCS      279
#define KKP_CW_BITS    36864
#define KKP_INFO_BITS  33024
#define KKP_USER_BITS  32768
#define KKP_BEATS      512
#define KKP_PRE_BITS   128
#define KKP_MARK_BITS  32
#define KKP_SM1        0x80F5B4A3u
#define KKP_SM2        0x548C1BE0u
#define KKP_SM2_GAP    1024
#define KKP_POST_BITS  16
#define KKP_SPLIT_MIN  256
#define KKP_SPLIT_MAX  4352
#define KKP_CRC_POLY   0x04C11DB7u
#define KKP_SCR_LEN    23
#define KKP_SCR_TAP    18
#define KKP_STEP_MIN   4236671
#define KKP_STEP_MAX   8388608
#define KKP_FRAG_MAX   (KKP_PRE_BITS + 2 * KKP_MARK_BITS + KKP_CW_BITS + KKP_POST_BITS)

/* Status word fields */
#define KKP_ST_READ    1
#define KKP_ST_WRITE   2
#define KKP_F_RECOVERED 0
#define KKP_F_TRUNCATED 1
#define KKP_F_FORCED    2
#define KKP_F_OVERRUN   3
#define KKP_F_SYNCFAIL  4
#define KKP_F_MISCORR   5
#define KKP_F_ILLEGAL   6
#define KKP_F_ABORTED   7
#define KKP_F_WFAULT    8

/* ---------------------------------------------------------------------------
 * Write path (kkp_mdl_wr.c)
 * ------------------------------------------------------------------------- */
uint32_t kkp_crc_bits(uint32_t reg, const uint8_t *bits, int count);
uint32_t kkp_crc_sector(const uint64_t *beats, uint32_t lba);
void kkp_scrambler(uint8_t *seq, int count);
void kkp_info_bits(const uint64_t *beats, uint32_t lba, uint8_t *info);
int kkp_frag_count(int split_bytes);
int kkp_frame(const uint8_t *cw, int split_bytes, int frag, uint8_t *out);
void kkp_precomp(const uint8_t *nrz, int count, const int table[4], uint8_t *code);
void kkp_user_data(uint64_t seed, uint32_t lba, uint64_t *beats);

/* ---------------------------------------------------------------------------
 * LDPC code (kkp_mdl_code.c)
 * ------------------------------------------------------------------------- */
typedef struct {
    int shift[KKP_ROWS][KKP_COLS]; /* -1 where the block is zero */
    int layer_start[KKP_ROWS + 1]; /* decoding order of the edges   */
    int edge_col[KKP_CIRCS];
    int edge_shift[KKP_CIRCS];
} kkp_code_t;

typedef struct {
    int     ok;        /* stop rule met                            */
    int     crc_ok;
    int     unsat;
    int     iters;
    int     stopped;   /* syndrome stop taken, so no write-out      */
    uint8_t info[KKP_INFO_BITS];   /* descrambled information bits */
    int8_t  ext[KKP_CW_BITS];      /* extrinsic LLRs of a failed pass */
} kkp_dec_result_t;

void kkp_ldpc_decode(const kkp_code_t *code, const int8_t *llr, uint32_t lba, int iters,
                     kkp_dec_result_t *res);

/* A pass on loaded LLRs whose extrinsics are sat6((APP << shift) - own) */
void kkp_ldpc_decode_own(const kkp_code_t *code, const int8_t *load, const int8_t *own,
                         int shift, uint32_t lba, int iters, kkp_dec_result_t *res);

int kkp_code_load(kkp_code_t *code, char *err, size_t errlen);
int kkp_code_check(const kkp_code_t *code, char *err, size_t errlen);
void kkp_code_encode(const kkp_code_t *code, const uint8_t *info, uint8_t *cw);
int kkp_code_unsat(const kkp_code_t *code, const uint8_t *cw);

/* ---------------------------------------------------------------------------
 * Random numbers
 * ------------------------------------------------------------------------- */
typedef struct {
    uint64_t state;
    int      have_spare;
    double   spare;
} kkp_rng_t;

uint64_t kkp_splitmix(uint64_t *state);
void kkp_rng_seed(kkp_rng_t *rng, uint64_t seed);
double kkp_rng_uniform(kkp_rng_t *rng);
double kkp_rng_gauss(kkp_rng_t *rng);

/* ---------------------------------------------------------------------------
 * Channel (kkp_mdl_chan.c)
 * ------------------------------------------------------------------------- */
typedef struct {
    double density;   /* PW50 over bit period                         */
    double snr_db;    /* 20 log10(peak / sigma), sigma in half the bit rate */
    double snr2_db;   /* reader 1, same as snr_db unless set          */
    double jitter;    /* rms transition shift, bit periods            */
    double offset;    /* data rate over nominal, less one             */
    double skew;      /* reader 1 lag behind reader 0, bit periods    */
    double amp;       /* isolated transition peak, volts              */
    double dc;        /* volts added to every sample                  */
    double asym;      /* MR asymmetry, v + asym * v^2 / amp           */
    double pcshift;   /* transition advance per precomp code, bits    */
    double lead;      /* read gate rise before the preamble, bits     */
    double lag;       /* read gate fall after the postamble, bits     */
    double gap;       /* medium between fragments, bits               */
    double wedge;     /* medium taken by a servo wedge, bits          */
    double idle;      /* medium before a command's first fragment     */
    int    wedge_every; /* sectors between wedges of a read or write, 0 none */
    int    noise;     /* 0 turns every noise and jitter source off    */
    int    perp;      /* 1 arctangent transitions, 0 Lorentzian pulses */
    int    pre_fund;  /* 1 plays the preamble's fundamental alone     */
    uint64_t seed;
} kkp_chan_cfg_t;

void kkp_chan_defaults(kkp_chan_cfg_t *cfg);

typedef struct {
    double pos;  /* track position, bits */
    double amp;  /* +1 or -1             */
} kkp_trans_t;

typedef struct {
    double start;     /* position of bit 0, bits                */
    double length;    /* bits                                   */
    double amplitude; /* volts                                  */
} kkp_asperity_t;

/* Readback of a transition list at one track position (volts, before
 * asymmetry, DC, asperities and noise). first is advanced past the
 * transitions that are too far behind to matter, and level (start at -1)
 * keeps the medium level they left behind. */
double kkp_chan_signal(const kkp_chan_cfg_t *cfg, const kkp_trans_t *trans, int count,
                       int *first, double *level, double pos);
double kkp_chan_sigma(const kkp_chan_cfg_t *cfg, double ratio, int reader);
int kkp_chan_adc(double volts);
double kkp_chan_asperity(const kkp_asperity_t *asp, double pos);

/* Readback of a 2T preamble alone at a position into it (bits from its
 * first transition, which rises), with every harmonic above the fundamental
 * taken out. kkp_chan_pre_pattern gives the pattern itself as the channel
 * plays it, from level 0. */
double kkp_chan_pre_fundamental(const kkp_chan_cfg_t *cfg, double into);
double kkp_chan_pre_pattern(const kkp_chan_cfg_t *cfg, double into);

/* Fundamental less pattern where the preamble reaches, else 0 */
double kkp_chan_pre_change(const kkp_chan_cfg_t *cfg, double into);

#ifdef __cplusplus
}
#endif

#endif
