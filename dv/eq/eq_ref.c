/* ============================================================================
 * eq_ref.c : equalizer reference model, cycle by cycle
 * ============================================================================
 *
 * Written from the Kokopu-RDC Numerics: Equalizer. The testbench feeds the
 * inputs of a cycle, calls eq_ref_step and reads the outputs of that cycle.
 */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TAPS      12
#define MAXL      8
#define MAXR      2
#define HIST      65536 /* ring of bauds, far longer than any window */
#define PEND      8
#define MSE_WIN   2048
#define FRAC      10    /* accumulator bits below the tap and target LSBs */
#define ACC_W     26
#define QMAX      32    /* entries of the small build's command queue */

typedef struct {
    int seed[MAXR][TAPS];
    int g0, g1, g2, freeze;
} eq_entry_t;

typedef struct {
    int cnt, sof, sof_cmd, eof;
    int smp[MAXL], era[MAXL];
    int valid;
} eq_out_t;

typedef struct {
    int readers, lanes;
    int fir_lat; /* cycles from the baud stream to the equalized stream */

    /* inputs of the cycle */
    int bd_cnt, bd_sof, bd_sof_cmd, bd_eof;
    int bd_smp[MAXR][MAXL], bd_era[MAXL];
    int ld_cnt, ld_sof, ld_eof;
    int ld_smp[MAXL], ld_dec[MAXL], ld_era[MAXL];
    uint32_t zone[8];
    uint32_t lms_gain;
    int gate, cmd_first;

    /* command entries taken at the first gate */
    int gate_q;
    int qcount, qdepth;
    eq_entry_t q[QMAX];
    int q_overflow, q_underflow;

    /* outputs of the cycle */
    eq_out_t out;
    int tgt;
    int mse_vld, mse;

    /* time */
    long long cycle;

    /* baud history */
    long long nbaud;
    int x[MAXR][HIST];
    int e[HIST];

    /* adapted state, accumulators with FRAC bits below the LSB */
    long long w[MAXR][TAPS];
    int g0, freeze;
    long long v1, v2;

    /* scheduled results */
    eq_out_t eq_q[3];
    int tgt_next, tgt_at_valid;
    long long tgt_at;
    int snap_pend_valid;

    /* LMS */
    long long nld;          /* ld bauds seen, baud of ld lane 0 is nld - 8 */
    int dh1, dh0;           /* a[n-2], a[n-1] as bits */
    int pos;
    long long discard_through;
    int pend_valid[PEND];
    long long pend_at[PEND];
    long long pend_g[PEND][MAXR][TAPS];
    long long pend_h[PEND][2];

    /* error power */
    int mse_cnt;
    long long mse_sum;
    int mse_rep_valid;
    long long mse_rep_at;
    int mse_rep_val;
} eq_ref_t;

static int sat(long long v, int bits)
{
    long long hi = (1LL << (bits - 1)) - 1, lo = -(1LL << (bits - 1));
    return (int)(v > hi ? hi : v < lo ? lo : v);
}

static long long asr(long long v, int s) /* floor division by 2^s */
{
    return v >= 0 ? (v >> s) : -((-v + (1LL << s) - 1) >> s);
}

static long long round_s(long long v, int s)
{
    return s == 0 ? v : asr(v + (1LL << (s - 1)), s);
}

static int sext(uint32_t v, int bits)
{
    v &= (1u << bits) - 1;
    return (v & (1u << (bits - 1))) ? (int)v - (1 << bits) : (int)v;
}

