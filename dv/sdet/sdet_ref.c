/* ============================================================================
 * sdet_ref.c : soft-detector channel source and reference detector
 * ============================================================================ */

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAXN   65536
#define WIN    32
#define PAT    8
#define BIG    ((int64_t)1 << 50)

/* ---------------------------------------------------------------------------
 * Random source
 * ------------------------------------------------------------------------- */
static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static uint64_t rng_next(void)
{
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 0x2545F4914F6CDD1Dull;
}

static double rng_unit(void)
{
    return ((double)(rng_next() >> 11) + 0.5) / 9007199254740992.0;
}

static double rng_gauss(void)
{
    double u1 = rng_unit();
    double u2 = rng_unit();
    return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

void sdet_seed(int seed)
{
    rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(unsigned)seed * 0xD1B54A32D192ED03ull);
    if (rng_state == 0)
        rng_state = 1;
    for (int i = 0; i < 8; i++)
        rng_next();
}

int sdet_rand(int range)
{
    return range <= 0 ? 0 : (int)(rng_next() % (uint64_t)range);
}

/* ---------------------------------------------------------------------------
 * Fragment
 * ------------------------------------------------------------------------- */
static int frag_n;
static int frag_bit[MAXN];
static int frag_smp[MAXN];
static int frag_era[MAXN];
static int frag_prior[MAXN];
static int frag_llr[MAXN];
static unsigned run_word[PAT + 1];
static int run_tgt;

/* Random NRZ data through the target, with noise colored by one tap, erased
 * spans filled with garbage and, when asked, priors that lean towards the
 * written bit. */
void sdet_frag_new(int n, int tgt, double sigma, double color, int spans, int priors)
{
    int g0 = (signed char)(tgt & 0xff);
    int g1 = (signed char)((tgt >> 8) & 0xff);
    int g2 = (signed char)((tgt >> 16) & 0xff);
    int hist1 = (int)(rng_next() & 1);
    int hist2 = (int)(rng_next() & 1);
    double last = 0.0;

    if (n > MAXN)
        n = MAXN;
    frag_n = n;
    for (int i = 0; i < n; i++) {
        int b = (int)(rng_next() & 1);
        int a0 = 2 * b - 1;
        int a1 = 2 * (i >= 1 ? frag_bit[i - 1] : hist1) - 1;
        int a2 = 2 * (i >= 2 ? frag_bit[i - 2] : (i == 1 ? hist1 : hist2)) - 1;
        double w = rng_gauss() * sigma;
        double v = g0 * a0 + g1 * a1 + g2 * a2 + w + color * last;
        long y = lround(v);
        last = w;
        frag_bit[i] = b;
        frag_smp[i] = y > 127 ? 127 : (y < -128 ? -128 : (int)y);
        frag_era[i] = 0;
        frag_prior[i] = 0;
    }

    for (int s = 0; s < spans; s++) {
        int len = 1 + sdet_rand(48);
        int at = sdet_rand(n);
        for (int i = at; i < at + len && i < n; i++) {
            frag_era[i] = 1;
            frag_smp[i] = sdet_rand(256) - 128;
        }
    }

    if (priors) {
        for (int i = 0; i < n; i++) {
            int r = sdet_rand(100);
            int mag = sdet_rand(33);
            int sign = (frag_bit[i] ? 1 : -1) * (r < 80 ? 1 : -1);
            int lam = sign * mag;
            if (r >= 97)
                lam = -32;
            else if (lam > 31)
                lam = 31;
            frag_prior[i] = lam;
        }
    }
}

int sdet_frag_len(void) { return frag_n; }
unsigned sdet_run_word(int i) { return run_word[i]; }
int sdet_run_tgt(void) { return run_tgt; }
const int *sdet_frag_smp(void) { return frag_smp; }
const int *sdet_frag_era(void) { return frag_era; }
const int *sdet_frag_prior(void) { return frag_prior; }
const int *sdet_frag_llr(void) { return frag_llr; }
int sdet_bit(int i) { return frag_bit[i]; }
int sdet_smp(int i) { return frag_smp[i]; }
int sdet_era(int i) { return frag_era[i]; }
int sdet_prior(int i) { return frag_prior[i]; }
int sdet_llr(int i) { return frag_llr[i]; }

/* ---------------------------------------------------------------------------
 * Table, as written through the table port
 * ------------------------------------------------------------------------- */
static int tab_p1[PAT], tab_p2[PAT], tab_b[PAT];
static int tab_k, tab_r;
static unsigned tab_word[PAT + 1];

void sdet_ref_write(int idx, int data);

static const unsigned tab_reset[PAT + 1] = {
    0x19F00Au, 0x01EA02u, 0x01ED00u, 0x07E7FEu, 0x0BE7FFu,
    0x00ECFFu, 0x00EA01u, 0x15EF08u, 0x000070u,
};

