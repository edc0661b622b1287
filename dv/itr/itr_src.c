/* ============================================================================
 * itr_src.c : read-back source for the timing-recovery testbench
 * ============================================================================ */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_BITS   1300000
#define MAX_FRAGS  64
#define MAX_LANES  8
#define REACH      24
#define PERP_REACH 64
#define EQ_TAPS    12
#define EQ_CURSOR  3

/* ---------------------------------------------------------------------------
 * Track layout
 * ------------------------------------------------------------------------- */
typedef struct {
    int    first_bit;     /* first bit under the gate           */
    int    preamble_bit;  /* first preamble bit                 */
    int    last_bit;      /* last bit under the gate            */
    double gain;
    double dc;
    int    ta_bit;        /* asperity start bit, -1 for none    */
    int    ta_len;
    double ta_amp;
    int    ta_readers;    /* readers the asperity reaches       */
    int    ta2_bit;       /* second asperity, -1 for none       */
    int    ta2_len;
    double ta2_amp;
    int    ta2_readers;
} frag_t;

static struct {
    int     readers, lanes;
    double  ratio, offset, pw50, amp, sigma, skew;
    double  bit_len;                 /* samples per bit           */
    int     zone_bit;                /* first bit at the next rate */
    double  zone_at;                 /* its start, samples - 8     */
    double  zone_len;                /* samples per bit from there */
    int     nbits;
    signed char bits[MAX_BITS];
    int     frag_of[MAX_BITS];       /* -1 in gaps                */
    float   shift[MAX_BITS];         /* transition jitter in bits */
    double  jitter;
    frag_t  frags[MAX_FRAGS];
    int     nfrags;
    long    sample;                  /* next sample of lane 0     */
    unsigned long long rng;
    double  eq[EQ_TAPS];
} src;

static int    use_shift = 1;
static int    perp = 0;
static int    ta_readers = 3;
static int    ta2_bit = -1;
static int    ta2_len = 0;
static double ta2_amp = 0.0;
static int    ta2_readers = 0;
static long   step_sample = -1;
static double step_amount = 0.0;
static int    preamble_len = 128;
static int    gate_off = -1;

