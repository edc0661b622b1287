/* ============================================================================
 * servo_ref.c : servo demodulator reference, one sample at a time
 * ============================================================================
 *
 * Written from the Kokopu-RDC Numerics: Servo Demodulator. Every value is
 * formed for each sample index by the chapter's equations, with no pipeline.
 */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

static int64_t shr(int64_t v, int n) { return v >= 0 ? v >> n : -((-v + (1LL << n) - 1) >> n); }

static int sat(int64_t v, int bits)
{
    int64_t hi = (1LL << (bits - 1)) - 1, lo = -(1LL << (bits - 1));
    return (int)(v > hi ? hi : v < lo ? lo : v);
}

static const int cs_first[9] = {127, 125, 117, 106, 90, 71, 49, 25, 0};

static int cs(int m)
{
    m &= 31;
    if (m <= 8) return cs_first[m];
    if (m <= 16) return -cs_first[16 - m];
    if (m <= 24) return -cs_first[m - 16];
    return cs_first[32 - m];
}

typedef struct {
    int found, pos, track, conf, low, pes, named, amp[4];
    uint64_t word;
    int rro_outcome, rro_pos, rro_named, rro_fall;
    uint64_t rro_word;
} sv_ref_out_t;

/* How an RRO word was formed, as the model numbers it */
#define RRO_OFF     -1
#define RRO_DECODED 0
#define RRO_NO_MARK 1
#define RRO_GATE    2
#define RRO_MISSING 3

/* Mark correlation at sample n */
static int64_t mark_corr(const int *s, int n, int pattern)
{
    int64_t c = 0;
    int j;
    for (j = 0; j < 16; j++) c += (((pattern >> (15 - j)) & 1) ? 1 : -1) * (int64_t)s[n - 8 * (15 - j)];
    return c;
}

/* RRO mark correlation at sample n */
static int64_t rro_corr(const int *s, int n, int pattern)
{
    int64_t c = 0;
    int j;
    for (j = 0; j < 8; j++) c += (((pattern >> (7 - j)) & 1) ? 1 : -1) * (int64_t)s[n - 8 * (7 - j)];
    return c;
}

/* B-bit two's complement value of bits u_first (most significant) onwards */
static int rro_value(const int *u, int first, int bits)
{
    int v = 0, i;
    for (i = 0; i < bits; i++) v = (v << 1) | u[first + i];
    if (u[first]) v -= 1 << bits;
    return v;
}

/* RRO field behind the mark at o->pos. fall is the first cycle, counted from
 * the cycle of sample 0, with the gate low after the wedge's start, or -1.
 * Returns the sample count the field needs, or -1 when count is too small. */
static int sv_ref_rro(const int *s, int count, int lanes, uint32_t rro, uint32_t rwin,
                      uint32_t rmark, int cthr, int fall, int wedge, sv_ref_out_t *o)
{
    int bits = (int)((rro >> 8) & 0x1F), rthr = (int)(rro >> 16);
    int rs = (int)(rwin & 0xFFF), re = (int)((rwin >> 16) & 0xFFF);
    int pattern = (int)(rmark & 0xFF);
    int u[34], weakest = 1 << 20, parity[2] = {0, 0}, n, first = -1, i, end;
    int64_t best;

    if (bits == 0) bits = 1;
    if (bits > 16) bits = 16;
    o->rro_word = ((uint64_t)(wedge & 0xFFFF) << 48) | 0x81u;

    /* first crossing, then the largest of the next 8 samples */
    for (n = o->pos + rs; n <= o->pos + re; n++) {
        if (n >= count) return -1;
        if (rro_corr(s, n, pattern) >= rthr) {
            first = n;
            break;
        }
    }
    if (first < 0) {
        end = o->pos + re;
        o->rro_named = end;
        o->rro_outcome = fall >= 0 && fall <= end / lanes ? RRO_GATE : RRO_NO_MARK;
        return end + 1;
    }
    if (first + 7 >= count) return -1;
    o->rro_pos = first;
    best = rro_corr(s, first, pattern);
    for (n = first + 1; n < first + 8; n++) {
        if (rro_corr(s, n, pattern) > best) {
            best = rro_corr(s, n, pattern);
            o->rro_pos = n;
        }
    }
    end = o->rro_pos + 32 * (bits + 1);
    o->rro_named = end;
    if (end >= count) return -1;
    if (fall >= 0 && fall <= end / lanes) {
        o->rro_outcome = RRO_GATE;
        return end + 1;
    }

    /* dibit decisions, parity and confidence */
    for (i = 0; i < 2 * bits + 2; i++) {
        int e = o->rro_pos + 16 * (i + 1);
        int h = s[e - 8] - s[e];
        u[i] = h > 0;
        parity[i > bits] ^= u[i];
        if (abs(h) < weakest) weakest = abs(h);
    }
    {
        int read = rro_value(u, 0, bits), write = rro_value(u, bits + 1, bits);
        int conf = (weakest >> 4) > 255 ? 255 : weakest >> 4;
        o->rro_outcome = RRO_DECODED;
        o->rro_word = ((uint64_t)(wedge & 0xFFFF) << 48) | ((uint64_t)(read & 0xFFFF) << 32) |
                      ((uint64_t)(write & 0xFFFF) << 16) | ((uint64_t)conf << 8) | 0x80u |
                      (uint64_t)(conf < cthr ? 2 : 0) | (uint64_t)(parity[0] ? 4 : 0) |
                      (uint64_t)(parity[1] ? 8 : 0);
    }
    return end + 1;
}