void sdet_ref_reset(void)
{
    for (int i = 0; i <= PAT; i++)
        sdet_ref_write(i, (int)tab_reset[i]);
}

void sdet_ref_write(int idx, int data)
{
    idx &= 15;
    if (idx <= PAT)
        tab_word[idx] = (unsigned)data;
    if (idx < PAT) {
        tab_p1[idx] = (signed char)(data & 0xff);
        tab_p2[idx] = (signed char)((data >> 8) & 0xff);
        tab_b[idx] = (data >> 16) & 0xff;
    } else if (idx == PAT) {
        tab_k = data & 7;
        tab_r = (data >> 4) & 7;
    }
}

/* ---------------------------------------------------------------------------
 * Reference detector: each window on its own, plain integers
 * ------------------------------------------------------------------------- */
static int64_t clamp64(int64_t v, int64_t m)
{
    return v > m ? m : (v < -m ? -m : v);
}

static int64_t round_shift(int64_t v, int s)
{
    if (s == 0)
        return v;
    /* arithmetic shift of a negative value rounds toward minus infinity */
    int64_t t = v + ((int64_t)1 << (s - 1));
    return t >= 0 ? (t >> s) : -((-t + ((int64_t)1 << s) - 1) >> s);
}

static int g[3];
static int p1[PAT], p2[PAT], bias[PAT], shk, shr;

static int sample_ok(int m)
{
    return m >= 0 && m < frag_n && !frag_era[m];
}

static void gamma_at(int n, int64_t *gam)
{
    if (n < 0 || n >= frag_n) {
        for (int j = 0; j < 32; j++)
            gam[j] = 0;
        return;
    }
    int clean = sample_ok(n) && sample_ok(n - 1) && sample_ok(n - 2);
    int lam = frag_prior[n];
    int64_t cost0 = lam >= 0 ? (int64_t)lam << shr : 0;
    int64_t cost1 = lam < 0 ? (int64_t)(-lam) << shr : 0;
    for (int j = 0; j < 32; j++) {
        int a[5];
        for (int i = 0; i < 5; i++)
            a[i] = ((j >> i) & 1) ? 1 : -1;
        int64_t v = (j & 1) ? cost1 : cost0;
        if (clean) {
            int p = j & 7;
            int64_t d0 = g[0] * a[0] + g[1] * a[1] + g[2] * a[2];
            int64_t d1 = g[0] * a[1] + g[1] * a[2] + g[2] * a[3];
            int64_t d2 = g[0] * a[2] + g[1] * a[3] + g[2] * a[4];
            int64_t e = 64 * (frag_smp[n] - d0) - p1[p] * (frag_smp[n - 1] - d1) -
                        p2[p] * (frag_smp[n - 2] - d2);
            e = clamp64(round_shift(e, 6 + shk), 63);
            v += e * e + bias[p];
        }
        gam[j] = v;
    }
}

/* The fragment's set: the table as it stands and the target, taken at the
 * fragment start. Writes after the latch leave the set alone. */
void sdet_ref_latch(int tgt)
{
    g[0] = (signed char)(tgt & 0xff);
    g[1] = (signed char)((tgt >> 8) & 0xff);
    g[2] = (signed char)((tgt >> 16) & 0xff);
    for (int p = 0; p < PAT; p++) {
        p1[p] = tab_p1[p];
        p2[p] = tab_p2[p];
        bias[p] = tab_b[p];
    }
    shk = tab_k;
    shr = tab_r;
    memcpy(run_word, tab_word, sizeof run_word);
    run_tgt = tgt;
}

