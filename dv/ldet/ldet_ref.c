/* ============================================================================
 * ldet_ref.c : loop detector reference model, cycle by cycle
 * ============================================================================
 *
 * Written from the Kokopu-RDC Numerics: Loop Detector. The decision of a baud
 * is found by a plain search over its window (forward and backward minima as
 * the chapter states), with no pipelining.
 */
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAXL  8
#define HIST  65536
#define WARM  6
#define AHEAD 5

typedef struct {
    int valid, cnt, sof, sof_cmd, eof;
    int dec[MAXL], smp[MAXL], era[MAXL], ideal[MAXL], yg[MAXL][3];
} ld_out_t;

typedef struct {
    int lanes;
    int cnt, sof, sof_cmd, eof, tgt;
    int smp[MAXL], era[MAXL];
    long long cycle;
    long long nbaud;
    int y[HIST], e[HIST];
    int dh1, dh0;
    ld_out_t q[4];
    ld_out_t out;
} ldet_ref_t;

static int sext8(int v)
{
    v &= 0xFF;
    return v >= 128 ? v - 256 : v;
}

static int sat8(int v) { return v > 127 ? 127 : v < -128 ? -128 : v; }

static int yget(const ldet_ref_t *m, long long n) { return n < 0 ? 0 : m->y[n % HIST]; }
static int eget(const ldet_ref_t *m, long long n) { return n < 0 ? 0 : m->e[n % HIST]; }

/* metric of baud k on branch (a, b, c), symbols as bits */
static int metric(const ldet_ref_t *m, long long k, int a, int b, int c, const int g[3])
{
    if (eget(m, k)) return 0;
    int ideal = g[0] * (a ? 1 : -1) + g[1] * (b ? 1 : -1) + g[2] * (c ? 1 : -1);
    int d = yget(m, k) - ideal;
    return d < 0 ? -d : d;
}

static int decide(const ldet_ref_t *m, long long n, const int g[3])
{
    int F[4], B[4], nf[4];
    /* forward, state index 2a + b */
    for (int s = 0; s < 4; s++) F[s] = 0;
    for (long long k = n - WARM; k <= n; k++) {
        for (int a = 0; a < 2; a++)
            for (int b = 0; b < 2; b++) {
                int best = 1 << 30;
                for (int c = 0; c < 2; c++) {
                    int v = F[2 * b + c] + metric(m, k, a, b, c, g);
                    if (v < best) best = v;
                }
                nf[2 * a + b] = best;
            }
        memcpy(F, nf, sizeof(F));
    }
    /* backward */
    for (int s = 0; s < 4; s++) B[s] = 0;
    for (long long k = n + AHEAD - 1; k >= n; k--) {
        for (int a = 0; a < 2; a++)
            for (int b = 0; b < 2; b++) {
                int best = 1 << 30;
                for (int c = 0; c < 2; c++) {
                    int v = metric(m, k + 1, c, a, b, g) + B[2 * c + a];
                    if (v < best) best = v;
                }
                nf[2 * a + b] = best;
            }
        memcpy(B, nf, sizeof(B));
    }
    int t0 = F[0] + B[0] < F[1] + B[1] ? F[0] + B[0] : F[1] + B[1];
    int t1 = F[2] + B[2] < F[3] + B[3] ? F[2] + B[2] : F[3] + B[3];
    return t1 < t0;
}

void *ldet_ref_new(int lanes)
{
    ldet_ref_t *m = (ldet_ref_t *)calloc(1, sizeof(ldet_ref_t));
    m->lanes = lanes;
    return m;
}

void ldet_ref_free(void *h) { free(h); }

void ldet_ref_set_lane(void *h, int lane, int smp, int era)
{
    ldet_ref_t *m = (ldet_ref_t *)h;
    m->smp[lane] = smp;
    m->era[lane] = era;
}

void ldet_ref_set_cycle(void *h, int cnt, int sof, int sof_cmd, int eof, int tgt)
{
    ldet_ref_t *m = (ldet_ref_t *)h;
    m->cnt = cnt;
    m->sof = sof;
    m->sof_cmd = sof_cmd;
    m->eof = eof;
    m->tgt = tgt;
}

void ldet_ref_step(void *h)
{
    ldet_ref_t *m = (ldet_ref_t *)h;
    long long t = m->cycle;
    int g[3] = {sext8(m->tgt), sext8(m->tgt >> 8), sext8(m->tgt >> 16)};

    m->out = m->q[t % 4];
    m->q[t % 4].valid = 0;

    long long base = m->nbaud;
    for (int i = 0; i < m->cnt; i++) {
        m->y[(base + i) % HIST] = m->smp[i];
        m->e[(base + i) % HIST] = m->era[i];
    }
    m->nbaud += m->cnt;

    ld_out_t o;
    memset(&o, 0, sizeof(o));
    o.valid = 1;
    o.cnt = m->cnt;
    o.sof = m->sof;
    o.sof_cmd = m->sof_cmd;
    o.eof = m->eof;
    int seq[MAXL + 2];
    seq[0] = m->dh1;
    seq[1] = m->dh0;
    for (int i = 0; i < m->cnt; i++) {
        long long n = base + i - AHEAD;
        o.dec[i] = decide(m, n, g);
        seq[i + 2] = o.dec[i];
        o.smp[i] = yget(m, n);
        o.era[i] = eget(m, n);
        int a0 = seq[i + 2] ? 1 : -1, a1 = seq[i + 1] ? 1 : -1, a2 = seq[i] ? 1 : -1;
        o.ideal[i] = sat8(g[0] * a0 + g[1] * a1 + g[2] * a2);
        for (int j = 0; j < 3; j++) o.yg[i][j] = o.smp[i] * g[j];
    }
    if (m->cnt > 0) {
        m->dh1 = seq[m->cnt];
        m->dh0 = seq[m->cnt + 1];
    }
    m->q[(t + 3) % 4] = o;
    m->cycle++;
}

int ldet_ref_out_cnt(void *h) { return ((ldet_ref_t *)h)->out.cnt; }
int ldet_ref_out_marks(void *h)
{
    ldet_ref_t *m = (ldet_ref_t *)h;
    return m->out.sof | (m->out.sof_cmd << 1) | (m->out.eof << 2);
}
int ldet_ref_out_dec(void *h, int lane) { return ((ldet_ref_t *)h)->out.dec[lane]; }
int ldet_ref_out_smp(void *h, int lane) { return ((ldet_ref_t *)h)->out.smp[lane]; }
int ldet_ref_out_era(void *h, int lane) { return ((ldet_ref_t *)h)->out.era[lane]; }
int ldet_ref_out_ideal(void *h, int lane) { return ((ldet_ref_t *)h)->out.ideal[lane]; }
int ldet_ref_out_yg(void *h, int lane, int j) { return ((ldet_ref_t *)h)->out.yg[lane][j]; }

#ifdef __cplusplus
}
#endif
