/* ============================================================================
 * kkp_mdl_read.c : bit-true front end, timing recovery, equalizer, detector
 * ============================================================================ */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kkp_mdl_read.h"

#define EXT_RING   8192
#define BAUD_RING  256
#define RING_MASK  (RD_RING - 1)
#define EXT_MASK   (EXT_RING - 1)
#define BAUD_MASK  (BAUD_RING - 1)
#define ONE22      (1ll << 22)

/* ---------------------------------------------------------------------------
 * Integer helpers
 * ------------------------------------------------------------------------- */
static int64_t asr(int64_t value, int shift)
{
    if (shift <= 0)
        return value;
    if (value >= 0)
        return value >> shift;
    return -((-value - 1) >> shift) - 1;
}

static int64_t sat(int64_t value, int bits)
{
    int64_t high = (1ll << (bits - 1)) - 1;
    int64_t low = -(1ll << (bits - 1));

    return value > high ? high : (value < low ? low : value);
}

static int64_t clamp(int64_t value, int64_t low, int64_t high)
{
    return value > high ? high : (value < low ? low : value);
}

static int64_t round_s(int64_t value, int shift)
{
    return shift == 0 ? value : asr(value + (1ll << (shift - 1)), shift);
}

static int sext(uint32_t value, int bits)
{
    value &= (1u << bits) - 1u;
    return (value >> (bits - 1)) ? (int)value - (1 << bits) : (int)value;
}

static uint32_t field(uint32_t value, int lsb, int width)
{
    return (value >> lsb) & ((1u << width) - 1u);
}

static uint32_t zone_field(const uint32_t *zone, int lsb, int width)
{
    uint32_t value = 0;
    int k;

    for (k = 0; k < width; k++)
        value |= ((zone[(lsb + k) / 32] >> ((lsb + k) % 32)) & 1u) << k;
    return value;
}

/* ---------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */
typedef struct {
    int     x[RD_READERS][RD_LANES];
    int     gate;
    int     first;
    int     sof;
    int     eof;
    int64_t frag;          /* fragment of the block, counted from 0 after reset */
    int     era[RD_READERS][RD_LANES];
    int     x1[RD_READERS][RD_LANES];
    int     x2[RD_READERS][RD_LANES];
    int64_t p[RD_READERS][RD_LANES];
} fe_block_t;

#define ACQ_WIN 11  /* windows on a grid of 16 bits */

typedef struct {
    /* accumulation */
    int64_t start;         /* global sample number of fragment sample 0 */
    int     active;
    int64_t i_sum[RD_READERS][ACQ_WIN];
    int64_t q_sum[RD_READERS][ACQ_WIN];
    int64_t x_sum[RD_READERS][ACQ_WIN];
    int64_t c_sum[RD_READERS][ACQ_WIN];
    int64_t s_sum[RD_READERS][ACQ_WIN];
    int     flag[RD_READERS][ACQ_WIN];
    int64_t w[ACQ_WIN];                /* grid starts, reader 0's windows */
    int64_t wr[RD_READERS][ACQ_WIN];   /* each reader's own window starts */
    int64_t wd;                        /* reader 1's move in whole samples */
    int64_t finish_at;
    int64_t ratio;
    int64_t step;
    int     done;
    int     first;
    int     last;
    int     set;
    int     dropped;
    int     integ_ok;
    int     lead;          /* reader whose windows set the set and phase */
    int     phase;         /* phase window, -1 none */
    int64_t centre;        /* phase window centre, samples from sof */
    /* results, nominal from the raw tap's sof */
    int     dc[RD_READERS];
    int     dc_ok[RD_READERS];
    int     gain[RD_READERS];
    int     gain_ok[RD_READERS];
    int64_t pos;
    int64_t integ_load;
    int64_t s_load;
} acq_t;

#define SD_MAX    40960
#define SD_FRAGS  64    /* soft-detector fragments in flight */
#define LOAD_RING 64    /* load records of fragments in flight */
#define CMDQ_SIZE 256   /* equalizer command entries in flight */

typedef struct {
    int     *y;
    int     *era;
    int     *llr;
    int      room;
    int      count;
    int      eof;
    int      windows;
    int      groups;      /* LLR groups still to leave */
    int      tgt[3];
    uint32_t np[9];
} sd_frag_t;

/* Loads of the next fragment to be taken, held while none is waiting */
typedef struct {
    int64_t pos;
    int64_t s_load;
    int64_t step;
    int     lead;
    int     nominal;
} next_load_t;

typedef struct {
    int valid;
    int slot;
    int start;
    int cnt;
    int sof;
    int eof;
} sd_group_t;

struct rd_chain {
    int        readers;
    int        lanes;
    int        dly;
    int64_t    cycle;

    /* front end */
    fe_block_t blk[RD_RING];
    int        ta_hist[RD_READERS][8];
    int64_t    last_hit[RD_READERS];
    uint8_t    ext[RD_READERS][EXT_RING];
    int        prev_gate;
    int64_t    dc[RD_READERS];
    int64_t    g[RD_READERS];
    int64_t    bl[RD_READERS];
    int64_t    dsum[RD_READERS];
    rd_fe_t    fe[RD_RING];

    /* timing recovery */
    acq_t      rec[LOAD_RING]; /* per-fragment load records, by fragment number */
    int64_t    rec_made;      /* raw sofs seen */
    int64_t    rec_taken;     /* fe_sof_next seen */
    int64_t    rec_open;      /* record whose windows are open, -1 none */
    int64_t    frag_seq;      /* fragments started at the R stage */
    next_load_t next;
    rd_count_t count;
    int64_t    P;
    int64_t    L;
    int64_t    b[RD_READERS]; /* skew offsets */
    int64_t    integ;
    int64_t    S;
    int64_t    Sr;            /* zone step at the raw tap's sof */
    int64_t    Sf;            /* zone step of the fragment on fe_smp */
    int64_t    mul[RD_LANES + 1];
    int64_t    e_mm;
    int64_t    warm;          /* integrator at the end of the last fragment */
    int        warm_ok;
    int        sync_seen;     /* sm_align since ld_sof */
    int        warm_go;       /* warm start pending in this fragment */
    int64_t    warm_at;       /* fragment cycle of the warm start */
    int64_t    frag_cycle;    /* cycles since fe_sof */
    int64_t    est_integ;     /* estimate latched with the loads */
    int        est_ok;
    int        nco_new;       /* fragments taken at fe_sof_next less ld_sof seen */
    int        gerr;
    int        berr;
    int        trk;
    int        armed;
    int64_t    ld_index;
    int        hist_a[3];     /* a of bauds m-1, m-2, m-3 */
    int        hist_yg[3];    /* yg of baud m-1 */
    int        hist_era;
    int        pos_cnt[RD_RING];
    int64_t    pos[RD_RING][RD_LANES];
    int        smp_hist[RD_READERS][16 + RD_LANES];
    int        era_hist[RD_READERS][16 + RD_LANES];
    int        bd_in_frag;
    int        bd_sent;
    int        bd_sof_cmd;
    rd_bd_t    bd[RD_RING];

    /* equalizer */
    int64_t    baud_count;
    int        x_hist[RD_READERS][BAUD_RING];
    int        xera_hist[BAUD_RING];
    int        w[RD_READERS][12];  /* tap accumulators W, LSB 2^-24 */
    int        g0;
    int        v1;                 /* target accumulators V1, V2, LSB 2^-23 */
    int        v2;
    int        freeze;
    uint32_t   cmdq[CMDQ_SIZE][8]; /* command entries from the first gate */
    int64_t    cmdq_head;
    int64_t    cmdq_tail;
    int        eq_gate_prev;
    int64_t    last_load;
    int        lms_pos;
    int64_t    grad_w[RD_RING][RD_READERS][12];
    int64_t    grad_v[RD_RING][2];
    int        grad_any[RD_RING];
    int        dec_hist[4];   /* decisions n-1, n-2 of the decision stream */
    int        mse_count;
    int64_t    mse_sum;
    int64_t    mse_at;
    int        mse_value;
    int64_t    ld_baud_base;
    int        tgt_snap[3];
    int        tgt_at[RD_RING][3];
    rd_eq_t    eq[RD_RING];

    /* loop detector */
    int64_t    eq_count;
    int        y_hist[BAUD_RING];
    int        yera_hist[BAUD_RING];
    int        ld_a[2];       /* output decisions n-1, n-2 */
    rd_ld_t    ld[RD_RING];

    /* gearbox */
    int        held;
    int        held_smp[2 * RD_LANES];
    int        held_dec[2 * RD_LANES];
    int        held_era[2 * RD_LANES];
    int        held_sof;
    int        held_sof_cmd;
    int        flush_next;
    rd_pk_t    pk[RD_RING];

    /* sync-mark detector */
    int        sm_phase;
    int64_t    sm_first;
    int64_t    sm_p;
    int        sm_run;
    int        sm_track_done;
    uint8_t    sm_dec[2048];
    int        sm_align_idx;
    int        sm_align_rec;
    int64_t    sm_base;
    int64_t    sm_total;
    int64_t    sm_next;
    rd_sm_t    sm[RD_RING];

    /* soft detector */
    int        sd_open;
    int64_t    sd_seq;         /* fragments latched at pk_sof */
    int64_t    sd_last_sof;
    sd_frag_t  sdf[SD_FRAGS];
    sd_group_t sd_group[RD_RING];
    rd_sd_t    sd[RD_RING];
};

/* ---------------------------------------------------------------------------
 * Tables
 * ------------------------------------------------------------------------- */
static int interp[64][6];
static int interp_ready;
#define BASIS 256   /* entries of the DFT basis tables */

static int cos_tab[BASIS];
static int sin_tab[BASIS];

static double sinc(double v)
{
    double x = 3.14159265358979323846 * v;

    return fabs(v) < 1e-12 ? 1.0 : sin(x) / x;
}

static double round_half_away(double v)
{
    return v >= 0.0 ? floor(v + 0.5) : -floor(-v + 0.5);
}