/* Demodulate the samples of a wedge from sample 0. Returns the sample count the
 * wedge needs, or -1 when count is too small. */
static int sv_ref_run(const int *x, int count, int lanes, uint32_t sam, uint32_t win, uint32_t fmt,
                      uint32_t burst, uint32_t rro, uint32_t rwin, uint32_t rmark, int fall,
                      int wedge, sv_ref_out_t *o)
{
    int pattern = (int)(sam & 0xFFFF), thr = (int)(sam >> 16);
    int ws = (int)(win & 0xFFF), we = (int)((win >> 16) & 0xFFF);
    int gbits = (int)(fmt & 0x1F), period = (int)((fmt >> 8) & 3);
    int cthr = (int)((fmt >> 16) & 0xFF), gain = (int)((fmt >> 24) & 0xFF);
    int boff = (int)(burst & 0xFFF), blen = (int)((burst >> 12) & 0xFF);
    int bsp = (int)((burst >> 20) & 0x1FF);
    int step = period == 0 ? 4 : period == 1 ? 2 : 1;
    int *z, *s, n, j, k, dc;
    int64_t sum = 0;

    memset(o, 0, sizeof *o);
    o->rro_outcome = (rro & 1u) ? RRO_MISSING : RRO_OFF;
    o->rro_named = -1;
    o->rro_pos = -1;
    o->rro_word = ((uint64_t)(wedge & 0xFFFF) << 48) | 0x81u;
    if (gbits > 16) gbits = 16;
    if (count < we + 8) return -1;
    z = (int *)calloc((size_t)count, sizeof(int));
    s = (int *)calloc((size_t)count, sizeof(int));

    /* DC and gain */
    for (n = 0; n < 64; n++) sum += x[n];
    dc = (int)shr(sum + 32, 6);
    for (n = 0; n < count; n++) {
        int use = n >= 64 + 2 * lanes ? dc : 0;
        z[n] = sat(shr((int64_t)(x[n] - use) * gain + 8, 4), 10);
    }
    for (n = 7; n < count; n++)
        s[n] = z[n - 7] + z[n - 6] - z[n - 5] - z[n - 4] - z[n - 3] - z[n - 2] + z[n - 1] + z[n];

    /* mark search: first crossing, then the largest of the next 8 samples */
    o->found = 0;
    for (n = ws; n <= we && !o->found; n++) {
        int64_t best;
        int later;
        if (n < 127) continue;
        best = mark_corr(s, n, pattern);
        if (best < thr) continue;
        o->found = 1;
        o->pos = n;
        for (later = n + 1; later < n + 8; later++) {
            if (mark_corr(s, later, pattern) > best) {
                best = mark_corr(s, later, pattern);
                o->pos = later;
            }
        }
    }
    if (!o->found) {
        o->named = we;
        o->word = ((uint64_t)(wedge & 0xFFFF) << 48) | 1u;
        free(z);
        free(s);
        return we + 8;
    }

    /* samples needed */
    {
        int need = o->pos + boff + 3 * bsp + blen;
        int need_gray = o->pos + 16 * gbits + 1;
        if (need_gray > need) need = need_gray;
        if (count < need) {
            free(z);
            free(s);
            return -1;
        }
    }

    /* Gray code and confidence */
    {
        int gw = 0, weakest = 8191, i;
        for (i = 0; i < gbits; i++) {
            int e = o->pos + 16 * (i + 1);
            int d = s[e - 8] - s[e];
            gw = (gw << 1) | (d > 0);
            if (abs(d) < weakest) weakest = abs(d);
        }
        o->track = 0;
        for (i = 0; i < 16; i++) o->track ^= gw >> i;
        o->track &= 0xFFFF;
        o->conf = (weakest >> 4) > 255 ? 255 : weakest >> 4;
        o->low = o->conf < cthr;
    }

    /* bursts */
    for (k = 0; k < 4; k++) {
        int64_t bi = 0, bq = 0, xx, yy;
        int b = o->pos + boff + k * bsp, i;
        for (j = 0; j < blen; j++) {
            int m = (step * j) & 31;
            bi += (int64_t)z[b + j] * cs(m);
            bq += (int64_t)z[b + j] * cs((m + 24) & 31);
        }
        xx = bi < 0 ? -bi : bi;
        yy = bq < 0 ? -bq : bq;
        for (i = 0; i < 8; i++) {
            int64_t xs = shr(xx, i), ys = shr(yy, i);
            if (yy >= 0) {
                xx = xx + ys;
                yy = yy - xs;
            } else {
                xx = xx - ys;
                yy = yy + xs;
            }
        }
        o->amp[k] = (int)xx;
    }
    o->named = o->pos + boff + 3 * bsp + blen - 1;

    /* PES */
    {
        int64_t nn = (int64_t)o->amp[0] - o->amp[1], mm = (int64_t)o->amp[2] - o->amp[3];
        int64_t ss = (int64_t)o->amp[0] + o->amp[1] + o->amp[2] + o->amp[3];
        int64_t an, am, q, v;
        if (o->track & 1) {
            nn = -nn;
            mm = -mm;
        }
        an = nn < 0 ? -nn : nn;
        am = mm < 0 ? -mm : mm;
        if (ss == 0) {
            o->pes = 0;
        } else if (an <= am) {
            q = (8192 * an + ss) / (2 * ss);
            o->pes = (int)(nn < 0 ? -q : q);
        } else {
            q = (8192 * am + ss) / (2 * ss);
            v = 2048 - (mm < 0 ? -q : q);
            o->pes = (int)(nn < 0 ? -v : v);
        }
    }
    o->word = ((uint64_t)(wedge & 0xFFFF) << 48) | ((uint64_t)o->track << 32) |
              ((uint64_t)(o->pes & 0xFFFF) << 16) | ((uint64_t)o->conf << 8) |
              (uint64_t)(o->low ? 2 : 0);
    {
        int need = o->named + 1 > we + 8 ? o->named + 1 : we + 8;
        if (rro & 1u) {
            int field = sv_ref_rro(s, count, lanes, rro, rwin, rmark, cthr, fall, wedge, o);
            need = field < 0 ? -1 : field > need ? field : need;
        }
        free(z);
        free(s);
        return need;
    }
}

