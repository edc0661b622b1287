/* ============================================================================
 * servo_gen.c : servo wedge readback generator for the unit testbench
 * ============================================================================
 *
 * Writes a wedge in the format of the Kokopu-RDC Numerics: Servo Demodulator
 * (two-sample cells, symbol 1 as + + - -, Gray dibits, four bursts on their
 * stripes) and reads it back through Lorentzian transitions, noise and an
 * 8-bit ADC.
 */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GEN_MAX 4096
#define PARTS   6

typedef struct {
    uint64_t rng;
    int      length;
    int      smp[GEN_MAX];
    double   clean[GEN_MAX];
    double   dc;
    double   sigma;
    int      rro_flags;
    int      rro_pattern;
    int      rro_bits;
    int      rro_value[2];
    double   rro_scale;
} sv_gen_t;

static double uniform(sv_gen_t *g)
{
    g->rng ^= g->rng << 13;
    g->rng ^= g->rng >> 7;
    g->rng ^= g->rng << 17;
    return (double)(g->rng >> 11) / 9007199254740992.0;
}

static double gauss(sv_gen_t *g)
{
    double u = uniform(g), v = uniform(g);
    if (u < 1e-12) u = 1e-12;
    return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

void *sv_gen_new(int seed)
{
    sv_gen_t *g = (sv_gen_t *)calloc(1, sizeof(sv_gen_t));
    g->rng = 0x9E3779B97F4A7C15ull ^ (uint64_t)(unsigned)seed * 0x100000001B3ull;
    if (!g->rng) g->rng = 1;
    return g;
}

void sv_gen_free(void *h) { free(h); }

int sv_gen_rand(void *h, int range) { return (int)(uniform((sv_gen_t *)h) * range) % range; }

/* RRO fields of the wedges that follow: flags bit 0 records them after burst
 * D, bit 1 leaves the RRO mark erased, bits 2 and 3 record the wrong parity
 * bit for the read and the write value. bits is B (1 to 16), and the values
 * are recorded in their low B bits. scale scales the value dibits. */
void sv_gen_rro(void *h, int flags, int pattern, int bits, int rro_read, int rro_write,
                double scale)
{
    sv_gen_t *g = (sv_gen_t *)h;
    g->rro_flags = flags;
    g->rro_pattern = pattern & 0xFF;
    g->rro_bits = bits < 1 ? 1 : bits > 16 ? 16 : bits;
    g->rro_value[0] = rro_read;
    g->rro_value[1] = rro_write;
    g->rro_scale = scale;
}

/* Overlap of a reader one pitch wide at y with stripes centred on c + 2k */
static double overlap(double y, double c)
{
    double total = 0.0;
    int k0 = (int)floor((y - c) / 2.0), k;
    for (k = k0 - 2; k <= k0 + 2; k++) {
        double lo = c + 2.0 * k - 0.5, hi = lo + 1.0;
        double a = y - 0.5 > lo ? y - 0.5 : lo, b = y + 0.5 < hi ? y + 0.5 : hi;
        if (b > a) total += b - a;
    }
    return total;
}

static void put_symbol(signed char *cells, int *at, int one)
{
    int k;
    for (k = 0; k < 4; k++) cells[(*at)++] = (signed char)(((k < 2) == (one != 0)) ? 1 : -1);
}

/* Build the wedge. Lengths in samples from the gate rise; mark_end is where
 * the mark's last sample is written. Returns the wedge's sample count. */
int sv_gen_wedge(void *h, int lead, int pre_symbols, int pattern, int mark, int gray_bits,
                 int boff, int blen, int bsp, int period, int track, double offset, double amp,
                 double gray_scale, double sigma, double dc, double phase, double pw50)
{
    static signed char cells[PARTS][GEN_MAX / 2];
    sv_gen_t *g = (sv_gen_t *)h;
    double weight[PARTS];
    const double centre[4] = {0.5, -0.5, 0.0, 1.0};
    int ncell = GEN_MAX / 2, part, at, i, k, mark_end, tracks[2], rro_start, rro_end, end;
    double y = track + offset;

    memset(cells, -1, sizeof cells);
    for (part = 0; part < PARTS; part++)
        for (i = 0; i < ncell; i++) cells[part][i] = -1;

    /* the two tracks under the reader */
    tracks[0] = track;
    tracks[1] = offset >= 0.0 ? track + 1 : track - 1;
    weight[0] = 1.0 - fabs(offset);
    weight[1] = fabs(offset);
    for (part = 0; part < 2; part++) {
        int t = tracks[part] & 0xFFFF;
        int gray = t ^ (t >> 1);
        at = lead / 2;
        for (i = 0; i < pre_symbols; i++) put_symbol(cells[part], &at, 1);
        for (i = 0; i < 16; i++) put_symbol(cells[part], &at, mark ? (pattern >> (15 - i)) & 1 : 1);
        for (i = gray_bits - 1; i >= 0; i--) {
            int one = (gray >> i) & 1;
            put_symbol(cells[part], &at, one);
            put_symbol(cells[part], &at, !one);
        }
    }
    mark_end = lead + 8 * (pre_symbols + 16) - 1;

    /* bursts */
    for (k = 0; k < 4; k++) {
        int start = mark_end + boff + k * bsp;
        weight[2 + k] = overlap(y, centre[k]);
        for (i = 0; i < blen; i++) {
            int n = start + i;
            if (n / 2 < ncell) cells[2 + k][n / 2] = (signed char)(((i % period) < period / 2) ? 1 : -1);
        }
    }

    /* RRO pad, mark and value dibits on both tracks, after burst D */
    end = mark_end + boff + 3 * bsp + blen;
    rro_start = end + 16 + 64;
    rro_end = rro_start + 32 * (g->rro_bits + 1);
    if ((g->rro_flags & 1) && rro_end / 2 < ncell) {
        for (part = 0; part < 2; part++) {
            int v;
            at = (end + 16) / 2;
            for (i = 0; i < 8; i++) {
                if (g->rro_flags & 2) at += 4;
                else put_symbol(cells[part], &at, (g->rro_pattern >> (7 - i)) & 1);
            }
            for (v = 0; v < 2; v++) {
                int parity = (g->rro_flags >> (2 + v)) & 1;
                for (i = g->rro_bits - 1; i >= 0; i--) {
                    int one = (g->rro_value[v] >> i) & 1;
                    parity ^= one;
                    put_symbol(cells[part], &at, one);
                    put_symbol(cells[part], &at, !one);
                }
                put_symbol(cells[part], &at, parity);
                put_symbol(cells[part], &at, !parity);
            }
        }
        end = rro_end;
    }

    g->length = end + 32;
    if (g->length > GEN_MAX) g->length = GEN_MAX;
    g->sigma = sigma;
    g->dc = dc;

    /* readback */
    for (i = 0; i < g->length; i++) {
        double t = i + phase, v = 0.0;
        int c0 = (int)floor(t / 2.0) - 12, c1 = c0 + 24;
        for (part = 0; part < PARTS; part++) {
            double wscale = weight[part];
            int c;
            if (wscale == 0.0) continue;
            for (c = c0; c <= c1; c++) {
                double step, u;
                int prev, cur;
                if (c < 1 || c >= ncell) continue;
                prev = cells[part][c - 1];
                cur = cells[part][c];
                if (prev == cur) continue;
                step = (cur - prev) / 2.0;
                /* Gray cells are scaled for the low-confidence cases */
                if (part < 2 && 2 * c >= mark_end + 1 && 2 * c < mark_end + 1 + 16 * gray_bits)
                    step *= gray_scale;
                if (part < 2 && (g->rro_flags & 1) && 2 * c >= rro_start && 2 * c < rro_end)
                    step *= g->rro_scale;
                u = t - (2.0 * c - 0.5);
                v += wscale * step * amp / (1.0 + (2.0 * u / pw50) * (2.0 * u / pw50));
            }
        }
        g->clean[i] = v;
        v += dc + sigma * gauss(g);
        v = floor(v + 0.5);
        g->smp[i] = v > 127 ? 127 : v < -128 ? -128 : (int)v;
    }
    return g->length;
}

/* Sample n of the wedge, or idle noise past its end */
int sv_gen_sample(void *h, int n)
{
    sv_gen_t *g = (sv_gen_t *)h;
    double v;
    if (n >= 0 && n < g->length) return g->smp[n];
    v = floor(g->dc + g->sigma * gauss(g) + 0.5);
    return v > 127 ? 127 : v < -128 ? -128 : (int)v;
}

/* Mark correlation at sample n of the noisy (clean 0) or noiseless (clean 1)
 * readback; the DC cancels in every symbol value */
static double mark_corr(const sv_gen_t *g, int clean, int pattern, int n)
{
    double c = 0.0;
    int j, k;
    for (j = 0; j < 16; j++) {
        int at = n - 8 * (15 - j);
        double s = 0.0;
        if (at < 7 || at >= g->length) continue;
        for (k = 0; k < 8; k++) {
            double x = clean ? g->clean[at - 7 + k] : g->smp[at - 7 + k];
            s += (k == 0 || k == 1 || k == 6 || k == 7) ? x : -x;
        }
        c += ((pattern >> (15 - j)) & 1) ? s : -s;
    }
    return c;
}

/* Sample of the largest noiseless mark correlation from ws to we, the true
 * mark position of the last wedge */
int sv_gen_clean_peak(void *h, int pattern, int ws, int we)
{
    sv_gen_t *g = (sv_gen_t *)h;
    double best = -1e300;
    int n, at = -1;
    for (n = ws; n <= we; n++) {
        double c = mark_corr(g, 1, pattern, n);
        if (c > best) {
            best = c;
            at = n;
        }
    }
    return at;
}

/* Largest noisy mark correlation from the first sample from ws to we at or
 * above thr to the seven samples after it, the earliest on a tie, or -1 */
int sv_gen_window_peak(void *h, int pattern, int thr, int ws, int we)
{
    sv_gen_t *g = (sv_gen_t *)h;
    int n, k, at;
    double best;
    for (n = ws; n <= we; n++) {
        if (mark_corr(g, 0, pattern, n) < thr) continue;
        best = mark_corr(g, 0, pattern, n);
        at = n;
        for (k = n + 1; k < n + 8; k++) {
            double c = mark_corr(g, 0, pattern, k);
            if (c > best) {
                best = c;
                at = k;
            }
        }
        return at;
    }
    return -1;
}

/* First local maximum at or above thr from ws to we in the noisy readback,
 * or -1: where a search for the first local maximum would place the mark */
int sv_gen_first_peak(void *h, int pattern, int thr, int ws, int we)
{
    sv_gen_t *g = (sv_gen_t *)h;
    int n;
    for (n = ws; n <= we; n++) {
        double c = mark_corr(g, 0, pattern, n);
        if (c >= thr && c >= mark_corr(g, 0, pattern, n + 1)) return n;
    }
    return -1;
}

#ifdef __cplusplus
}
#endif