static void make_tables(void)
{
    int f;
    int t;
    int k;

    if (interp_ready)
        return;
    for (f = 0; f < 64; f++) {
        int sum = 0;
        int largest = 0;

        for (t = 0; t < 6; t++) {
            double v = t - 2 - f / 64.0;

            interp[f][t] = (int)round_half_away(256.0 * sinc(v) * sinc(v / 3.0));
            sum += interp[f][t];
            if (interp[f][t] > interp[f][largest])
                largest = t;
        }
        interp[f][largest] += 256 - sum;
    }
    for (k = 0; k < BASIS; k++) {
        cos_tab[k] = (int)round_half_away(127.0 * cos(6.283185307179586 * k / BASIS));
        sin_tab[k] = (int)round_half_away(127.0 * sin(6.283185307179586 * k / BASIS));
    }
    interp_ready = 1;
}

/* ---------------------------------------------------------------------------
 * Life
 * ------------------------------------------------------------------------- */
rd_chain_t *rd_new(int readers, int lanes)
{
    rd_chain_t *rd = (rd_chain_t *)calloc(1, sizeof *rd);
    int r;
    int k;

    if (!rd)
        return NULL;
    make_tables();
    rd->readers = readers;
    rd->lanes = lanes;
    rd->dly = 2 * 192 / lanes + 48;
    for (r = 0; r < RD_READERS; r++) {
        rd->g[r] = 1 << 16;
        rd->last_hit[r] = -1000000;
    }
    rd->P = 3 * ONE22;
    rd->L = 3 * ONE22;
    rd->S = ONE22 + (1 << 14);
    rd->Sr = 1ll << 23;
    rd->Sf = 1ll << 23;
    rd->rec_open = -1;
    rd->next.pos = 3 * ONE22;
    rd->next.s_load = ONE22 + (1 << 14);
    rd->next.step = 1ll << 23;
    rd->next.nominal = 1;
    rd->count.pk_sof_gap = 1ll << 40;
    rd->sd_last_sof = -(1ll << 40);
    rd->hist_era = 1;
    for (k = 0; k <= RD_LANES; k++)
        rd->mul[k] = k * ONE22;
    rd->hist_a[0] = rd->hist_a[1] = rd->hist_a[2] = -1;
    for (k = 0; k < 4; k++)
        rd->dec_hist[k] = -1;
    rd->ld_a[0] = rd->ld_a[1] = -1;
    rd->last_load = -1000;
    rd->mse_at = -1;
    rd->ld_baud_base = -8;
    return rd;
}

void rd_free(rd_chain_t *rd)
{
    int k;

    if (!rd)
        return;
    for (k = 0; k < SD_FRAGS; k++) {
        free(rd->sdf[k].y);
        free(rd->sdf[k].era);
        free(rd->sdf[k].llr);
    }
    free(rd);
}

/* A queue that the interface's rules keep from overflowing has overflowed, so
 * the model can no longer predict the streams. */
static void rd_fatal(const char *what)
{
    fprintf(stderr, "kkp_mdl_read: %s\n", what);
    abort();
}

#define AT(ring, cycle) (&(ring)[(cycle) & RING_MASK])

const rd_fe_t *rd_fe(const rd_chain_t *rd) { return AT(rd->fe, rd->cycle - 1); }
const rd_bd_t *rd_bd(const rd_chain_t *rd) { return AT(rd->bd, rd->cycle - 1); }
const rd_eq_t *rd_eq(const rd_chain_t *rd) { return AT(rd->eq, rd->cycle - 1); }
const rd_ld_t *rd_ld(const rd_chain_t *rd) { return AT(rd->ld, rd->cycle - 1); }
const rd_pk_t *rd_pk(const rd_chain_t *rd) { return AT(rd->pk, rd->cycle - 1); }
const rd_sm_t *rd_sm(const rd_chain_t *rd) { return AT(rd->sm, rd->cycle - 1); }
const rd_sd_t *rd_sd(const rd_chain_t *rd) { return AT(rd->sd, rd->cycle - 1); }

/* ---------------------------------------------------------------------------
 * Acquisition estimator
 * ------------------------------------------------------------------------- */