/* ---------------------------------------------------------------------------
 * Testbench interface: a log of reader 0's samples by ADC cycle
 * ------------------------------------------------------------------------- */
#define LOG_CYCLES 8192

typedef struct {
    int lanes;
    int smp[LOG_CYCLES][8];
    long long last;
    signed char gate[LOG_CYCLES];
    long long gate_last;
    long long first;
    sv_ref_out_t out;
} sv_ref_t;

void *sv_ref_new(int lanes)
{
    sv_ref_t *r = (sv_ref_t *)calloc(1, sizeof(sv_ref_t));
    r->lanes = lanes;
    r->last = -1;
    r->gate_last = -1;
    return r;
}

void sv_ref_free(void *h) { free(h); }

void sv_ref_log(void *h, long long cycle, int lane, int value)
{
    sv_ref_t *r = (sv_ref_t *)h;
    r->smp[cycle % LOG_CYCLES][lane] = value;
    r->last = cycle;
}

/* servo_gate at the block's port in a cycle. Without any call the gate is
 * taken as high throughout. */
void sv_ref_gate(void *h, long long cycle, int level)
{
    sv_ref_t *r = (sv_ref_t *)h;
    r->gate[cycle % LOG_CYCLES] = (signed char)(level != 0);
    r->gate_last = cycle;
}