/* LLRs of the current fragment with the latched set */
void sdet_ref_run_latched(void)
{
    int64_t alpha[WIN + 1][16];
    int64_t beta[WIN + 1][16];
    int64_t cur[16], nxt[16], gam[32];

    for (int base = 0; base < frag_n; base += WIN) {
        /* forward: warm-up over the previous 32 bauds, then the window */
        for (int s = 0; s < 16; s++)
            cur[s] = 0;
        for (int m = base - WIN; m < base + WIN; m++) {
            if (m == base)
                memcpy(alpha[0], cur, sizeof cur);
            gamma_at(m, gam);
            for (int s = 0; s < 16; s++) {
                int64_t c0 = cur[s >> 1] + gam[s];
                int64_t c1 = cur[(s + 16) >> 1] + gam[s + 16];
                nxt[s] = c0 < c1 ? c0 : c1;
            }
            memcpy(cur, nxt, sizeof cur);
            if (m >= base)
                memcpy(alpha[m - base + 1], cur, sizeof cur);
        }

        /* backward: from the boundary after baud base+63 down to base */
        for (int s = 0; s < 16; s++)
            cur[s] = 0;
        for (int m = base + 2 * WIN - 1; m >= base; m--) {
            if (m < base + WIN)
                memcpy(beta[m - base], cur, sizeof cur);
            gamma_at(m, gam);
            for (int s = 0; s < 16; s++) {
                int64_t c0 = gam[2 * s] + cur[(2 * s) & 15];
                int64_t c1 = gam[2 * s + 1] + cur[(2 * s + 1) & 15];
                nxt[s] = c0 < c1 ? c0 : c1;
            }
            memcpy(cur, nxt, sizeof cur);
        }

        /* LLRs: alpha[i] is the metric before baud base+i, beta[i] after it */
        for (int i = 0; i < WIN && base + i < frag_n; i++) {
            int n = base + i;
            int64_t min0 = BIG, min1 = BIG;
            gamma_at(n, gam);
            for (int j = 0; j < 32; j++) {
                int64_t t = alpha[i][j >> 1] + gam[j] + beta[i][j & 15];
                if (j & 1)
                    min1 = t < min1 ? t : min1;
                else
                    min0 = t < min0 ? t : min0;
            }
            int64_t x = (min0 - min1) - (int64_t)frag_prior[n] * ((int64_t)1 << shr);
            int64_t llr = clamp64(round_shift(x, shr), 31);
            frag_llr[n] = frag_era[n] ? 0 : (int)llr;
        }
    }
}

void sdet_ref_run(int tgt)
{
    sdet_ref_latch(tgt);
    sdet_ref_run_latched();
}

/* ---------------------------------------------------------------------------
 * Floating-point detector for the error-rate comparison: the same trellis
 * over the whole fragment, Euclidean metrics, no windows and no quantization
 * ------------------------------------------------------------------------- */
int sdet_float_errors(int tgt)
{
    int n = frag_n;
    double gf[3];
    double *alpha = (double *)malloc(sizeof(double) * 16 * (size_t)(n + 1));
    double *beta = (double *)malloc(sizeof(double) * 16 * (size_t)(n + 1));
    int errors = 0;

    if (alpha == NULL || beta == NULL) {
        free(alpha);
        free(beta);
        return -1;
    }
    gf[0] = (signed char)(tgt & 0xff);
    gf[1] = (signed char)((tgt >> 8) & 0xff);
    gf[2] = (signed char)((tgt >> 16) & 0xff);

    for (int s = 0; s < 16; s++) {
        alpha[s] = 0.0;
        beta[16 * n + s] = 0.0;
    }
    for (int m = 0; m < n; m++) {
        for (int s = 0; s < 16; s++) {
            double best = 1e300;
            for (int top = 0; top < 2; top++) {
                int j = s + 16 * top;
                double d = 0.0;
                for (int i = 0; i < 3; i++)
                    d += gf[i] * (((j >> i) & 1) ? 1.0 : -1.0);
                double g = frag_era[m] ? 0.0 : (frag_smp[m] - d) * (frag_smp[m] - d);
                double v = alpha[16 * m + (j >> 1)] + g;
                best = v < best ? v : best;
            }
            alpha[16 * (m + 1) + s] = best;
        }
    }
    for (int m = n - 1; m >= 0; m--) {
        for (int s = 0; s < 16; s++) {
            double best = 1e300;
            for (int b = 0; b < 2; b++) {
                int j = 2 * s + b;
                double d = 0.0;
                for (int i = 0; i < 3; i++)
                    d += gf[i] * (((j >> i) & 1) ? 1.0 : -1.0);
                double g = frag_era[m] ? 0.0 : (frag_smp[m] - d) * (frag_smp[m] - d);
                double v = g + beta[16 * (m + 1) + (j & 15)];
                best = v < best ? v : best;
            }
            beta[16 * m + s] = best;
        }
    }
    for (int m = 0; m < n; m++) {
        double min0 = 1e300, min1 = 1e300;
        for (int j = 0; j < 32; j++) {
            double d = 0.0;
            for (int i = 0; i < 3; i++)
                d += gf[i] * (((j >> i) & 1) ? 1.0 : -1.0);
            double g = frag_era[m] ? 0.0 : (frag_smp[m] - d) * (frag_smp[m] - d);
            double t = alpha[16 * m + (j >> 1)] + g + beta[16 * (m + 1) + (j & 15)];
            if (j & 1)
                min1 = t < min1 ? t : min1;
            else
                min0 = t < min0 ? t : min0;
        }
        if (!frag_era[m] && ((min0 - min1 > 0.0) != (frag_bit[m] != 0)))
            errors++;
    }
    free(alpha);
    free(beta);
    return errors;
}

#ifdef __cplusplus
}
#endif