static int zone_field(const eq_ref_t *m, int lsb, int bits)
{
    uint32_t v = 0;
    for (int b = 0; b < bits; b++) {
        int bit = lsb + b;
        v |= ((m->zone[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    return (int)v;
}

static int xget(const eq_ref_t *m, int r, long long n)
{
    return n < 0 ? 0 : m->x[r][n % HIST];
}

static int eget(const eq_ref_t *m, long long n)
{
    return n < 0 ? 0 : m->e[n % HIST];
}

static int code1(const eq_ref_t *m) { return (int)asr(m->v1, 8 + FRAC); }
static int code2(const eq_ref_t *m) { return (int)asr(m->v2, 8 + FRAC); }

static long long sat_ll(long long v, int bits)
{
    long long hi = (1LL << (bits - 1)) - 1, lo = -(1LL << (bits - 1));
    return v > hi ? hi : v < lo ? lo : v;
}

static void entry_from_zone(const eq_ref_t *m, eq_entry_t *e)
{
    memset(e, 0, sizeof(*e));
    for (int r = 0; r < m->readers; r++)
        for (int k = 0; k < TAPS; k++)
            e->seed[r][k] = sext((uint32_t)zone_field(m, (r ? 160 : 64) + 8 * k, 8), 8);
    e->g0 = zone_field(m, 32, 8);
    e->g1 = sext((uint32_t)zone_field(m, 40, 8), 8);
    e->g2 = sext((uint32_t)zone_field(m, 48, 8), 8);
    e->freeze = zone_field(m, 28, 1);
}

static int live_tgt(const eq_ref_t *m)
{
    return (m->g0 & 0xFF) | ((code1(m) & 0xFF) << 8) | ((code2(m) & 0xFF) << 16);
}

void *eq_ref_new(int readers, int lanes)
{
    eq_ref_t *m = (eq_ref_t *)calloc(1, sizeof(eq_ref_t));
    m->readers = readers;
    m->lanes = lanes;
    m->fir_lat = readers == 1 ? 1 : 2;
    m->qdepth = lanes == 8 ? 22 : 32;
    m->discard_through = -100;
    return m;
}

void eq_ref_free(void *h) { free(h); }

void eq_ref_set_baud(void *h, int r, int lane, int v) { ((eq_ref_t *)h)->bd_smp[r][lane] = v; }
void eq_ref_set_ld(void *h, int lane, int smp, int dec, int era)
{
    eq_ref_t *m = (eq_ref_t *)h;
    m->ld_smp[lane] = smp;
    m->ld_dec[lane] = dec;
    m->ld_era[lane] = era;
}
void eq_ref_set_zone(void *h, int word, int v) { ((eq_ref_t *)h)->zone[word] = (uint32_t)v; }
void eq_ref_set_gain(void *h, int v) { ((eq_ref_t *)h)->lms_gain = (uint32_t)v; }
void eq_ref_set_gate(void *h, int gate, int cmd_first)
{
    eq_ref_t *m = (eq_ref_t *)h;
    m->gate = gate;
    m->cmd_first = cmd_first;
}

void eq_ref_set_cycle(void *h, int bd_cnt, int bd_era, int sof, int sof_cmd, int eof,
                      int ld_cnt, int ld_sof, int ld_eof)
{
    eq_ref_t *m = (eq_ref_t *)h;
    m->bd_cnt = bd_cnt;
    for (int l = 0; l < MAXL; l++) m->bd_era[l] = (bd_era >> l) & 1;
    m->bd_sof = sof;
    m->bd_sof_cmd = sof_cmd;
    m->bd_eof = eof;
    m->ld_cnt = ld_cnt;
    m->ld_sof = ld_sof;
    m->ld_eof = ld_eof;
}

/* Outputs of the cycle, which depend on earlier cycles only */
void eq_ref_begin(void *h)
{
    eq_ref_t *m = (eq_ref_t *)h;
    long long t = m->cycle;

    m->out = m->eq_q[t % 3];
    m->eq_q[t % 3].valid = 0;
    if (m->tgt_at_valid && m->tgt_at == t) {
        m->tgt = m->tgt_next;
        m->tgt_at_valid = 0;
    }
    m->mse_vld = 0;
    if (m->mse_rep_valid && m->mse_rep_at == t) {
        m->mse_vld = 1;
        m->mse = m->mse_rep_val;
        m->mse_rep_valid = 0;
    }
}

/* The cycle's inputs and the updates made at its end */
void eq_ref_finish(void *h)
{
    eq_ref_t *m = (eq_ref_t *)h;
    long long t = m->cycle;
    int L = m->lanes, R = m->readers;
    int load = m->bd_sof && m->bd_sof_cmd;
    int push = m->gate && !m->gate_q && m->cmd_first;
    eq_entry_t head, in;

    /* command entry queue: the pop takes the oldest entry before the push,
     * and a push finds room only when fewer than qdepth entries are held at
     * the start of the cycle */
    int room = m->qcount < m->qdepth;
    memset(&head, 0, sizeof(head));
    if (load && m->qcount > 0)
        head = m->q[0];
    if (load && m->qcount == 0)
        m->q_underflow++;
    entry_from_zone(m, &in);
    if (load && m->qcount > 0) {
        for (int i = 1; i < m->qcount; i++) m->q[i - 1] = m->q[i];
        m->qcount--;
    }
    if (push) {
        if (room) m->q[m->qcount++] = in;
        else m->q_overflow++;
    }
    m->gate_q = m->gate;

    /* FIR on the bauds of cycle t */
    int coef[MAXR][TAPS];
    for (int r = 0; r < R; r++)
        for (int k = 0; k < TAPS; k++)
            coef[r][k] = load ? head.seed[r][k] * 16 : (int)asr(m->w[r][k], 4 + FRAC);
    long long base = m->nbaud;
    for (int i = 0; i < m->bd_cnt; i++) {
        for (int r = 0; r < R; r++) m->x[r][(base + i) % HIST] = m->bd_smp[r][i];
        m->e[(base + i) % HIST] = m->bd_era[i];
    }
    m->nbaud += m->bd_cnt;
    eq_out_t o;
    memset(&o, 0, sizeof(o));
    o.valid = 1;
    o.cnt = m->bd_cnt;
    o.sof = m->bd_sof;
    o.sof_cmd = m->bd_sof_cmd;
    o.eof = m->bd_eof;
    for (int i = 0; i < m->bd_cnt; i++) {
        long long n = base + i - 3;
        long long acc = 0;
        for (int r = 0; r < R; r++)
            for (int k = 0; k < TAPS; k++) acc += (long long)coef[r][k] * xget(m, r, n + 3 - k);
        o.smp[i] = sat(asr(acc + 512, 10), 8);
        o.era[i] = eget(m, n);
    }
    m->eq_q[(t + m->fir_lat) % 3] = o;

    /* target snapshot */
    if (m->bd_sof) {
        m->tgt_next = m->bd_sof_cmd ? ((head.g0 & 0xFF) | ((head.g1 & 0xFF) << 8) | ((head.g2 & 0xFF) << 16))
                                    : live_tgt(m);
        m->tgt_at = t + m->fir_lat;
        m->tgt_at_valid = 1;
    }

    /* LMS and error power on the decision stream of cycle t */
    int sc = m->lms_gain & 0x1F, sg = (m->lms_gain >> 8) & 0x1F;
    int g0 = sext((uint32_t)m->g0, 8), g1 = code1(m), g2 = code2(m);
    long long G[MAXR][TAPS], H[2];
    memset(G, 0, sizeof(G));
    memset(H, 0, sizeof(H));
    if (m->ld_sof) {
        m->pos = 0;
        m->mse_cnt = 0;
        m->mse_sum = 0;
    }
    int seq[MAXL + 2];
    seq[0] = m->dh1;
    seq[1] = m->dh0;
    for (int i = 0; i < L; i++) seq[i + 2] = m->ld_dec[i];
    int discard = load || t <= m->discard_through;
    for (int i = 0; i < m->ld_cnt; i++) {
        long long n = m->nld + i - 8;
        int pos = m->pos + i;
        int a0 = seq[i + 2] ? 1 : -1, a1 = seq[i + 1] ? 1 : -1, a2 = seq[i] ? 1 : -1;
        int e = m->ld_smp[i] - (g0 * a0 + g1 * a1 + g2 * a2);
        int measured = pos >= 16 && !m->ld_era[i];
        if (!measured) continue;
        if (m->mse_cnt < MSE_WIN) {
            m->mse_sum += (long long)e * e;
            m->mse_cnt++;
        }
        if (discard) continue;
        for (int r = 0; r < R; r++)
            for (int k = 0; k < TAPS; k++) G[r][k] += (long long)e * xget(m, r, n + 3 - k);
        H[0] += (long long)e * a1;
        H[1] += (long long)e * a2;
    }
    m->pos += m->ld_cnt;
    if (m->pos > 16) m->pos = 16;
    m->nld += m->ld_cnt;
    m->dh1 = seq[m->ld_cnt];
    m->dh0 = seq[m->ld_cnt + 1];
    if (m->ld_eof) {
        long long v = m->mse_sum >> 7;
        m->mse_rep_val = (int)(v > 65535 ? 65535 : v);
        m->mse_rep_at = t + 3;
        m->mse_rep_valid = 1;
    }
    if (!discard) {
        int s = (int)(t % PEND);
        m->pend_valid[s] = 1;
        m->pend_at[s] = t + 2;
        memcpy(m->pend_g[s], G, sizeof(G));
        memcpy(m->pend_h[s], H, sizeof(H));
    }

    /* end of cycle t */
    if (load) {
        for (int r = 0; r < R; r++)
            for (int k = 0; k < TAPS; k++)
                m->w[r][k] = (long long)head.seed[r][k] << (8 + FRAC);
        m->g0 = head.g0;
        m->v1 = (long long)head.g1 << (8 + FRAC);
        m->v2 = (long long)head.g2 << (8 + FRAC);
        m->freeze = head.freeze;
        memset(m->pend_valid, 0, sizeof(m->pend_valid));
        m->discard_through = t + m->fir_lat + 2;
    } else {
        for (int s = 0; s < PEND; s++) {
            if (!m->pend_valid[s] || m->pend_at[s] != t) continue;
            m->pend_valid[s] = 0;
            if (m->freeze) continue;
            for (int r = 0; r < R; r++)
                for (int k = 0; k < TAPS; k++)
                    m->w[r][k] = sat_ll(m->w[r][k] - round_s(m->pend_g[s][r][k] * (1LL << FRAC), sc), ACC_W);
            m->v1 = sat_ll(m->v1 + round_s(m->pend_h[s][0] * (1LL << FRAC), sg), ACC_W);
            m->v2 = sat_ll(m->v2 + round_s(m->pend_h[s][1] * (1LL << FRAC), sg), ACC_W);
        }
    }
    m->cycle++;
}

/* One clock cycle */
void eq_ref_step(void *h)
{
    eq_ref_begin(h);
    eq_ref_finish(h);
}

int eq_ref_out_valid(void *h) { return ((eq_ref_t *)h)->out.valid; }
int eq_ref_out_cnt(void *h) { return ((eq_ref_t *)h)->out.cnt; }
int eq_ref_out_marks(void *h)
{
    eq_ref_t *m = (eq_ref_t *)h;
    return m->out.sof | (m->out.sof_cmd << 1) | (m->out.eof << 2);
}
int eq_ref_out_smp(void *h, int lane) { return ((eq_ref_t *)h)->out.smp[lane]; }
int eq_ref_out_era(void *h, int lane) { return ((eq_ref_t *)h)->out.era[lane]; }
int eq_ref_out_tgt(void *h) { return ((eq_ref_t *)h)->tgt; }
int eq_ref_out_mse_vld(void *h) { return ((eq_ref_t *)h)->mse_vld; }
int eq_ref_out_mse(void *h) { return ((eq_ref_t *)h)->mse; }
int eq_ref_tap(void *h, int r, int k) { return (int)asr(((eq_ref_t *)h)->w[r][k], FRAC); }
int eq_ref_queue_errors(void *h) { return ((eq_ref_t *)h)->q_overflow + ((eq_ref_t *)h)->q_underflow; }
int eq_ref_live_tgt(void *h) { return live_tgt((eq_ref_t *)h); }

#ifdef __cplusplus
}
#endif