static void cordic(int64_t i_in, int64_t q_in, int64_t *magnitude, int *angle)
{
    static const int table[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
    int64_t x;
    int64_t y;
    int a;
    int i;

    if (i_in >= 0) {
        x = i_in;
        y = q_in;
        a = 0;
    } else {
        x = -i_in;
        y = -q_in;
        a = 1 << 15;
    }
    x = sat(x, 23);
    y = sat(y, 23);
    for (i = 0; i < 14; i++) {
        int64_t xs = asr(x, i);
        int64_t ys = asr(y, i);

        if (y >= 0) {
            x = x + ys;
            y = y - xs;
            a += table[i];
        } else {
            x = x - ys;
            y = y + xs;
            a -= table[i];
        }
        x = sat(x, 23);
        y = sat(y, 23);
        a &= 0xFFFF;
    }
    *magnitude = x;
    *angle = a;
}

static int leading_one(int64_t value)
{
    int e = -1;

    while (value > 0) {
        value >>= 1;
        e++;
    }
    return e;
}

/* 16-bit signed value of an angle difference */
static int wrap16(int64_t value)
{
    return sext((uint32_t)(value & 0xFFFF), 16);
}

/* Reciprocal from the gain table: 1 / v is rcp * 2^-(e + 15) */
static int64_t rcp(int64_t v, int *e)
{
    int lead = leading_one(v);
    int j = (int)(((v << 6) >> lead) & 63);

    *e = lead;
    return (int64_t)round_half_away(32768.0 / (1.0 + (j + 0.5) / 64.0));
}

/* Moments of one reader's window set */
typedef struct {
    int64_t s0, s1, s2, t0, t1;
} moments_t;

static void moments_add(moments_t *m, int64_t w, int64_t x, int64_t psi, int sign)
{
    m->s0 += sign * w;
    m->s1 += sign * w * x;
    m->s2 += sign * w * x * x;
    m->t0 += sign * w * psi;
    m->t1 += sign * w * x * psi;
}

/* Common slope of the readers' fits, turns per sample with LSB 2^-31 */
static int fit_slope(const moments_t *m, int readers, const int *used, int64_t *bq)
{
    __int128 n = 0;
    __int128 d = 0;
    __int128 prod;
    int64_t r_d;
    int e;
    int r;

    for (r = 0; r < readers; r++)
        if (used[r]) {
            n += (__int128)m[r].s0 * m[r].t1 - (__int128)m[r].s1 * m[r].t0;
            d += (__int128)m[r].s0 * m[r].s2 - (__int128)m[r].s1 * m[r].s1;
        }
    if (d <= 0) {
        *bq = 0;
        return 0;
    }
    r_d = rcp((int64_t)d, &e);
    prod = n * r_d;
    prod = prod >> e; /* arithmetic on a signed __int128 */
    if (prod > 2147483647)
        prod = 2147483647;
    if (prod < -2147483647 - 1)
        prod = -2147483647 - 1;
    *bq = (int64_t)prod;
    return 1;
}

/* Exchange the two readers' window sums and flags, or their loads. */
static void swap64(int64_t *a, int64_t *b, int n)
{
    int k;

    for (k = 0; k < n; k++) {
        int64_t t = a[k];

        a[k] = b[k];
        b[k] = t;
    }
}

static void swap_int(int *a, int *b, int n)
{
    int k;

    for (k = 0; k < n; k++) {
        int t = a[k];

        a[k] = b[k];
        b[k] = t;
    }
}

static void acq_swap_sums(acq_t *a)
{
    swap64(a->i_sum[0], a->i_sum[1], ACQ_WIN);
    swap64(a->q_sum[0], a->q_sum[1], ACQ_WIN);
    swap64(a->x_sum[0], a->x_sum[1], ACQ_WIN);
    swap64(a->c_sum[0], a->c_sum[1], ACQ_WIN);
    swap64(a->s_sum[0], a->s_sum[1], ACQ_WIN);
    swap64(a->wr[0], a->wr[1], ACQ_WIN);
    swap_int(a->flag[0], a->flag[1], ACQ_WIN);
}

static void acq_finish_lead(rd_chain_t *rd, const rd_cfg_t *cfg, acq_t *a);

static void acq_vectors(const acq_t *a, int readers, int64_t mag[][ACQ_WIN],
                        int theta[][ACQ_WIN])
{
    int r;
    int k;

    for (r = 0; r < readers; r++)
        for (k = 0; k < ACQ_WIN; k++) {
            int64_t i1 = a->i_sum[r][k] - asr(a->x_sum[r][k] * a->c_sum[r][k], 5);
            int64_t q1 = a->q_sum[r][k] + asr(a->x_sum[r][k] * a->s_sum[r][k], 5);

            cordic(sat(i1, 21), sat(q1, 21), &mag[r][k], &theta[r][k]);
        }
}

/* Reader 1 leads with more clean guaranteed windows, or, on a tie of one or
 * none, with the larger set that it would form by magnitude. The estimate then
 * runs on the exchanged readers, and the per-reader loads are exchanged back. */
static void acq_finish(rd_chain_t *rd, const rd_cfg_t *cfg, acq_t *a)
{
    int64_t mag[RD_READERS][ACQ_WIN];
    int theta[RD_READERS][ACQ_WIN];
    int guaranteed[RD_READERS] = {0};
    int size[RD_READERS] = {0};
    int lead = 0;
    int r;
    int k;

    acq_vectors(a, rd->readers, mag, theta);
    for (r = 0; r < rd->readers; r++) {
        int64_t mref = 0;
        int base = 0;

        for (k = 4; k <= 6; k++)
            if (!a->flag[r][k]) {
                guaranteed[r]++;
                if (mag[r][k] >= 64) {
                    mref = mag[r][k];
                    base++;
                }
            }
        if (base != 1) {
            mref = 0;
            for (k = 0; k < ACQ_WIN; k++)
                if (!a->flag[r][k] && mag[r][k] > mref)
                    mref = mag[r][k];
        }
        for (k = 0; k < ACQ_WIN; k++)
            if (!a->flag[r][k] && mag[r][k] >= 64 && mag[r][k] >= mref - (mref >> 4))
                size[r]++;
    }
    if (rd->readers > 1)
        lead = guaranteed[1] > guaranteed[0] ||
               (guaranteed[0] == guaranteed[1] && guaranteed[0] <= 1 && size[1] > size[0]);

    if (lead)
        acq_swap_sums(a);
    acq_finish_lead(rd, cfg, a);
    a->lead = lead;
    if (lead) {
        acq_swap_sums(a);
        swap_int(&a->dc[0], &a->dc[1], 1);
        swap_int(&a->dc_ok[0], &a->dc_ok[1], 1);
        swap_int(&a->gain[0], &a->gain[1], 1);
        swap_int(&a->gain_ok[0], &a->gain_ok[1], 1);
    }
}

/* Gain and DC loads of reader r from a magnitude and twice a window sum */
static void acq_gain_dc(acq_t *a, int r, int64_t mr, int64_t sx2, int pref)
{
    a->dc_ok[r] = 1;
    a->dc[r] = (int)sat(sx2, 14);
    a->gain_ok[r] = 0;
    if (pref != 0 && mr >= 64) {
        int e = leading_one(mr);
        int j = (int)((mr >> (e - 6)) & 63);
        int64_t recip = (int64_t)round_half_away(32768.0 / (1.0 + (j + 0.5) / 64.0));
        int64_t gain = ((int64_t)pref * recip * 13385) >> (e + 7);

        a->gain[r] = (int)(gain > 65535 ? 65535 : gain);
        a->gain_ok[r] = 1;
    }
}

static void acq_finish_lead(rd_chain_t *rd, const rd_cfg_t *cfg, acq_t *a)
{
    int64_t mag[RD_READERS][ACQ_WIN];
    int theta[RD_READERS][ACQ_WIN];
    int in_set[RD_READERS][ACQ_WIN];
    int anchor[RD_READERS];
    int count[RD_READERS];
    int used[RD_READERS] = {0};
    moments_t mom[RD_READERS];
    int pref = (int)field(cfg->fe_cfg, 16, 9);
    int guaranteed[3] = {4, 5, 6};
    int lo = -1;
    int hi = -1;
    int nb = 0;
    int64_t mref = 0;
    int ref_win = 0;
    int set_size;
    int64_t bq;
    int valid;
    int sh;
    int phase_win = -1;
    int r;
    int k;

    acq_vectors(a, rd->readers, mag, theta);

    /* gain and DC from the reader's own guaranteed windows */
    for (r = 0; r < rd->readers; r++) {
        int c4 = !a->flag[r][4];
        int c5 = !a->flag[r][5];
        int c6 = !a->flag[r][6];

        a->dc_ok[r] = 0;
        a->gain_ok[r] = 0;
        if (c4 && c6) {
            acq_gain_dc(a, r, (mag[r][4] + mag[r][6]) >> 1, a->x_sum[r][4] + a->x_sum[r][6], pref);
        } else if (c4 || c5 || c6) {
            k = c6 ? 6 : (c4 ? 4 : 5);
            acq_gain_dc(a, r, mag[r][k], 2 * a->x_sum[r][k], pref);
        }
    }

    /* reader 0's window set */
    memset(in_set, 0, sizeof in_set);
    for (k = 0; k < 3; k++) {
        int g = guaranteed[k];

        if (!a->flag[0][g] && mag[0][g] >= 64) {
            in_set[0][g] = 1;
            if (lo < 0)
                lo = g;
            hi = g;
            if (nb == 0 || mag[0][g] < mref)
                mref = mag[0][g];
            nb++;
        }
    }
    if (nb == 0)
        for (k = 0; k < ACQ_WIN; k++)
            if (!a->flag[0][k] && mag[0][k] > mref) {
                mref = mag[0][k];
                ref_win = k;
            }
    for (k = 0; k < ACQ_WIN; k++) {
        if (in_set[0][k] || a->flag[0][k] || mag[0][k] < 64)
            continue;
        if (nb >= 2) {
            int64_t d = asr(wrap16(theta[0][hi] - theta[0][lo]), hi - lo - 1);
            int dev = wrap16(theta[0][k] - theta[0][lo] - (int64_t)(k - lo) * d);

            in_set[0][k] = mag[0][k] >= mref - (mref >> 2) && dev >= -4096 && dev <= 4096;
        } else {
            in_set[0][k] = mag[0][k] >= mref - (mref >> 4);
        }
    }
    for (r = 1; r < rd->readers; r++)
        for (k = 0; k < ACQ_WIN; k++)
            in_set[r][k] = in_set[0][k] && !a->flag[r][k];

    /* reference window in place of lost guaranteed windows */
    set_size = 0;
    for (k = 0; k < ACQ_WIN; k++)
        set_size += in_set[0][k];
    if (nb == 0 && set_size >= 2)
        for (r = 0; r < rd->readers; r++)
            if (!a->dc_ok[r] && !a->flag[r][ref_win])
                acq_gain_dc(a, r, mag[r][ref_win], 2 * a->x_sum[r][ref_win], pref);

    /* moments of each reader's fit */
    sh = leading_one(mref) - 7;
    if (sh < 0)
        sh = 0;
    memset(mom, 0, sizeof mom);
    for (r = 0; r < rd->readers; r++) {
        anchor[r] = -1;
        count[r] = 0;
        for (k = 0; k < ACQ_WIN; k++) {
            int64_t w;

            if (!in_set[r][k])
                continue;
            if (anchor[r] < 0)
                anchor[r] = k;
            w = mag[r][k] >> sh;
            if (w > 255)
                w = 255;
            moments_add(&mom[r], w, a->w[k] - a->w[anchor[r]],
                        wrap16(theta[r][k] - theta[r][anchor[r]]), 1);
            count[r]++;
        }
        used[r] = count[r] >= 2;
    }

    /* fit over the whole set, and over the set less either end window */
    valid = fit_slope(mom, rd->readers, used, &bq);
    a->dropped = -1;
    if (valid && count[0] >= 3) {
        int ends[2];
        moments_t mom_e[2][RD_READERS];
        int used_e[2][RD_READERS];
        int64_t bq_e[2];
        int64_t dep[2];
        int out[2];
        int pick = -1;
        int e;

        ends[0] = anchor[0];
        ends[1] = anchor[0];
        for (k = 0; k < ACQ_WIN; k++)
            if (in_set[0][k])
                ends[1] = k;
        for (e = 0; e < 2; e++) {
            int win = ends[e];
            int64_t x = a->w[win] - a->w[anchor[0]];
            int64_t psi = wrap16(theta[0][win] - theta[0][anchor[0]]);
            const moments_t *m0 = &mom_e[e][0];

            for (r = 0; r < rd->readers; r++) {
                mom_e[e][r] = mom[r];
                used_e[e][r] = used[r];
                if (in_set[r][win]) {
                    int64_t w = mag[r][win] >> sh;

                    if (w > 255)
                        w = 255;
                    moments_add(&mom_e[e][r], w, a->w[win] - a->w[anchor[r]],
                                wrap16(theta[r][win] - theta[r][anchor[r]]), -1);
                    used_e[e][r] = count[r] - 1 >= 2;
                }
            }
            fit_slope(mom_e[e], rd->readers, used_e[e], &bq_e[e]);
            dep[e] = m0->s0 * psi - m0->t0 - asr(bq_e[e] * (m0->s0 * x - m0->s1), 15);
            if (dep[e] < 0)
                dep[e] = -dep[e];
            out[e] = dep[e] > (m0->s0 << 10);
        }
        if (out[0] && out[1])
            pick = dep[0] * mom_e[1][0].s0 >= dep[1] * mom_e[0][0].s0 ? 0 : 1;
        else if (out[0])
            pick = 0;
        else if (out[1])
            pick = 1;
        if (pick >= 0) {
            for (r = 0; r < rd->readers; r++) {
                mom[r] = mom_e[pick][r];
                used[r] = used_e[pick][r];
                if (in_set[r][ends[pick]])
                    count[r]--;
                in_set[r][ends[pick]] = 0;
            }
            bq = bq_e[pick];
            a->dropped = ends[pick];
        }
    }

    /* frequency */
    a->integ_ok = valid;
    a->integ_load = 0;
    if (valid) {
        int64_t q = (a->step * a->step) >> 22;
        int64_t f = -asr(bq * q, 19);
        int64_t limit = a->step << 3;

        a->integ_load = clamp(f, -limit, limit);
    }
    a->s_load = a->step + asr(a->integ_load, 10);
    if (a->s_load < ONE22 + (1 << 14))
        a->s_load = ONE22 + (1 << 14);

    /* zero phase from the lead's fitted line at its highest guaranteed window,
     * or at its highest window when the set holds no guaranteed one */
    a->last = -1;
    for (k = 0; k < ACQ_WIN; k++)
        if (in_set[0][k]) {
            a->last = k;
            if (k >= 4 && k <= 6)
                phase_win = k;
        }
    if (phase_win < 0)
        phase_win = a->last;
    a->first = anchor[0];
    a->phase = phase_win;
    a->set = 0;
    for (k = 0; k < ACQ_WIN; k++)
        a->set |= in_set[0][k] << k;
    a->done = 1;
    if (phase_win >= 0) {
        int64_t centre = a->wr[0][phase_win] + 16;
        int64_t inc = a->ratio >> 2;
        int64_t phi = (centre * inc) & 0xFFFFFF;
        int64_t xp = a->w[phase_win] - a->w[anchor[0]];
        int64_t g = mom[0].t0 + asr(bq * (mom[0].s0 * xp - mom[0].s1), 15);
        int e_s;
        int64_t r_s = rcp(mom[0].s0, &e_s);
        int64_t m_s = (mom[0].s0 * r_s) >> e_s;
        int64_t r_n = (r_s * (65536 - m_s)) >> 15;
        int64_t angle = (theta[0][anchor[0]] + asr(g * r_n, e_s + 15)) & 0xFFFF;
        int64_t psi = (angle + (phi >> 8)) & 0xFFFF;
        int64_t u = ((1 << 15) - 4 * psi) & 0xFFFF;
        int64_t kk = (centre * a->ratio + u * 256) >> 24;
        int64_t p = centre * ONE22 + asr((u - kk * 65536) * a->s_load, 16);
        int64_t p0 = p < 0 ? p + a->s_load : p;

        a->pos = (p0 + 3 * ONE22) & ((1ll << 27) - 1);
        a->centre = centre;
    } else {
        a->pos = 3 * ONE22;
    }
}

static acq_t *acq_rec(rd_chain_t *rd, int64_t frag)
{
    return &rd->rec[frag & (LOAD_RING - 1)];
}

/* An estimate only when the raw gate is still high in the finish cycle, which
 * carries the last sample of window 10 and of its flag window */
static void acq_close(rd_chain_t *rd, const rd_cfg_t *cfg, acq_t *a, int gate)
{
    a->active = 0;
    rd->rec_open = -1;
    if (gate) {
        acq_finish(rd, cfg, a);
        rd->count.estimates++;
    } else {
        rd->count.nominal++;
    }
}

/* Accumulate the raw tap block of one cycle. */
static void acq_block(rd_chain_t *rd, const rd_cfg_t *cfg, const fe_block_t *blk,
                      int64_t block_cycle)
{
    acq_t *a;
    int64_t step = zone_field(cfg->zone, 0, 24);
    int gb = (int)field(cfg->ta_guard, 8, 5);
    int skew = sext(field(cfg->skew, 0, 9), 9);
    int lane;
    int r;
    int k;

    if (blk->sof) {
        /* a fragment still short of its finish cycle keeps its nominal loads */
        if (rd->rec_open >= 0) {
            a = acq_rec(rd, rd->rec_open);
            a->active = 0;
            rd->rec_open = -1;
            rd->count.nominal++;
        }
        if (blk->frag != rd->rec_made)
            rd_fatal("raw tap fragment out of order");
        if (rd->rec_made - rd->rec_taken >= LOAD_RING)
            rd_fatal("load records overflow");
        a = acq_rec(rd, rd->rec_made++);
        if (rd->rec_made - rd->rec_taken > rd->count.loads_peak)
            rd->count.loads_peak = (int)(rd->rec_made - rd->rec_taken);

        /* nominal loads of the fragment's own step */
        memset(a->i_sum, 0, sizeof a->i_sum);
        memset(a->q_sum, 0, sizeof a->q_sum);
        memset(a->x_sum, 0, sizeof a->x_sum);
        memset(a->c_sum, 0, sizeof a->c_sum);
        memset(a->s_sum, 0, sizeof a->s_sum);
        memset(a->flag, 0, sizeof a->flag);
        memset(a->dc_ok, 0, sizeof a->dc_ok);
        memset(a->gain_ok, 0, sizeof a->gain_ok);
        a->step = step;
        a->pos = 3 * ONE22;
        a->integ_load = 0;
        a->s_load = step;
        a->done = 0;
        a->first = -1;
        a->last = -1;
        a->phase = -1;
        a->set = 0;
        a->dropped = -1;
        a->integ_ok = 0;
        a->lead = 0;
        a->centre = 0;
        a->start = block_cycle * rd->lanes;
        /* the ratio comes with the zone entry, formed when the entry was written */
        a->active = step != 0;
        if (a->active) {
            rd->rec_open = blk->frag;
            a->ratio = ((1ll << 46) / step) & 0xFFFFFF;
            a->wd = rd->readers > 1 ? asr((int64_t)skew * step + (1ll << 27), 28) : 0;
            for (k = 0; k < ACQ_WIN; k++) {
                a->w[k] = (16 * k * step + ONE22 - 1) >> 22;
                for (r = 0; r < rd->readers; r++) {
                    a->wr[r][k] = a->w[k] + (r ? a->wd : 0);
                    /* no samples before the fragment start */
                    if (a->wr[r][k] < 0)
                        a->flag[r][k] = 1;
                }
            }
            a->finish_at = a->wr[0][ACQ_WIN - 1];
            for (r = 1; r < rd->readers; r++)
                if (a->wr[r][ACQ_WIN - 1] > a->finish_at)
                    a->finish_at = a->wr[r][ACQ_WIN - 1];
            a->finish_at += 31 + gb;
        }
    }
    if (rd->rec_open < 0)
        return;
    a = acq_rec(rd, rd->rec_open);

    for (lane = 0; lane < rd->lanes && a->active; lane++) {
        int64_t n = block_cycle * rd->lanes + lane - a->start;
        int64_t inc = a->ratio >> 2;
        int64_t phi = (n * inc) & 0xFFFFFF;
        int idx = (int)(((phi + (1 << 15)) >> 16) & (BASIS - 1));

        for (k = 0; k < ACQ_WIN; k++)
            for (r = 0; r < rd->readers; r++) {
                int64_t w = a->wr[r][k];

                if (n >= w && n < w + 32) {
                    a->c_sum[r][k] += cos_tab[idx];
                    a->s_sum[r][k] += sin_tab[idx];
                    a->i_sum[r][k] += (int64_t)blk->x[r][lane] * cos_tab[idx];
                    a->q_sum[r][k] -= (int64_t)blk->x[r][lane] * sin_tab[idx];
                    a->x_sum[r][k] += blk->x[r][lane];
                }
                /* flags of samples W+Gb to W+31+Gb */
                if (n >= w + gb && n < w + 32 + gb && rd->ext[r][(a->start + n) & EXT_MASK])
                    a->flag[r][k] = 1;
            }
        /* both readers' window 10 and its flags are in */
        if (n == a->finish_at)
            acq_close(rd, cfg, a, blk->gate);
    }
}

void rd_acq(const rd_chain_t *rd, rd_acq_t *out)
{
    const acq_t *a = &rd->rec[(rd->rec_made - 1) & (LOAD_RING - 1)];

    memset(out, 0, sizeof *out);
    out->done = a->done;
    out->first = a->first;
    out->last = a->last;
    out->phase = a->phase;
    out->set = a->set;
    out->dropped = a->dropped;
    out->integ_ok = a->integ_ok;
    out->lead = a->lead;
    memcpy(out->dc, a->dc, sizeof out->dc);
    memcpy(out->dc_ok, a->dc_ok, sizeof out->dc_ok);
    memcpy(out->gain, a->gain, sizeof out->gain);
    memcpy(out->gain_ok, a->gain_ok, sizeof out->gain_ok);
    out->pos = a->pos;
    out->integ_load = a->integ_load;
    out->s_load = a->s_load;
}

void rd_counts(const rd_chain_t *rd, rd_count_t *out)
{
    *out = rd->count;
}

/* ---------------------------------------------------------------------------
 * Front end
 * ------------------------------------------------------------------------- */
static void fe_cycle(rd_chain_t *rd, const rd_cfg_t *cfg, int adc[RD_READERS][RD_LANES],
                     int gate, int first)
{
    int64_t X = rd->cycle;
    int lanes = rd->lanes;
    int dly = rd->dly;
    fe_block_t *blk = AT(rd->blk, X);
    fe_block_t *prev = AT(rd->blk, X - 1);
    int thr = (int)field(cfg->ta_thr, 0, 11);
    int ga = (int)field(cfg->ta_guard, 0, 8);
    int gb = (int)field(cfg->ta_guard, 8, 5);
    int asym = sext(field(cfg->fe_cfg, 0, 8), 8);
    int kdc = (int)field(cfg->fe_cfg, 8, 4);
    int kbl = (int)field(cfg->fe_cfg, 12, 4);
    int kg = (int)field(cfg->loop_gain, rd->trk ? 24 : 20, 4);
    int64_t dc_next[RD_READERS];
    int64_t g_next[RD_READERS];
    int64_t bl_next[RD_READERS];
    int64_t dsum_next[RD_READERS];
    fe_block_t *d_blk;
    fe_block_t *f1_blk;
    fe_block_t *f4_blk;
    fe_block_t *f5_blk;
    const acq_t *d_rec;
    const acq_t *f4_rec;
    rd_fe_t *out;
    int r;
    int l;

    /* R stage: new block with its gate */
    memset(blk, 0, sizeof *blk);
    for (r = 0; r < rd->readers; r++)
        for (l = 0; l < lanes; l++)
            blk->x[r][l] = adc[r][l];
    blk->gate = gate;
    blk->first = first;
    blk->sof = gate && !rd->prev_gate;
    if (blk->sof)
        rd->frag_seq++;
    blk->frag = rd->frag_seq - 1;
    prev->eof = rd->prev_gate && !gate;
    rd->prev_gate = gate;

    /* asperity detector on the undelayed samples */
    for (r = 0; r < rd->readers; r++) {
        for (l = 0; l < lanes; l++) {
            int64_t n = X * lanes + l;
            int sum = adc[r][l];
            int k;

            for (k = 0; k < 7; k++)
                sum += rd->ta_hist[r][k];
            for (k = 6; k > 0; k--)
                rd->ta_hist[r][k] = rd->ta_hist[r][k - 1];
            rd->ta_hist[r][0] = adc[r][l];
            if (thr != 0 && abs(sum) > thr)
                rd->last_hit[r] = n;
            rd->ext[r][n & EXT_MASK] = rd->last_hit[r] >= n - ga - gb;
        }
    }

    /* D stage: erasure flags and DC removal, asymmetry */
    d_blk = AT(rd->blk, X - 4 - dly);
    d_rec = acq_rec(rd, d_blk->frag);
    for (r = 0; r < rd->readers; r++) {
        int dcq = (d_blk->sof && d_rec->dc_ok[r]) ? d_rec->dc[r] : (int)asr(rd->dc[r], 8);

        for (l = 0; l < lanes; l++) {
            int64_t n = (X - 4 - dly) * lanes + l;
            int x1 = 64 * d_blk->x[r][l] - dcq;
            int64_t sq = asr(x1, 6) * asr(x1, 6);
            int64_t corr = asr(sq * asym, 8);

            d_blk->era[r][l] = rd->ext[r][(n + gb) & EXT_MASK];
            d_blk->x1[r][l] = x1;
            d_blk->x2[r][l] = (int)sat(x1 - corr, 16);
        }
    }

    /* F4 stage: gain */
    f4_blk = AT(rd->blk, X - 8 - dly);
    f4_rec = acq_rec(rd, f4_blk->frag);
    for (r = 0; r < rd->readers; r++) {
        int64_t gq = (f4_blk->sof && f4_rec->gain_ok[r]) ? f4_rec->gain[r] : (rd->g[r] >> 4);

        for (l = 0; l < lanes; l++)
            f4_blk->p[r][l] = (int64_t)f4_blk->x2[r][l] * gq;
    }

    /* F5 stage: baseline and output rounding, seen two cycles later */
    f5_blk = AT(rd->blk, X - 9 - dly);
    out = AT(rd->fe, X + 2);
    memset(out, 0, sizeof *out);
    out->vld = 1;
    for (r = 0; r < rd->readers; r++) {
        for (l = 0; l < lanes; l++) {
            int64_t x4 = sat(asr(f5_blk->p[r][l], 14) - asr(rd->bl[r], 6), 14);

            out->smp[r][l] = (int)sat(asr(x4 + 2, 2), 10);
            out->era[r][l] = f5_blk->era[r][l];
        }
    }
    out->sof = f5_blk->sof;
    out->sof_cmd = f5_blk->sof && f5_blk->first;
    out->eof = f5_blk->eof;
    out->in_frag = f5_blk->gate;
    out->sof_next = AT(rd->blk, X - 8 - dly)->sof;

    /* loops */
    f1_blk = AT(rd->blk, X - 5 - dly);
    for (r = 0; r < rd->readers; r++) {
        int64_t sum = 0;

        for (l = 0; l < lanes; l++)
            if (f1_blk->gate && !f1_blk->era[r][l])
                sum += f1_blk->x1[r][l];
        dsum_next[r] = sat(sum, 20);

        if (d_blk->sof && d_rec->dc_ok[r])
            dc_next[r] = (int64_t)d_rec->dc[r] << 8;
        else if (kdc != 0)
            dc_next[r] = sat(rd->dc[r] + asr(rd->dsum[r] * 256, kdc), 22);
        else
            dc_next[r] = rd->dc[r];

        if (f4_blk->sof && f4_rec->gain_ok[r])
            g_next[r] = (int64_t)f4_rec->gain[r] << 4;
        else if (kg != 0)
            g_next[r] = clamp(rd->g[r] - asr((int64_t)rd->gerr * 256, kg), 0, (1 << 20) - 1);
        else
            g_next[r] = rd->g[r];

        if (kbl != 0)
            bl_next[r] = sat(rd->bl[r] + asr((int64_t)rd->berr * 256, kbl), 16);
        else
            bl_next[r] = rd->bl[r];
    }
    for (r = 0; r < rd->readers; r++) {
        rd->dc[r] = dc_next[r];
        rd->g[r] = g_next[r];
        rd->bl[r] = bl_next[r];
        rd->dsum[r] = dsum_next[r];
    }
}

/* ---------------------------------------------------------------------------
 * Timing recovery
 * ------------------------------------------------------------------------- */
/* Skew offsets from the step register: d = (skew * S) >>> 6 */
static void skew_next(const rd_chain_t *rd, const rd_cfg_t *cfg, int64_t *b)
{
    int64_t d;

    b[0] = 0;
    b[1] = 0;
    if (rd->readers < 2)
        return;
    d = asr((int64_t)sext(field(cfg->skew, 0, 9), 9) * rd->S, 6);
    if (d >= 0)
        b[0] = d;
    else
        b[1] = -d;
}

/* Outside a fragment the NCO follows the oldest fragment whose raw sof has
 * come and whose fe_sof_next has not, and holds with none. */
static void next_refresh(rd_chain_t *rd)
{
    const acq_t *a;

    if (rd->rec_taken >= rd->rec_made)
        return;
    a = acq_rec(rd, rd->rec_taken);
    rd->next.pos = a->pos;
    rd->next.s_load = a->s_load;
    rd->next.step = a->step;
    rd->next.lead = a->lead;
    rd->next.nominal = !a->done;
}

static void itr_cycle(rd_chain_t *rd, const rd_cfg_t *cfg)
{
    int64_t X = rd->cycle;
    int lanes = rd->lanes;
    const rd_fe_t *fe = AT(rd->fe, X);
    const rd_ld_t *ld = AT(rd->ld, X);
    const rd_sm_t *sm = AT(rd->sm, X);
    const fe_block_t *raw = AT(rd->blk, X - 4);
    const acq_t *taken = NULL;
    int64_t s_load;
    int new_count;
    int trk = rd->trk;
    int acq_len = (int)field(cfg->loop_gain, 28, 4);
    int kp = (int)field(cfg->loop_gain, trk ? 10 : 0, 5);
    int ki = (int)field(cfg->loop_gain, trk ? 15 : 5, 5);
    int64_t pu;
    int64_t mu[RD_LANES + 1];
    int64_t prop = 0;
    int64_t iupd = 0;
    int64_t integ_before;
    int n = 0;
    int k;
    int r;
    rd_bd_t *bd;

    /* acquisition on the raw tap, then the next fragment to be taken */
    acq_block(rd, cfg, raw, X - 4);
    next_refresh(rd);
    if (fe->sof_next) {
        if (rd->rec_taken >= rd->rec_made)
            rd_fatal("fragment taken without its load record");
        taken = acq_rec(rd, rd->rec_taken);
    }

    /* interpolate the block on fe_smp now, with positions from the last cycle */
    for (r = 0; r < rd->readers; r++) {
        memmove(rd->smp_hist[r], rd->smp_hist[r] + lanes, 16 * sizeof(int));
        memmove(rd->era_hist[r], rd->era_hist[r] + lanes, 16 * sizeof(int));
        for (k = 0; k < lanes; k++) {
            rd->smp_hist[r][16 + k] = fe->smp[r][k];
            rd->era_hist[r][16 + k] = fe->era[r][k];
        }
    }
    bd = AT(rd->bd, X + 2);
    memset(bd, 0, sizeof *bd);
    if (fe->sof) {
        rd->bd_in_frag = 1;
        rd->bd_sent = 0;
        rd->bd_sof_cmd = fe->sof_cmd;
    }
    if (rd->bd_in_frag) {
        int count = rd->pos_cnt[X & RING_MASK];

        for (k = 0; k < count; k++) {
            int era = 0;

            for (r = 0; r < rd->readers; r++) {
                int64_t q = rd->pos[X & RING_MASK][k] + (1 << 15) - rd->b[r];
                int i = (int)(asr(q, 22) - 3);
                int f = (int)((q >> 16) & 63);
                int64_t acc = 0;
                int t;

                for (t = 0; t < 6; t++) {
                    int j = i - 2 + t;

                    if (j + 16 >= 0 && j < lanes)
                        acc += (int64_t)interp[f][t] * rd->smp_hist[r][16 + j];
                }
                bd->smp[r][k] = (int)sat(asr(acc + 128, 8), 10);
                if (r == 0)
                    bd->instant[k] = (q >> 16) - 3 * 64 +
                                     64 * (int64_t)lanes * (X - 11 - rd->dly);
                if (i + 16 >= 0 && i < lanes)
                    era |= rd->era_hist[r][16 + i];
                if (i + 17 >= 0 && i + 1 < lanes)
                    era |= rd->era_hist[r][16 + i + 1];
            }
            bd->era[k] = era;
        }
        bd->cnt = count;
        if (count > 0 && !rd->bd_sent) {
            bd->sof = 1;
            bd->sof_cmd = rd->bd_sof_cmd;
            rd->bd_sent = 1;
        }
        if (fe->eof) {
            bd->eof = 1;
            rd->bd_in_frag = 0;
        }
    }

    /* NCO positions for the block on fe_smp in the next cycle */
    if (taken) {
        pu = rd->L;
        for (k = 0; k <= lanes; k++)
            mu[k] = k * taken->s_load;
    } else {
        pu = rd->P;
        for (k = 0; k <= lanes; k++)
            mu[k] = rd->mul[k];
        if (kp != 0 && !rd->nco_new)
            prop = asr(rd->e_mm * 256, kp);
        if (ki != 0 && !rd->nco_new)
            iupd = asr(rd->e_mm * 65536, ki);
    }
    for (k = 0; k < lanes; k++) {
        int64_t p = pu + mu[k];

        if (p < lanes * ONE22)
            rd->pos[(X + 1) & RING_MASK][n++] = p;
    }
    rd->pos_cnt[(X + 1) & RING_MASK] = n;

    /* loop errors from the decision stream */
    {
        int64_t zsum = 0;
        int64_t gsum = 0;
        int64_t bsum = 0;

        if (ld->sof) {
            rd->armed = 1;
            rd->ld_index = 0;
        }
        for (k = 0; k < ld->cnt; k++) {
            int a = ld->dec[k] ? 1 : -1;
            int taken = rd->armed && rd->ld_index >= 136 && !ld->era[k];

            if (taken) {
                int y = ld->smp[k];
                int x = ld->ideal[k];
                int sign = x > 0 ? 1 : (x < 0 ? -1 : 0);
                int j;

                if (!rd->hist_era) {
                    int a_prev[4];

                    a_prev[0] = a;
                    a_prev[1] = rd->hist_a[0];
                    a_prev[2] = rd->hist_a[1];
                    a_prev[3] = rd->hist_a[2];
                    for (j = 0; j < 3; j++)
                        zsum += (int64_t)a_prev[1 + j] * ld->yg[k][j] -
                                (int64_t)a_prev[j] * rd->hist_yg[j];
                }
                gsum += (int64_t)(y - x) * sign;
                bsum += y - x;
            }
            rd->hist_a[2] = rd->hist_a[1];
            rd->hist_a[1] = rd->hist_a[0];
            rd->hist_a[0] = a;
            rd->hist_yg[0] = ld->yg[k][0];
            rd->hist_yg[1] = ld->yg[k][1];
            rd->hist_yg[2] = ld->yg[k][2];
            rd->hist_era = ld->era[k];
            rd->ld_index++;
        }
        /* the last fragment's tail does not move the next fragment's gain */
        rd->gerr = rd->nco_new ? 0 : (int)sat(gsum, 12);
        rd->berr = rd->nco_new ? 0 : (int)sat(bsum, 12);

        /* NCO and loop registers */
        integ_before = rd->integ;
        s_load = rd->next.s_load;
        if (taken) {
            rd->rec_taken++;
            next_refresh(rd);
        }
        rd->P = clamp(pu + mu[n] - lanes * ONE22 + prop, 0, (1ll << 27) - 1);
        rd->L = (rd->next.pos + rd->b[rd->next.lead]) & ((1ll << 27) - 1);
        /* a nominal first baud past the first block goes to the later reader */
        if (rd->next.nominal && rd->L >= lanes * ONE22)
            rd->L = rd->next.pos;
        skew_next(rd, cfg, rd->b);
        if (taken) {
            rd->S = taken->s_load;
            for (k = 0; k <= lanes; k++)
                rd->mul[k] = k * taken->s_load;
            rd->integ = taken->integ_load;
        } else {
            int64_t s_old = rd->S;

            /* outside a fragment the step follows the next load, so the
             * skew offsets of the first block use it */
            if (fe->in_frag) {
                rd->S = rd->Sf + asr(rd->integ, 10);
                if (rd->S < ONE22 + (1 << 14))
                    rd->S = ONE22 + (1 << 14);
            } else {
                rd->S = s_load;
            }
            for (k = 0; k <= lanes; k++)
                rd->mul[k] = k * s_old;
            rd->integ = clamp(rd->integ + iupd, -(1ll << 27), (1ll << 27) - 1);
        }

        /* warm start within a command, once the phase window has passed */
        {
            int go = fe->sof ? !fe->sof_cmd && rd->warm_ok : rd->warm_go;
            int64_t now = fe->sof ? 0 : rd->frag_cycle;

            if (go && now == rd->warm_at)
                rd->integ = rd->est_ok ? rd->warm + asr(rd->est_integ - rd->warm, 2) : rd->warm;
            rd->warm_go = go && now != rd->warm_at;
            rd->frag_cycle = now + 1 > 4095 ? 4095 : now + 1;
        }
        if (taken) {
            rd->est_integ = taken->integ_load;
            rd->est_ok = taken->integ_ok;
            rd->warm_at = taken->centre / lanes;
        }

        /* a fragment whose own ld_sof has not come by its fe_eof gives no warm start */
        new_count = rd->nco_new + (taken != NULL) - (ld->sof && rd->nco_new > 0);
        if (fe->eof) {
            rd->warm = integ_before;
            rd->warm_ok = new_count == 0 && (sm->align || (!ld->sof && rd->sync_seen));
        }
        rd->sync_seen = ld->sof ? 0 : (rd->sync_seen || sm->align);
        rd->nco_new = new_count;
        rd->e_mm = sat(zsum, 24);

        /* fragment step: Sf from Sr between fragments, Sr that of the next
         * fragment to be taken */
        if (fe->sof_next || !fe->in_frag)
            rd->Sf = rd->Sr;
        rd->Sr = rd->next.step;
    }

    if (ld->sof) {
        rd->trk = 0;
    } else if (acq_len == 0 && sm->track) {
        rd->trk = 1;
    } else if (acq_len != 0 && rd->armed && rd->ld_index >= 136 + 32 * acq_len) {
        rd->trk = 1;
    }
    if (ld->eof)
        rd->armed = 0;
}

/* ---------------------------------------------------------------------------
 * Equalizer
 * ------------------------------------------------------------------------- */
static void eq_cycle(rd_chain_t *rd, const rd_cfg_t *cfg)
{
    int64_t X = rd->cycle;
    const rd_bd_t *bd = AT(rd->bd, X);
    const rd_ld_t *ld = AT(rd->ld, X);
    /* a single reader's FIR takes one cycle, two readers' take two */
    int lat = rd->readers == 1 ? 1 : 2;
    rd_eq_t *eq = AT(rd->eq, X + lat);
    int load = bd->sof && bd->sof_cmd;
    uint32_t entry[8];
    int sc = (int)field(cfg->lms_gain, 0, 5);
    int sg = (int)field(cfg->lms_gain, 8, 5);
    int live[3];
    int slot = (int)((X + 2) & RING_MASK);
    int r;
    int k;
    int i;

    live[0] = rd->g0;
    live[1] = (int)asr(rd->v1, 18);
    live[2] = (int)asr(rd->v2, 18);

    /* a command's first fragment pops the entry of its first gate */
    memset(entry, 0, sizeof entry);
    if (load && rd->cmdq_head < rd->cmdq_tail) {
        memcpy(entry, rd->cmdq[rd->cmdq_head % CMDQ_SIZE], sizeof entry);
        rd->cmdq_head++;
    }

    /* FIR on the bauds arriving now */
    memset(eq, 0, sizeof *eq);
    if (rd->mse_at == X + lat) {
        eq->mse_vld = 1;
        eq->mse = rd->mse_value;
    }
    for (i = 0; i < bd->cnt; i++) {
        int64_t nb = rd->baud_count + i;
        int64_t acc = 0;

        for (r = 0; r < rd->readers; r++)
            rd->x_hist[r][nb & BAUD_MASK] = bd->smp[r][i];
        rd->xera_hist[nb & BAUD_MASK] = bd->era[i];
        for (r = 0; r < rd->readers; r++) {
            for (k = 0; k < 12; k++) {
                int h = load ? sext(zone_field(entry, 64 + 96 * r + 8 * k, 8), 8) * 16
                             : (int)asr(rd->w[r][k], 14);

                if (nb - k >= 0)
                    acc += (int64_t)h * rd->x_hist[r][(nb - k) & BAUD_MASK];
            }
        }
        eq->smp[i] = (int)sat(asr(acc + 512, 10), 8);
        eq->era[i] = nb - 3 >= 0 ? rd->xera_hist[(nb - 3) & BAUD_MASK] : 0;
    }
    rd->baud_count += bd->cnt;
    eq->cnt = bd->cnt;
    eq->sof = bd->sof;
    eq->sof_cmd = bd->sof_cmd;
    eq->eof = bd->eof;

    /* target snapshot */
    if (bd->sof) {
        if (bd->sof_cmd) {
            for (k = 0; k < 3; k++)
                rd->tgt_snap[k] = sext(zone_field(entry, 32 + 8 * k, 8), 8);
        } else {
            for (k = 0; k < 3; k++)
                rd->tgt_snap[k] = live[k];
        }
    }
    for (k = 0; k < 3; k++)
        eq->tgt[k] = rd->tgt_snap[k];

    /* LMS gradients from the decision stream */
    memset(rd->grad_w[slot], 0, sizeof rd->grad_w[slot]);
    memset(rd->grad_v[slot], 0, sizeof rd->grad_v[slot]);
    rd->grad_any[slot] = 0;
    if (ld->sof) {
        rd->lms_pos = 0;
        rd->mse_count = 0;
        rd->mse_sum = 0;
    }
    for (i = 0; i < ld->cnt; i++) {
        int a = ld->dec[i] ? 1 : -1;
        int measured = rd->lms_pos >= 16 && !ld->era[i];

        if (measured) {
            int e = ld->smp[i] -
                    (live[0] * a + live[1] * rd->dec_hist[0] + live[2] * rd->dec_hist[1]);
            int64_t nb = rd->ld_baud_base + i;

            for (r = 0; r < rd->readers; r++)
                for (k = 0; k < 12; k++)
                    if (nb + 3 - k >= 0)
                        rd->grad_w[slot][r][k] +=
                            (int64_t)e * rd->x_hist[r][(nb + 3 - k) & BAUD_MASK];
            rd->grad_v[slot][0] += (int64_t)e * rd->dec_hist[0];
            rd->grad_v[slot][1] += (int64_t)e * rd->dec_hist[1];
            rd->grad_any[slot] = 1;
            if (rd->mse_count < 2048) {
                rd->mse_sum += (int64_t)e * e;
                rd->mse_count++;
            }
        }
        rd->dec_hist[1] = rd->dec_hist[0];
        rd->dec_hist[0] = a;
        if (rd->lms_pos < 16)
            rd->lms_pos++;
    }
    rd->ld_baud_base += ld->cnt;

    /* error power, three cycles after ld_eof */
    if (ld->eof) {
        rd->mse_at = X + 3;
        rd->mse_value = (int)(rd->mse_sum >> 7 > 65535 ? 65535 : rd->mse_sum >> 7);
    }

    /* updates at the end of this cycle: a command load or the gradients of cycle X-2 */
    if (load) {
        for (r = 0; r < RD_READERS; r++)
            for (k = 0; k < 12; k++)
                rd->w[r][k] = sext(zone_field(entry, 64 + 96 * r + 8 * k, 8), 8) * (1 << 18);
        rd->g0 = sext(zone_field(entry, 32, 8), 8);
        rd->v1 = sext(zone_field(entry, 40, 8), 8) * (1 << 18);
        rd->v2 = sext(zone_field(entry, 48, 8), 8) * (1 << 18);
        rd->freeze = (int)zone_field(entry, 28, 1);
        rd->last_load = X;
    } else {
        int from = (int)(X & RING_MASK);

        if (rd->grad_any[from] && !(rd->last_load >= X - 4 - lat && rd->last_load <= X - 1) &&
            !rd->freeze) {
            for (r = 0; r < rd->readers; r++)
                for (k = 0; k < 12; k++)
                    rd->w[r][k] = (int)sat(rd->w[r][k] - round_s(rd->grad_w[from][r][k] * 1024, sc),
                                           26);
            rd->v1 = (int)sat(rd->v1 + round_s(rd->grad_v[from][0] * 1024, sg), 26);
            rd->v2 = (int)sat(rd->v2 + round_s(rd->grad_v[from][1] * 1024, sg), 26);
        }
    }
}

/* ---------------------------------------------------------------------------
 * Loop detector
 * ------------------------------------------------------------------------- */
static int branch(const int *tgt, int y, int era, int a, int b, int c)
{
    int ideal = tgt[0] * (a ? 1 : -1) + tgt[1] * (b ? 1 : -1) + tgt[2] * (c ? 1 : -1);

    return era ? 0 : abs(y - ideal);
}

/* State index (a[k], a[k-1]) as 2 * bit(a[k]) + bit(a[k-1]). */
static int decide(const rd_chain_t *rd, int64_t n, const int *tgt)
{
    int forward[4] = {0, 0, 0, 0};
    int backward[4] = {0, 0, 0, 0};
    int next[4];
    int64_t k;
    int a;
    int b;
    int c;
    int t0;
    int t1;

    for (k = n - 6; k <= n; k++) {
        int y = rd->y_hist[k & BAUD_MASK];
        int era = rd->yera_hist[k & BAUD_MASK];

        for (a = 0; a < 2; a++)
            for (b = 0; b < 2; b++) {
                int best = 1 << 30;

                for (c = 0; c < 2; c++) {
                    int metric = forward[2 * b + c] + branch(tgt, y, era, a, b, c);

                    if (metric < best)
                        best = metric;
                }
                next[2 * a + b] = best;
            }
        memcpy(forward, next, sizeof next);
    }
    for (k = n + 4; k >= n; k--) {
        int y = rd->y_hist[(k + 1) & BAUD_MASK];
        int era = rd->yera_hist[(k + 1) & BAUD_MASK];

        for (a = 0; a < 2; a++)
            for (b = 0; b < 2; b++) {
                int best = 1 << 30;

                for (c = 0; c < 2; c++) {
                    int metric = branch(tgt, y, era, c, a, b) + backward[2 * c + a];

                    if (metric < best)
                        best = metric;
                }
                next[2 * a + b] = best;
            }
        memcpy(backward, next, sizeof next);
    }
    t1 = forward[2] + backward[2] < forward[3] + backward[3] ? forward[2] + backward[2]
                                                             : forward[3] + backward[3];
    t0 = forward[0] + backward[0] < forward[1] + backward[1] ? forward[0] + backward[0]
                                                             : forward[1] + backward[1];
    return t1 < t0;
}

static void ld_cycle(rd_chain_t *rd)
{
    int64_t X = rd->cycle;
    const rd_eq_t *eq = AT(rd->eq, X);
    rd_ld_t *ld = AT(rd->ld, X + 3);
    int i;
    int j;

    memset(ld, 0, sizeof *ld);
    for (i = 0; i < eq->cnt; i++) {
        int64_t q = rd->eq_count - 3 + i;

        rd->y_hist[q & BAUD_MASK] = eq->smp[i];
        rd->yera_hist[q & BAUD_MASK] = eq->era[i];
    }
    for (i = 0; i < eq->cnt; i++) {
        int64_t n = rd->eq_count - 3 + i - 5;
        int y = rd->y_hist[n & BAUD_MASK];
        int dec = decide(rd, n, eq->tgt);
        int a = dec ? 1 : -1;

        ld->smp[i] = y;
        ld->dec[i] = dec;
        ld->era[i] = rd->yera_hist[n & BAUD_MASK];
        ld->ideal[i] = (int)sat(eq->tgt[0] * a + eq->tgt[1] * rd->ld_a[0] +
                                eq->tgt[2] * rd->ld_a[1], 8);
        for (j = 0; j < 3; j++)
            ld->yg[i][j] = y * eq->tgt[j];
        rd->ld_a[1] = rd->ld_a[0];
        rd->ld_a[0] = a;
    }
    rd->eq_count += eq->cnt;
    ld->cnt = eq->cnt;
    ld->sof = eq->sof;
    ld->sof_cmd = eq->sof_cmd;
    ld->eof = eq->eof;
}

/* ---------------------------------------------------------------------------
 * Gearbox
 * ------------------------------------------------------------------------- */
static void emit(rd_chain_t *rd, rd_pk_t *pk, int count, int eof)
{
    int i;

    pk->vld = 1;
    pk->cnt = count;
    pk->eof = eof;
    for (i = 0; i < count; i++) {
        pk->smp[i] = rd->held_smp[i];
        pk->dec[i] = rd->held_dec[i];
        pk->era[i] = rd->held_era[i];
    }
    if (rd->held_sof) {
        pk->sof = 1;
        pk->sof_cmd = rd->held_sof_cmd;
        rd->held_sof = 0;
    }
    rd->held -= count;
    memmove(rd->held_smp, rd->held_smp + count, (size_t)rd->held * sizeof(int));
    memmove(rd->held_dec, rd->held_dec + count, (size_t)rd->held * sizeof(int));
    memmove(rd->held_era, rd->held_era + count, (size_t)rd->held * sizeof(int));
}

static void gbox_cycle(rd_chain_t *rd)
{
    int64_t X = rd->cycle;
    const rd_ld_t *ld = AT(rd->ld, X);
    rd_pk_t *pk = AT(rd->pk, X + 1);
    int full = 0;
    int i;

    memset(pk, 0, sizeof *pk);
    if (rd->flush_next) {
        emit(rd, pk, rd->held, 1);
        rd->flush_next = 0;
        return;
    }
    if (ld->sof) {
        rd->held = 0;
        rd->held_sof = 1;
        rd->held_sof_cmd = ld->sof_cmd;
    }
    for (i = 0; i < ld->cnt; i++) {
        rd->held_smp[rd->held] = ld->smp[i];
        rd->held_dec[rd->held] = ld->dec[i];
        rd->held_era[rd->held] = ld->era[i];
        rd->held++;
    }
    if (rd->held >= rd->lanes) {
        /* a full group that holds the fragment's last baud carries the end */
        int last = ld->eof && rd->held == rd->lanes;
        emit(rd, pk, rd->lanes, last);
        full = 1;
        if (last)
            return;
    }
    if (ld->eof) {
        if (full)
            rd->flush_next = 1;
        else
            emit(rd, pk, rd->held, 1);
    }
}

/* ---------------------------------------------------------------------------
 * Sync-mark detector
 * ------------------------------------------------------------------------- */
#define SM_IDLE 0
#define SM_PRE  1
#define SM_SM1  2
#define SM_SM2  3

static int sm_errors(const rd_chain_t *rd, int64_t end, uint32_t mark)
{
    int errors = 0;
    int j;

    for (j = 0; j < 32; j++) {
        int d = rd->sm_dec[(rd->sm_base + end - 31 + j) & 2047];

        errors += d != (int)((mark >> (31 - j)) & 1u);
    }
    return errors;
}

static void smd_cycle(rd_chain_t *rd, const rd_cfg_t *cfg)
{
    int64_t X = rd->cycle;
    const rd_pk_t *pk = AT(rd->pk, X);
    rd_sm_t *sm = AT(rd->sm, X + 2);
    int thr = (int)field(cfg->sm_cfg, 0, 2);
    int run = (int)field(cfg->sm_cfg, 8, 8);
    int64_t w0 = field(cfg->sm_win, 0, 10);
    int64_t w1 = field(cfg->sm_win, 10, 10);
    int64_t w2 = field(cfg->sm_win, 20, 10);
    int64_t first;
    int64_t last;
    int64_t k;
    int phase;
    int i;

    memset(sm, 0, sizeof *sm);
    sm->align_idx = rd->sm_align_idx;
    sm->align_rec = rd->sm_align_rec;
    if (thr == 3)
        thr = 2;
    if (run == 0)
        run = 1;
    if (!pk->vld)
        return;

    if (pk->sof) {
        rd->sm_phase = SM_PRE;
        rd->sm_first = 0;
        rd->sm_run = 0;
        rd->sm_track_done = 0;
        rd->sm_base = rd->sm_total;
    } else {
        rd->sm_first = rd->sm_next;
    }
    first = rd->sm_first;
    last = first + pk->cnt - 1;
    rd->sm_next = first + pk->cnt;
    for (i = 0; i < pk->cnt; i++)
        rd->sm_dec[(rd->sm_base + first + i) & 2047] = (uint8_t)pk->dec[i];
    rd->sm_total += pk->cnt;
    phase = rd->sm_phase;

    if (phase == SM_PRE) {
        int found = 0;

        for (k = first; k <= last && !found; k++) {
            int in_pattern = k >= 2 && rd->sm_dec[(rd->sm_base + k) & 2047] !=
                                           rd->sm_dec[(rd->sm_base + k - 2) & 2047];

            rd->sm_run = in_pattern ? rd->sm_run + 1 : 0;
            if (rd->sm_run >= run && k < w0) {
                found = 1;
                rd->sm_p = k;
            }
        }
        if (found) {
            sm->pre = 1;
            rd->sm_phase = SM_SM1;
        } else if (pk->cnt > 0 && last >= w0 - 1) {
            sm->fail = 1;
            sm->track = 1;
            rd->sm_track_done = 1;
            rd->sm_phase = SM_IDLE;
        }
    } else if (phase == SM_SM1) {
        int64_t lo = rd->sm_p + 31;
        int64_t hi = rd->sm_p + 31 + w1;
        int matched = 0;

        for (k = first; k <= last && !matched; k++) {
            if (k >= lo && k < hi && sm_errors(rd, k, 0x80F5B4A3u) <= thr) {
                matched = 1;
                sm->track = 1;
                sm->align = 1;
                rd->sm_align_idx = (int)((k + 1) & 0xFFFF);
                rd->sm_align_rec = 0;
                rd->sm_track_done = 1;
                rd->sm_phase = SM_IDLE;
            }
        }
        if (!matched && pk->cnt > 0 && last >= rd->sm_p + 30 + w1) {
            sm->track = 1;
            rd->sm_track_done = 1;
            rd->sm_phase = SM_SM2;
        }
    } else if (phase == SM_SM2) {
        int64_t lo = rd->sm_p + 1087;
        int64_t hi = rd->sm_p + 1087 + w2;
        int matched = 0;

        for (k = first; k <= last && !matched; k++) {
            if (k >= lo && k < hi && sm_errors(rd, k, 0x548C1BE0u) <= thr) {
                matched = 1;
                sm->align = 1;
                rd->sm_align_idx = (int)((k - 1055) & 0xFFFF);
                rd->sm_align_rec = 1;
                rd->sm_phase = SM_IDLE;
            }
        }
        if (!matched && pk->cnt > 0 && last >= rd->sm_p + 1086 + w2) {
            sm->fail = 1;
            rd->sm_phase = SM_IDLE;
        }
    }

    if (pk->eof && rd->sm_phase != SM_IDLE) {
        sm->fail = 1;
        if (!rd->sm_track_done)
            sm->track = 1;
        rd->sm_phase = SM_IDLE;
    }
    sm->align_idx = rd->sm_align_idx;
    sm->align_rec = rd->sm_align_rec;
}

/* ---------------------------------------------------------------------------
 * Soft detector, streaming instance
 * ------------------------------------------------------------------------- */
#define SD_WIN 32

typedef struct {
    const int      *y;
    const int      *era;
    const int      *prior;   /* NULL for the streaming instance */
    int             count;
    int             tgt[3];
    int             p1[8];
    int             p2[8];
    int             bias[8];
    int             k_shift;
    int             r_shift;
} sd_ctx_t;

static int sd_level(int j, int bit)
{
    return ((j >> bit) & 1) ? 1 : -1;
}

static int64_t sd_gamma(const sd_ctx_t *c, int64_t n, int j)
{
    int p = j & 7;
    int64_t d0;
    int64_t d1;
    int64_t d2;
    int64_t big_e;
    int64_t e;

    int64_t cost = 0;

    if (n < 0 || n >= c->count)
        return 0;
    if (c->prior && (j & 1) == 0 && c->prior[n] > 0)
        cost = (int64_t)c->prior[n] << c->r_shift;
    if (c->prior && (j & 1) == 1 && c->prior[n] < 0)
        cost = (int64_t)(-c->prior[n]) << c->r_shift;
    if (n < 2 || c->era[n] || c->era[n - 1] || c->era[n - 2])
        return cost;
    d0 = c->tgt[0] * sd_level(j, 0) + c->tgt[1] * sd_level(j, 1) + c->tgt[2] * sd_level(j, 2);
    d1 = c->tgt[0] * sd_level(j, 1) + c->tgt[1] * sd_level(j, 2) + c->tgt[2] * sd_level(j, 3);
    d2 = c->tgt[0] * sd_level(j, 2) + c->tgt[1] * sd_level(j, 3) + c->tgt[2] * sd_level(j, 4);
    big_e = 64 * (c->y[n] - d0) - c->p1[p] * (c->y[n - 1] - d1) - c->p2[p] * (c->y[n - 2] - d2);
    e = clamp(round_s(big_e, 6 + c->k_shift), -63, 63);
    return e * e + c->bias[p] + cost;
}

static void sd_window(const sd_ctx_t *c, int k, int *llr)
{
    int64_t alpha[SD_WIN + 1][16];
    int64_t beta[16];
    int64_t beta_win[SD_WIN][16];
    int64_t next[16];
    int64_t m;
    int64_t first = (int64_t)SD_WIN * k;
    int s;
    int j;
    int i;

    /* forward: warm-up and window, alpha[i] is the metric after baud first+i-1 */
    for (s = 0; s < 16; s++)
        next[s] = 0;
    for (m = first - SD_WIN; m < first; m++) {
        int64_t out[16];

        for (s = 0; s < 16; s++)
            out[s] = INT64_MAX;
        for (j = 0; j < 32; j++) {
            int64_t metric = next[j >> 1] + sd_gamma(c, m, j);

            if (metric < out[j & 15])
                out[j & 15] = metric;
        }
        memcpy(next, out, sizeof out);
    }
    memcpy(alpha[0], next, sizeof next);
    for (i = 0; i < SD_WIN; i++) {
        int64_t out[16];

        m = first + i;
        for (s = 0; s < 16; s++)
            out[s] = INT64_MAX;
        for (j = 0; j < 32; j++) {
            int64_t metric = alpha[i][j >> 1] + sd_gamma(c, m, j);

            if (metric < out[j & 15])
                out[j & 15] = metric;
        }
        memcpy(alpha[i + 1], out, sizeof out);
    }

    /* backward: warm-up from baud first+63 down, then the window */
    for (s = 0; s < 16; s++)
        beta[s] = 0;
    for (m = first + 2 * SD_WIN - 1; m >= first; m--) {
        int64_t out[16];

        if (m < first + SD_WIN)
            memcpy(beta_win[m - first], beta, sizeof beta);
        for (s = 0; s < 16; s++)
            out[s] = INT64_MAX;
        for (j = 0; j < 32; j++) {
            int64_t metric = sd_gamma(c, m, j) + beta[j & 15];

            if (metric < out[j >> 1])
                out[j >> 1] = metric;
        }
        memcpy(beta, out, sizeof out);
    }

    /* LLRs */
    for (i = 0; i < SD_WIN; i++) {
        int64_t best_even = INT64_MAX;
        int64_t best_odd = INT64_MAX;
        int64_t x;

        m = first + i;
        if (m >= c->count)
            break;
        for (j = 0; j < 32; j++) {
            int64_t t = alpha[i][j >> 1] + sd_gamma(c, m, j) + beta_win[i][j & 15];

            if (j & 1) {
                if (t < best_odd)
                    best_odd = t;
            } else if (t < best_even) {
                best_even = t;
            }
        }
        x = best_even - best_odd;
        if (c->prior)
            x -= (int64_t)c->prior[m] * ((int64_t)1 << c->r_shift);
        llr[m] = c->era[m] ? 0 : (int)clamp(round_s(x, c->r_shift), -31, 31);
    }
}

void rd_sdet_fragment(const int *y, const int *era, int count, const int *tgt,
                      const uint32_t *np, int *llr)
{
    rd_sdet_fragment_prior(y, era, NULL, count, tgt, np, llr);
}

void rd_sdet_fragment_prior(const int *y, const int *era, const int *prior, int count,
                            const int *tgt, const uint32_t *np, int *llr)
{
    sd_ctx_t c;
    int k;

    c.y = y;
    c.era = era;
    c.prior = prior;
    c.count = count;
    for (k = 0; k < 3; k++)
        c.tgt[k] = tgt[k];
    for (k = 0; k < 8; k++) {
        c.p1[k] = sext(field(np[k], 0, 8), 8);
        c.p2[k] = sext(field(np[k], 8, 8), 8);
        c.bias[k] = (int)field(np[k], 16, 8);
    }
    c.k_shift = (int)field(np[8], 0, 3);
    c.r_shift = (int)field(np[8], 4, 3);
    for (k = 0; k * SD_WIN < count; k++)
        sd_window(&c, k, llr);
}

/* ---------------------------------------------------------------------------
 * Soft detector on the packed stream
 * ------------------------------------------------------------------------- */
static void sd_windows_upto(sd_frag_t *f, int last)
{
    sd_ctx_t c;
    int k;

    c.y = f->y;
    c.era = f->era;
    c.prior = NULL;
    c.count = f->count;
    for (k = 0; k < 3; k++)
        c.tgt[k] = f->tgt[k];
    for (k = 0; k < 8; k++) {
        c.p1[k] = sext(field(f->np[k], 0, 8), 8);
        c.p2[k] = sext(field(f->np[k], 8, 8), 8);
        c.bias[k] = (int)field(f->np[k], 16, 8);
    }
    c.k_shift = (int)field(f->np[8], 0, 3);
    c.r_shift = (int)field(f->np[8], 4, 3);
    while (f->windows * SD_WIN <= last && f->windows * SD_WIN < f->count &&
           (f->eof || f->windows * SD_WIN + 2 * SD_WIN - 1 < f->count)) {
        sd_window(&c, f->windows, f->llr);
        f->windows++;
    }
}

static void sd_store(sd_frag_t *f, int y, int era)
{
    if (f->count >= SD_MAX)
        return;
    if (f->count == f->room) {
        int room = f->room ? 2 * f->room : 1024;

        f->y = (int *)realloc(f->y, (size_t)room * sizeof *f->y);
        f->era = (int *)realloc(f->era, (size_t)room * sizeof *f->era);
        f->llr = (int *)realloc(f->llr, (size_t)room * sizeof *f->llr);
        if (!f->y || !f->era || !f->llr)
            rd_fatal("out of memory");
        f->room = room;
    }
    f->y[f->count] = y;
    f->era[f->count] = era;
    f->count++;
}

static void sdet_cycle(rd_chain_t *rd, const rd_cfg_t *cfg)
{
    int64_t X = rd->cycle;
    const rd_pk_t *pk = AT(rd->pk, X);
    int latency = rd->lanes == 8 ? 128 : 148;
    sd_group_t *group;
    rd_sd_t *sd = AT(rd->sd, X);
    int i;

    /* groups outside a fragment are ignored */
    if (pk->vld && (pk->sof || rd->sd_open)) {
        sd_frag_t *f;
        int busy = 0;

        rd->sd_open = !pk->eof;

        /* each fragment keeps the table and target of its own pk_sof */
        if (pk->sof) {
            if (X - rd->sd_last_sof < rd->count.pk_sof_gap)
                rd->count.pk_sof_gap = X - rd->sd_last_sof;
            rd->sd_last_sof = X;
            f = &rd->sdf[++rd->sd_seq % SD_FRAGS];
            if (f->groups > 0)
                rd_fatal("soft-detector fragments overflow");
            f->count = 0;
            f->eof = 0;
            f->windows = 0;
            for (i = 0; i < 3; i++)
                f->tgt[i] = AT(rd->eq, X)->tgt[i];
            memcpy(f->np, cfg->np, sizeof f->np);
        }
        f = &rd->sdf[rd->sd_seq % SD_FRAGS];
        group = AT(rd->sd_group, X + latency);
        group->valid = 1;
        group->slot = (int)(rd->sd_seq % SD_FRAGS);
        group->start = f->count;
        group->cnt = pk->cnt;
        group->sof = pk->sof;
        group->eof = pk->eof;
        f->groups++;
        for (i = 0; i < pk->cnt; i++)
            sd_store(f, pk->smp[i], pk->era[i]);
        if (pk->eof)
            f->eof = 1;
        for (i = 0; i < SD_FRAGS; i++)
            busy += rd->sdf[i].groups > 0;
        if (busy > rd->count.sdet_peak)
            rd->count.sdet_peak = busy;
    }

    memset(sd, 0, sizeof *sd);
    group = AT(rd->sd_group, X);
    if (group->valid) {
        sd_frag_t *f = &rd->sdf[group->slot];

        sd_windows_upto(f, group->start + group->cnt - 1);
        sd->vld = 1;
        sd->cnt = group->cnt;
        sd->sof = group->sof;
        sd->eof = group->eof;
        for (i = 0; i < group->cnt; i++)
            sd->llr[i] = f->llr[group->start + i];
        group->valid = 0;
        f->groups--;
    }
}

/* ---------------------------------------------------------------------------
 * One cycle of the chain
 * ------------------------------------------------------------------------- */
int rd_sdet_enable = 1;

void rd_cycle(rd_chain_t *rd, const rd_cfg_t *cfg, int adc[RD_READERS][RD_LANES],
              int rd_gate, int cmd_first)
{
    fe_cycle(rd, cfg, adc, rd_gate, cmd_first);
    itr_cycle(rd, cfg);
    eq_cycle(rd, cfg);

    /* the equalizer queues the command entry at a command's first gate,
     * after this cycle's pop */
    if (rd_gate && !rd->eq_gate_prev && cmd_first) {
        if (rd->cmdq_tail - rd->cmdq_head >= CMDQ_SIZE)
            rd_fatal("equalizer command queue overflow");
        memcpy(rd->cmdq[rd->cmdq_tail++ % CMDQ_SIZE], cfg->zone, sizeof rd->cmdq[0]);
        if (rd->cmdq_tail - rd->cmdq_head > rd->count.eq_cmd_peak)
            rd->count.eq_cmd_peak = (int)(rd->cmdq_tail - rd->cmdq_head);
    }
    rd->eq_gate_prev = rd_gate;
    ld_cycle(rd);
    gbox_cycle(rd);
    smd_cycle(rd, cfg);
    if (rd_sdet_enable)
        sdet_cycle(rd, cfg);
    rd->cycle++;
}
