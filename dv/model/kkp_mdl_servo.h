/* ============================================================================
 * kkp_mdl_servo.h : servo wedge channel and demodulator prediction
 * ============================================================================ */
#ifndef KKP_MDL_SERVO_H
#define KKP_MDL_SERVO_H

#ifdef __cplusplus
extern "C" {
#endif

#include <stdint.h>

#include "kkp_mdl.h"

/* ---------------------------------------------------------------------------
 * Registers
 * ------------------------------------------------------------------------- */
#define KKP_REG_SV_SAM     0x070
#define KKP_REG_SV_WIN     0x074
#define KKP_REG_SV_FMT     0x078
#define KKP_REG_SV_BURST   0x07C
#define KKP_REG_SV_RRO     0x090
#define KKP_REG_SV_RWIN    0x094
#define KKP_REG_SV_RMARK   0x098

#define KKP_SV_SAM_RESET   0x096046F8u
#define KKP_SV_WIN_RESET   0x01FF017Fu
#define KKP_SV_FMT_RESET   0x10040110u
#define KKP_SV_BURST_RESET 0x05040111u
#define KKP_SV_RRO_RESET   0x04B00C00u
#define KKP_SV_RWIN_RESET  0x02A00280u
#define KKP_SV_RMARK_RESET 0x000000E4u

/* Latency from the named sample to the result word, cycles */
#define KKP_SV_LAT_FOUND    33
#define KKP_SV_LAT_MISSING  26
#define KKP_SV_LAT_RRO      11
#define KKP_SV_LAT_RRO_NONE 11
#define KKP_SV_LAT_RRO_GATE 11

/* How an RRO word was formed */
#define KKP_SV_RRO_DECODED 0 /* RRO mark found, values decided            */
#define KKP_SV_RRO_NO_MARK 1 /* no RRO crossing in the RRO window         */
#define KKP_SV_RRO_GATE    2 /* servo gate low before the field's end     */
#define KKP_SV_RRO_MISSING 3 /* servo mark missing                        */

/* What the servo writer recorded after burst D */
#define KKP_SV_REC_FIELDS  0x1 /* pad, RRO mark and values                */
#define KKP_SV_REC_ERASED  0x2 /* RRO mark left erased                    */
#define KKP_SV_REC_PAR_RD  0x4 /* read value with the wrong parity bit    */
#define KKP_SV_REC_PAR_WR  0x8 /* write value with the wrong parity bit   */

typedef struct {
    uint32_t sam;
    uint32_t win;
    uint32_t fmt;
    uint32_t burst;
    uint32_t rro;
    uint32_t rwin;
    uint32_t rmark;
} kkp_sv_regs_t;

typedef struct {
    int pattern;
    int threshold;
    int start;      /* WS   */
    int end;        /* WE   */
    int gray_bits;  /* G    */
    int period;     /* P    */
    int step;       /* e    */
    int conf_thr;
    int gain;
    int offset;     /* BOFF */
    int length;     /* BLEN */
    int spacing;    /* BSP  */
    int rro_enable;
    int rro_bits;   /* B    */
    int rro_threshold;
    int rro_start;  /* RS   */
    int rro_end;    /* RE   */
    int rro_pattern;
} kkp_sv_fmt_t;

void kkp_sv_fields(const kkp_sv_regs_t *regs, kkp_sv_fmt_t *fmt);

/* ---------------------------------------------------------------------------
 * Commands and results
 * ------------------------------------------------------------------------- */
typedef struct {
    int            wedge;
    int            track;     /* track ID recorded under the reader's centre  */
    double         pos;       /* off-track position, tracks, toward track + 1 */
    double         width;     /* reader width, tracks                         */
    double         shift;     /* pattern later than nominal, samples          */
    int            mark;      /* 0 records preamble in place of the mark      */
    kkp_asperity_t asp;       /* wedge samples                                */
    int            recorded;  /* KKP_SV_REC_* flags                           */
    int            rro_read;  /* recorded values, within B bits               */
    int            rro_write;
    int            drop;      /* wedge sample whose cycle has the gate low, -1 */
    kkp_sv_regs_t  regs;      /* as the script left them at the command       */
} kkp_sv_cmd_t;

typedef struct {
    int       index;       /* script command index                          */
    int       wedge;
    int       track;
    double    pos;
    int       found;
    long long gate_cycle;  /* model cycle of wedge sample 0                 */
    long long named_cycle; /* model cycle of burst D's last sample or of WE */
    long long due_cycle;
    uint64_t  word;
    uint64_t  mask;

    /* RRO word, present when the latched SV_RRO.ENABLE is set */
    int       rro;
    int       rro_outcome;     /* KKP_SV_RRO_*                              */
    long long rro_named_cycle; /* field's or window's last sample, gate low */
    long long rro_due_cycle;
    uint64_t  rro_word;
    int       recorded;
    int       rro_read;        /* recorded values, sign-extended from B bits */
    int       rro_write;
} kkp_sv_result_t;

typedef struct kkp_sv kkp_sv_t;

kkp_sv_t *kkp_sv_new(int readers, int lanes);
void kkp_sv_free(kkp_sv_t *sv);

/* A register write of the script; returns 1 when it is a servo register */
int kkp_sv_reg(kkp_sv_t *sv, uint32_t address, uint32_t value);

/* A servo command of the script, in script order, with the registers as
 * they stand. Returns -1 when a recorded RRO value does not fit SV_RRO.BITS. */
int kkp_sv_add(kkp_sv_t *sv, int index, kkp_sv_cmd_t *cmd);

/* Script index of the next servo command to play, -1 when none is left */
int kkp_sv_next(const kkp_sv_t *sv);
int kkp_sv_served(const kkp_sv_t *sv, int index);

/* Data bits a wedge needs between two fragments at a ratio */
double kkp_sv_span_bits(const kkp_sv_t *sv, const kkp_chan_cfg_t *cfg, double ratio);

/* ---------------------------------------------------------------------------
 * Wedge windows of a read or write time line
 * ------------------------------------------------------------------------- */
void kkp_sv_windows_clear(kkp_sv_t *sv);
void kkp_sv_window_add(kkp_sv_t *sv, double start, double end);

/* True once per window, in the first cycle whose position reaches it */
int kkp_sv_window_enter(kkp_sv_t *sv, double pos, double advance, int lanes);

/* ---------------------------------------------------------------------------
 * Playing a wedge
 * ------------------------------------------------------------------------- */
void kkp_sv_start(kkp_sv_t *sv, const kkp_chan_cfg_t *cfg, double ratio, long long cycle);
int kkp_sv_playing(const kkp_sv_t *sv);

/* Readback of the cycle being stepped (volts before DC and noise). Reader 0
 * lane 0 must come first in every cycle. */
double kkp_sv_volts(kkp_sv_t *sv, int reader, int lane);
int kkp_sv_gate(const kkp_sv_t *sv);

/* Close the cycle with reader 0's ADC samples. Returns 1 when the wedge's
 * result was formed in this cycle. */
int kkp_sv_capture(kkp_sv_t *sv, const int *samples, long long cycle, kkp_sv_result_t *res);

/* ---------------------------------------------------------------------------
 * Demodulator prediction
 * ------------------------------------------------------------------------- */
typedef struct {
    int      found;
    int      mark;         /* p, sample of the mark's last sample           */
    int      named;        /* burst D's last sample, or WE when missing     */
    int      dc;
    uint32_t gray;
    uint32_t track;
    int      weakest;      /* smallest |g_i|                                */
    int      confidence;
    long long burst_i[4];
    long long burst_q[4];
    long long amplitude[4];
    int      pes;
    int      flags;

    /* RRO field */
    int      rro_outcome;  /* KKP_SV_RRO_*, -1 with the fields disabled     */
    int      rro_mark;     /* q                                             */
    int      rro_named;    /* q + 32 (B + 1), p + RE, or -1                 */
    uint64_t rro_bits;     /* u_0 in bit 2B + 1                             */
    int      rro_weakest;  /* smallest |h_i|                                */
    int      rro_read;
    int      rro_write;
    int      rro_confidence;
    int      rro_flags;
} kkp_sv_demod_t;

/* Samples from sample 0 that a wedge's demodulation may read */
int kkp_sv_samples_needed(const kkp_sv_fmt_t *fmt);

/* Bit-true demodulation of reader 0's samples from sample 0 */
void kkp_sv_demod(const int *samples, int count, int lanes, const kkp_sv_fmt_t *fmt,
                  kkp_sv_demod_t *out);

/* As kkp_sv_demod, with the servo gate low from cycle fall on, counted from
 * the cycle of sample 0 (-1 when it stays high). Only cycles after the
 * wedge's start, from 2 on, can end the RRO field. */
void kkp_sv_demod_gate(const int *samples, int count, int lanes, const kkp_sv_fmt_t *fmt,
                       int fall, kkp_sv_demod_t *out);

uint64_t kkp_sv_word(int wedge, const kkp_sv_demod_t *d);
uint64_t kkp_sv_rro_word(int wedge, const kkp_sv_demod_t *d);

/* Value of the low B bits of v as a B-bit two's complement number */
int kkp_sv_sign_extend(int v, int bits);

#ifdef __cplusplus
}
#endif

#endif
