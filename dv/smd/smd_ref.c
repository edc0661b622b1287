/* ============================================================================
 * smd_ref.c : sync-mark detector reference model, one baud at a time
 * ============================================================================
 *
 * Written from the Kokopu-RDC Numerics: Sync-Mark Detector. Each group is
 * processed by the chapter's steps in order, one index at a time.
 */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define RING 4096
#define SM1  0x80F5B4A3u
#define SM2  0x548C1BE0u

enum { PH_IDLE, PH_PRE, PH_SM1, PH_SM2 };

typedef struct {
    int valid, pre, track, align, rec, fail, idx;
} smd_ev_t;

typedef struct {
    int lanes;
    /* inputs */
    int vld, cnt, sof, eof, dec[8];
    uint32_t cfg, win;
    /* decisions by global position */
    long long gpos;
    int d[RING];
    /* fragment state */
    int phase, tracked, run;
    long long base_next, p;
    /* events */
    smd_ev_t q[3];
    smd_ev_t out;
    int hold_idx, hold_rec;
    long long cycle;
} smd_ref_t;

static int dget(const smd_ref_t *m, long long g) { return g < 0 ? 0 : m->d[g % RING]; }

static int mark_errors(const smd_ref_t *m, long long gend, uint32_t mark)
{
    int e = 0;
    for (int j = 0; j < 32; j++) e += dget(m, gend - 31 + j) != (int)((mark >> (31 - j)) & 1u);
    return e;
}

void *smd_ref_new(int lanes)
{
    smd_ref_t *m = (smd_ref_t *)calloc(1, sizeof(smd_ref_t));
    m->lanes = lanes;
    return m;
}

void smd_ref_free(void *h) { free(h); }

void smd_ref_set(void *h, int vld, int cnt, int dec, int sof, int eof, int cfg, int win)
{
    smd_ref_t *m = (smd_ref_t *)h;
    m->vld = vld;
    m->cnt = cnt;
    for (int i = 0; i < 8; i++) m->dec[i] = (dec >> i) & 1;
    m->sof = sof;
    m->eof = eof;
    m->cfg = (uint32_t)cfg;
    m->win = (uint32_t)win;
}

void smd_ref_step(void *h)
{
    smd_ref_t *m = (smd_ref_t *)h;
    long long t = m->cycle;
    smd_ev_t ev;

    m->out = m->q[t % 3];
    m->q[t % 3].valid = 0;
    if (m->out.valid && m->out.align) {
        m->hold_idx = m->out.idx;
        m->hold_rec = m->out.rec;
    }

    memset(&ev, 0, sizeof(ev));
    ev.valid = 1;
    if (m->vld) {
        int thr = (int)(m->cfg & 3u);
        int run_len = (int)((m->cfg >> 8) & 0xFFu);
        long long w0 = m->win & 0x3FFu, w1 = (m->win >> 10) & 0x3FFu, w2 = (m->win >> 20) & 0x3FFu;
        if (thr == 3) thr = 2;
        if (run_len == 0) run_len = 1;

        /* step 1 */
        long long base = m->sof ? 0 : m->base_next;
        if (m->sof) {
            m->phase = PH_PRE;
            m->tracked = 0;
            m->run = 0;
        }
        for (int i = 0; i < m->cnt; i++) m->d[(m->gpos + i) % RING] = m->dec[i];
        long long last = base + m->cnt - 1;
        int phase = m->phase;

        /* steps 2 to 4, one index at a time in the phase the group started in */
        int done = 0;
        for (int i = 0; i < m->cnt; i++) {
            long long k = base + i, g = m->gpos + i;
            int in_pat = k >= 2 && dget(m, g) != dget(m, g - 2);
            m->run = in_pat ? (m->run < 255 ? m->run + 1 : 255) : 0;
            if (done) continue;
            if (phase == PH_PRE && m->run >= run_len && k < w0) {
                ev.pre = 1;
                m->p = k;
                m->phase = PH_SM1;
                done = 1;
            } else if (phase == PH_SM1 && k >= m->p + 31 && k < m->p + 31 + w1 &&
                       mark_errors(m, g, SM1) <= thr) {
                ev.track = 1;
                ev.align = 1;
                ev.idx = (int)((k + 1) & 0xFFFF);
                ev.rec = 0;
                m->phase = PH_IDLE;
                done = 1;
            } else if (phase == PH_SM2 && k >= m->p + 1087 && k < m->p + 1087 + w2 &&
                       mark_errors(m, g, SM2) <= thr) {
                ev.align = 1;
                ev.idx = (int)((k - 1055) & 0xFFFF);
                ev.rec = 1;
                m->phase = PH_IDLE;
                done = 1;
            }
        }
        if (!done) {
            if (phase == PH_PRE && last >= w0 - 1) {
                ev.fail = 1;
                ev.track = 1;
                m->phase = PH_IDLE;
            } else if (phase == PH_SM1 && last >= m->p + 30 + w1) {
                ev.track = 1;
                m->phase = PH_SM2;
            } else if (phase == PH_SM2 && last >= m->p + 1086 + w2) {
                ev.fail = 1;
                m->phase = PH_IDLE;
            }
        }
        if (ev.track) m->tracked = 1;

        /* step 5 */
        if (m->eof && m->phase != PH_IDLE) {
            ev.fail = 1;
            if (!m->tracked) ev.track = 1;
            m->tracked = 1;
            m->phase = PH_IDLE;
        }
        m->gpos += m->cnt;
        m->base_next = base + m->cnt;
    }
    m->q[(t + 2) % 3] = ev;
    m->cycle++;
}

int smd_ref_out(void *h)
{
    smd_ref_t *m = (smd_ref_t *)h;
    smd_ev_t *o = &m->out;
    if (!o->valid) return 0;
    return o->pre | (o->track << 1) | (o->align << 2) | (o->fail << 3);
}
int smd_ref_out_idx(void *h) { return ((smd_ref_t *)h)->hold_idx; }
int smd_ref_out_rec(void *h) { return ((smd_ref_t *)h)->hold_rec; }

#ifdef __cplusplus
}
#endif