static double uniform(void)
{
    src.rng = src.rng * 6364136223846793005ULL + 1442695040888963407ULL;
    return ((src.rng >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(void)
{
    return sqrt(-2.0 * log(uniform())) * cos(2.0 * M_PI * uniform());
}

static double lorentz(double t_bits)
{
    double x = 2.0 * t_bits / src.pw50;
    return 1.0 / (1.0 + x * x);
}

/* Perpendicular transition, an arctangent step from -1 to +1 whose slope is a
 * Lorentzian of the same PW50 */
static double arctan_step(double t_bits)
{
    return 2.0 / M_PI * atan(2.0 * t_bits / src.pw50);
}

/* Bit-centre sample d bits after the bit's own centre, NRZ symbol */
static double pulse(int d)
{
    if (perp)
        return 0.5 * (arctan_step(d + 0.5) - arctan_step(d - 0.5));
    return 0.5 * (lorentz(d + 0.5) - lorentz(d - 0.5));
}

/* ---------------------------------------------------------------------------
 * Set-up
 * ------------------------------------------------------------------------- */
/* Medium of the sources set up from now on: 1 perpendicular, 0 Lorentzian
 * pulses. The perpendicular medium's isolated transition peaks at 64 LSB, as
 * in the reference model's channel, and the Lorentzian pulse at 48. */
void src_medium(int perpendicular)
{
    perp = perpendicular;
}

double src_peak(void)
{
    return perp ? 64.0 : 48.0;
}

void src_init(int seed, int readers, int lanes, double ratio, double offset,
              double sigma, double skew)
{
    memset(&src, 0, sizeof(src));
    src.rng     = 0x9E3779B97F4A7C15ULL ^ (unsigned long long)seed;
    src.readers = readers;
    src.lanes   = lanes;
    src.ratio   = ratio;
    src.offset  = offset;
    src.pw50    = 2.0;
    src.amp     = src_peak();
    src.sigma   = sigma;
    src.skew    = skew;
    /* data faster by offset means fewer samples per bit */
    src.bit_len = 1.0 / (ratio * (1.0 + offset));
    src.zone_bit = MAX_BITS;
    preamble_len = 128;
    gate_off = -1;
    step_sample = -1;
    step_amount = 0.0;
    ta_readers  = 3;
    ta2_bit     = -1;
}

/* Rms transition jitter in bits for the transitions appended from now on */
void src_jitter(double rms)
{
    src.jitter = rms;
}

/* Readers that see the asperities of later fragments, one bit per reader */
void src_ta_readers(int mask)
{
    ta_readers = mask;
}

/* A second asperity in the next fragment, on the readers of mask, from
 * preamble bit ta_bit */
void src_ta_second(int mask, int ta_bit, int ta_len, double ta_amp)
{
    ta2_readers = mask;
    ta2_bit = ta_bit;
    ta2_len = ta_len;
    ta2_amp = ta_amp;
}

static void append(int bit, int frag)
{
    if (src.nbits < MAX_BITS) {
        src.bits[src.nbits]    = (signed char)bit;
        src.frag_of[src.nbits] = frag;
        src.shift[src.nbits]   = (float)(src.jitter > 0.0 ? src.jitter * gauss() : 0.0);
        src.nbits++;
    }
}

void src_gap(int nbits)
{
    for (int i = 0; i < nbits; i++) append(uniform() < 0.5 ? 1 : -1, -1);
}

/* Appends a fragment: lead bits of old data under the gate, the 2T preamble,
 * and random data. Returns the fragment number. */
int src_frag(int lead, int data, double gain, double dc,
             int ta_bit, int ta_len, double ta_amp)
{
    int f = src.nfrags++;
    frag_t *fr = &src.frags[f];
    fr->first_bit    = src.nbits;
    fr->preamble_bit = src.nbits + lead;
    fr->gain = gain;
    fr->dc   = dc;
    fr->ta_bit = ta_bit < 0 ? -1 : fr->preamble_bit + ta_bit;
    fr->ta_readers = ta_readers;
    fr->ta_len = ta_len;
    fr->ta_amp = ta_amp;
    fr->ta2_bit = ta2_bit < 0 ? -1 : fr->preamble_bit + ta2_bit;
    fr->ta2_len = ta2_len;
    fr->ta2_amp = ta2_amp;
    fr->ta2_readers = ta2_readers;
    ta2_bit = -1;
    for (int i = 0; i < lead; i++) append(uniform() < 0.5 ? 1 : -1, f);
    for (int i = 0; i < preamble_len; i++) append((i & 2) ? -1 : 1, f);
    preamble_len = 128;
    for (int i = 0; i < data; i++) append(uniform() < 0.5 ? 1 : -1, f);
    fr->last_bit = src.nbits - 1;
    return f;
}

/* Preamble bits of the next fragment, for a gate cut inside it */
void src_preamble_len(int bits)
{
    preamble_len = bits;
}

/* Fragment f is played without its gate */
void src_gate_off(int f)
{
    gate_off = f;
}

/* Bits appended from now on are written at another ratio, as in another zone;
 * one change per source */
void src_rate(double ratio)
{
    src.zone_bit = src.nbits;
    src.zone_at  = src.nbits * src.bit_len;
    src.zone_len = 1.0 / (ratio * (1.0 + src.offset));
}

/* Position in bits of sample s (from the stream start, less the 8-sample
 * latency of the channel) */
static double bit_pos(double s)
{
    double u = s - 8.0;
    if (u < src.zone_at || src.zone_bit >= MAX_BITS) return u / src.bit_len;
    return src.zone_bit + (u - src.zone_at) / src.zone_len;
}

/* Shifts the sampling instants of every sample from sample s on by amount
 * bits, so the first affected sample is exactly sample s. */
void src_sample_step(int s, double amount)
{
    step_sample = s;
    step_amount = amount;
}

/* Sets bits n to n + len - 1 to value (+1 or -1). The jitter and noise draws
 * stay as they were, so a stream differs from its random twin only in the
 * samples that the changed bits reach. */
void src_bit_run(int n, int len, int value)
{
    for (int i = n; i < n + len; i++)
        if (i >= 0 && i < src.nbits) src.bits[i] = (signed char)(value < 0 ? -1 : 1);
}

int src_bit(int n) { return n >= 0 && n < src.nbits ? src.bits[n] : 0; }
int src_preamble_bit(int f) { return src.frags[f].preamble_bit; }
int src_last_bit(int f) { return src.frags[f].last_bit; }
int src_nbits(void) { return src.nbits; }
int src_next_sample(void) { return (int)src.sample; }
double src_bit_len(void) { return src.bit_len; }
double src_bit_len_at(int n) { return n >= src.zone_bit ? src.zone_len : src.bit_len; }
int src_bit_floor(double t) { return (int)floor(bit_pos(t)); }
double src_samples(void)
{
    if (src.zone_bit >= MAX_BITS) return src.nbits * src.bit_len;
    return src.zone_at + (src.nbits - src.zone_bit) * src.zone_len;
}

/* Centre of bit n of reader 0, in samples from the start of the stream. The
 * centre lies half a bit after the transition that opens the bit. */
double src_bit_centre(int n)
{
    if (n < src.zone_bit) return (n + 0.5) * src.bit_len + 8.0;
    return src.zone_at + (n - src.zone_bit + 0.5) * src.zone_len + 8.0;
}

/* ---------------------------------------------------------------------------
 * Samples
 * ------------------------------------------------------------------------- */
static int frag_at(double pos_bits)
{
    int n = (int)floor(pos_bits);
    if (n < 0) n = 0;
    if (n >= src.nbits) n = src.nbits - 1;
    return src.frag_of[n];
}

/* Asperity t bits into its span. The perpendicular medium takes the reference
 * model's shape, a rise over two bits and a linear fall to half at the end of
 * the span, where it stops. */
static double asperity(double amp, int len, double t)
{
    if (!perp)
        return amp * (1.0 - exp(-t / 2.0)) * exp(-t / (len / 3.0));
    if (t < 2.0)
        return amp * 0.5 * t;
    return amp * (1.0 - 0.5 * t / len);
}

static double readback(double s, double lag, int reader)
{
    /* position in bits of sample s, transitions at whole bits */
    double pos = bit_pos(s) - lag;
    if (use_shift && step_sample >= 0 && s >= step_sample) pos -= step_amount;
    int centre = (int)floor(pos);
    double v = 0.0;
    int f = frag_at(pos);
    if (perp) {
        /* settled level before the reach, then the steps within it */
        int first = centre - PERP_REACH;
        if (first < 1) first = 1;
        v = src.nbits > 0 ? src.bits[first - 1 < src.nbits ? first - 1 : src.nbits - 1] : 0.0;
        for (int n = first; n <= centre + PERP_REACH && n < src.nbits; n++) {
            int step = src.bits[n] - src.bits[n - 1];
            if (step == 0) continue;
            v += 0.5 * step * (1.0 + arctan_step(pos - n - src.shift[n]));
        }
        v *= f < 0 ? 1.0 : src.frags[f].gain;
    } else {
        for (int n = centre - REACH; n <= centre + REACH; n++) {
            if (n < 1 || n >= src.nbits) continue;
            int step = src.bits[n] - src.bits[n - 1];
            if (step == 0) continue;
            int fn = src.frag_of[n];
            double g = fn < 0 ? 1.0 : src.frags[fn].gain;
            v += 0.5 * step * g * lorentz(pos - n - src.shift[n]);
        }
    }
    double out = src.amp * v;
    if (f >= 0) {
        frag_t *fr = &src.frags[f];
        out += fr->dc;
        if (fr->ta_bit >= 0 && (fr->ta_readers >> reader & 1)) {
            double t = pos - fr->ta_bit;
            if (t >= 0 && t < fr->ta_len) out += asperity(fr->ta_amp, fr->ta_len, t);
        }
        if (fr->ta2_bit >= 0 && (fr->ta2_readers >> reader & 1)) {
            double t = pos - fr->ta2_bit;
            if (t >= 0 && t < fr->ta2_len) out += asperity(fr->ta2_amp, fr->ta2_len, t);
        }
    }
    return out;
}

static int quantize(double v)
{
    long q = lround(v);
    if (q > 127) q = 127;
    if (q < -128) q = -128;
    return (int)q;
}

/* One cycle of ADC lanes for every reader, and the gate of that cycle. The
 * gate covers the cycles whose lane 0 lies inside a fragment. The twin lanes
 * carry the same noise without the phase step. */
void src_cycle(int *adc, int *twin, int *gate)
{
    for (int r = 0; r < src.readers; r++) {
        double lag = r ? src.skew : 0.0;
        for (int l = 0; l < src.lanes; l++) {
            double noise = src.sigma * gauss();
            use_shift = 1;
            adc[r * src.lanes + l] = quantize(readback((double)(src.sample + l), lag, r) + noise);
            use_shift = 0;
            twin[r * src.lanes + l] = quantize(readback((double)(src.sample + l), lag, r) + noise);
            use_shift = 1;
        }
    }
    double pos = bit_pos((double)src.sample);
    int n = (int)floor(pos);
    *gate = (n >= 0 && n < src.nbits && src.frag_of[n] >= 0 && src.frag_of[n] != gate_off) ? 1 : 0;
    src.sample += src.lanes;
}

/* ---------------------------------------------------------------------------
 * Stand-in equalizer: least squares from the channel at bit centres to a
 * three-tap target, 1 - D^2 unless set, cursor at tap 3
 * ------------------------------------------------------------------------- */
/* Three-tap target of the stand-in design, in target units (32 codes) */
static double eq_target[3] = {1.0, 0.0, -1.0};

void src_eq_target(double g0, double g1, double g2)
{
    eq_target[0] = g0;
    eq_target[1] = g1;
    eq_target[2] = g2;
}

int src_eq_target_code(int k)
{
    return (int)lround(32.0 * eq_target[k]);
}

void src_eq_design(double fe_preamble)
{
    /* Scale: a preamble of amplitude fe_preamble at the front end maps to
     * target levels of +-64 at the equalizer (2 units of 32). */
    double pre = 0.0, ph;
    for (ph = 0.0; ph < 4.0; ph += 1.0) {
        double v = 0.0;
        for (int n = -64; n < 64; n++) {
            int a = ((n & 3) < 2) ? 1 : -1;
            v += a * pulse((int)ph - n);
        }
        if (fabs(v) > pre) pre = fabs(v);
    }
    /* preamble sample at bit centre equals pre * amplitude of isolated NRZ */
    double unit = fe_preamble / (pre * sqrt(2.0));

    double a[EQ_TAPS][EQ_TAPS + 1];
    memset(a, 0, sizeof(a));
    /* normal equations over symbol shifts */
    for (int i = 0; i < EQ_TAPS; i++) {
        for (int j = 0; j < EQ_TAPS; j++) {
            double s = 0.0;
            for (int m = -40; m <= 40; m++) s += pulse(m - i) * pulse(m - j);
            a[i][j] = s + (i == j ? 1e-4 : 0.0);
        }
        /* target response to a symbol at m, g0 at m = cursor - 1 */
        double s = 0.0;
        for (int m = -40; m <= 40; m++) {
            double t = 0.0;
            if (m >= EQ_CURSOR - 1 && m <= EQ_CURSOR + 1) t = eq_target[m - EQ_CURSOR + 1];
            s += pulse(m - i) * t;
        }
        a[i][EQ_TAPS] = s;
    }
    for (int c = 0; c < EQ_TAPS; c++) {
        int p = c;
        for (int r = c + 1; r < EQ_TAPS; r++) if (fabs(a[r][c]) > fabs(a[p][c])) p = r;
        for (int k = 0; k <= EQ_TAPS; k++) { double t = a[c][k]; a[c][k] = a[p][k]; a[p][k] = t; }
        for (int r = 0; r < EQ_TAPS; r++) {
            if (r == c) continue;
            double f = a[r][c] / a[c][c];
            for (int k = c; k <= EQ_TAPS; k++) a[r][k] -= f * a[c][k];
        }
    }
    for (int i = 0; i < EQ_TAPS; i++) src.eq[i] = 32.0 * a[i][EQ_TAPS] / a[i][i] / unit;
}

double src_eq_tap(int k) { return src.eq[k]; }

#ifdef __cplusplus
}
#endif