/* Predict the wedge whose sample 0 is lane 0 of ADC cycle first, with the
 * RRO registers. Returns 0 when more cycles must be logged first, 1 when the
 * prediction is made. */
int sv_ref_predict_rro(void *h, long long first, int sam, int win, int fmt, int burst, int rro,
                       int rwin, int rmark, int wedge)
{
    sv_ref_t *r = (sv_ref_t *)h;
    long long have = r->last - first + 1;
    long long c;
    int count, n, rc, fall = -1;
    int *x;

    if (r->gate_last >= 0 && r->gate_last - first + 1 < have) have = r->gate_last - first + 1;
    if (have <= 0) return 0;
    if (have > LOG_CYCLES - 16) have = LOG_CYCLES - 16;
    count = (int)have * r->lanes;

    /* the wedge starts in the cycle after sample 0's, so the gate counts from the one after that */
    if (r->gate_last >= 0)
        for (c = first + 2; c < first + have && fall < 0; c++)
            if (!r->gate[c % LOG_CYCLES]) fall = (int)(c - first);

    x = (int *)malloc((size_t)count * sizeof(int));
    for (n = 0; n < count; n++) x[n] = r->smp[(first + n / r->lanes) % LOG_CYCLES][n % r->lanes];
    rc = sv_ref_run(x, count, r->lanes, (uint32_t)sam, (uint32_t)win, (uint32_t)fmt, (uint32_t)burst,
                    (uint32_t)rro, (uint32_t)rwin, (uint32_t)rmark, fall, wedge, &r->out);
    r->out.rro_fall = fall;
    r->first = first;
    free(x);
    return rc >= 0;
}

/* As sv_ref_predict_rro with the RRO fields disabled */
int sv_ref_predict(void *h, long long first, int sam, int win, int fmt, int burst, int wedge)
{
    return sv_ref_predict_rro(h, first, sam, win, fmt, burst, 0, 0, 0, wedge);
}

long long sv_ref_word(void *h) { return (long long)((sv_ref_t *)h)->out.word; }
int sv_ref_named(void *h) { return ((sv_ref_t *)h)->out.named; }
int sv_ref_found(void *h) { return ((sv_ref_t *)h)->out.found; }
int sv_ref_pos(void *h) { return ((sv_ref_t *)h)->out.pos; }

/* PES word due cycle, when no earlier word waits */
long long sv_ref_pes_due(void *h)
{
    sv_ref_t *r = (sv_ref_t *)h;
    return r->first + r->out.named / r->lanes + (r->out.found ? 33 : 26);
}

/* RRO word of the last prediction, its outcome (-1 with the fields disabled),
 * the RRO mark position q, and the cycle it is due when its PES word was
 * taken in the cycle it was offered */
long long sv_ref_rro_word(void *h) { return (long long)((sv_ref_t *)h)->out.rro_word; }
int sv_ref_rro_outcome(void *h) { return ((sv_ref_t *)h)->out.rro_outcome; }
int sv_ref_rro_pos(void *h) { return ((sv_ref_t *)h)->out.rro_pos; }

long long sv_ref_rro_due(void *h)
{
    sv_ref_t *r = (sv_ref_t *)h;
    long long after = sv_ref_pes_due(h) + 1, due;
    switch (r->out.rro_outcome) {
    case RRO_DECODED:
    case RRO_NO_MARK: due = r->first + r->out.rro_named / r->lanes + 11; break;
    case RRO_GATE: due = r->first + r->out.rro_fall + 11; break;
    default: due = after; break;
    }
    return due > after ? due : after;
}

#ifdef __cplusplus
}
#endif
