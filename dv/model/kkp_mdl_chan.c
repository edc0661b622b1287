/* ============================================================================
 * kkp_mdl_chan.c : Lorentzian channel, noise and ADC
 * ============================================================================ */
#include <math.h>

#include "kkp_mdl.h"

/* Transitions further than this from a sample are left out of its sum. At
 * density 2.4 a Lorentzian tail there is under 0.1% of the peak. An
 * arctangent tail falls only as 1/x, so its reach is longer, and a transition
 * behind it counts as a settled step. */
#define KKP_CHAN_REACH 40.0
#define KKP_PERP_REACH 64.0

/* ---------------------------------------------------------------------------
 * Nominal settings
 * ------------------------------------------------------------------------- */
void kkp_chan_defaults(kkp_chan_cfg_t *cfg)
{
    cfg->density      = 2.0;
    cfg->snr_db       = 24.0;
    cfg->snr2_db      = -1000.0;
    cfg->jitter       = 0.02;
    cfg->offset       = 0.0;
    cfg->skew         = 0.25;
    cfg->amp          = 1.0;
    cfg->dc           = 0.0;
    cfg->asym         = 0.0;
    cfg->pcshift      = 0.0;
    cfg->lead         = 32.0;
    cfg->lag          = 8.0;
    cfg->gap          = 96.0;
    cfg->wedge        = 1200.0;
    cfg->idle         = 256.0;
    cfg->wedge_every  = 0;
    cfg->noise        = 1;
    cfg->perp         = 1;
    cfg->pre_fund     = 0;
    cfg->seed         = 1;
}

/* ---------------------------------------------------------------------------
 * Readback
 * ------------------------------------------------------------------------- */
double kkp_chan_signal(const kkp_chan_cfg_t *cfg, const kkp_trans_t *trans, int count,
                       int *first, double *level, double pos)
{
    double half = 0.5 * cfg->density;
    double sum = 0.0;
    int k;

    if (cfg->perp) {
        while (*first < count && trans[*first].pos < pos - KKP_PERP_REACH) {
            *level += 2.0 * trans[*first].amp;
            (*first)++;
        }
        sum = *level;
        for (k = *first; k < count && trans[k].pos <= pos + KKP_PERP_REACH; k++) {
            double x = (pos - trans[k].pos) / half;

            sum += trans[k].amp * (1.0 + 0.6366197723675814 * atan(x));
        }
        return cfg->amp * sum;
    }

    while (*first < count && trans[*first].pos < pos - KKP_CHAN_REACH)
        (*first)++;
    for (k = *first; k < count && trans[k].pos <= pos + KKP_CHAN_REACH; k++) {
        double x = (pos - trans[k].pos) / half;

        sum += trans[k].amp / (1.0 + x * x);
    }
    return cfg->amp * sum;
}

/* Noise of one sample. sigma is set in a bandwidth of half the bit rate, and
 * the sampler sees the white noise in half the sample rate, which is wider by
 * 1 / ratio. */
double kkp_chan_sigma(const kkp_chan_cfg_t *cfg, double ratio, int reader)
{
    double snr = (reader == 1 && cfg->snr2_db > -999.0) ? cfg->snr2_db : cfg->snr_db;
    double sigma_bit = cfg->amp * pow(10.0, -snr / 20.0);

    if (!cfg->noise)
        return 0.0;
    return sigma_bit / sqrt(ratio);
}

/* ---------------------------------------------------------------------------
 * Preamble without its harmonics
 * ------------------------------------------------------------------------- */
/* The 2T pattern is a square wave of period 4 bits, switched on over the
 * preamble. The fundamental's amplitude is taken from the pattern as the
 * channel plays it, over 32 bits in the middle of the preamble, because the
 * medium's reach adds to it. The switched mean and the fundamental's envelope
 * are the preamble's span seen through a Lorentzian of unit area. The
 * arctangent medium reads the square wave, with a sine fundamental from the
 * first transition, and the Lorentzian medium reads its derivative, with a
 * cosine. */
#define KKP_PRE_MIDDLE 48

static double pre_amplitude(const kkp_chan_cfg_t *cfg)
{
    static kkp_chan_cfg_t done;
    static double amplitude = -1.0;
    const double pi = 3.14159265358979323846;
    double sum = 0.0;
    int n;

    if (amplitude >= 0.0 && done.density == cfg->density && done.perp == cfg->perp &&
        done.amp == cfg->amp)
        return amplitude;
    for (n = 0; n < 128; n++) {
        double into = KKP_PRE_MIDDLE + 0.25 * n;
        double basis = cfg->perp ? sin(0.5 * pi * into) : cos(0.5 * pi * into);

        sum += kkp_chan_pre_pattern(cfg, into) * basis;
    }
    done = *cfg;
    amplitude = sum / 64.0;
    return amplitude;
}

double kkp_chan_pre_fundamental(const kkp_chan_cfg_t *cfg, double into)
{
    const double pi = 3.14159265358979323846;
    double half = 0.5 * cfg->density;
    double span = (atan(into / half) - atan((into - KKP_PRE_BITS) / half)) / pi;

    if (cfg->perp)
        return span * (cfg->amp + pre_amplitude(cfg) * sin(0.5 * pi * into));
    return span * pre_amplitude(cfg) * cos(0.5 * pi * into);
}

double kkp_chan_pre_pattern(const kkp_chan_cfg_t *cfg, double into)
{
    kkp_trans_t trans[KKP_PRE_BITS / 2];
    double level = 0.0;
    int first = 0;
    int k;

    for (k = 0; k < KKP_PRE_BITS / 2; k++) {
        trans[k].pos = 2.0 * k;
        trans[k].amp = k % 2 ? -1.0 : 1.0;
    }
    return kkp_chan_signal(cfg, trans, KKP_PRE_BITS / 2, &first, &level, into);
}

double kkp_chan_pre_change(const kkp_chan_cfg_t *cfg, double into)
{
    double reach = cfg->perp ? KKP_PERP_REACH : KKP_CHAN_REACH;

    if (into < -reach || into >= KKP_PRE_BITS + reach)
        return 0.0;
    return kkp_chan_pre_fundamental(cfg, into) - kkp_chan_pre_pattern(cfg, into);
}

/* ---------------------------------------------------------------------------
 * Thermal asperity
 * ------------------------------------------------------------------------- */
/* A fast rise to the full amplitude, then a linear fall to half of it at the
 * end of the span, where it stops. */
double kkp_chan_asperity(const kkp_asperity_t *asp, double pos)
{
    double into = pos - asp->start;

    if (asp->length <= 0.0 || into < 0.0 || into >= asp->length)
        return 0.0;
    if (into < 2.0)
        return asp->amplitude * 0.5 * into;
    return asp->amplitude * (1.0 - 0.5 * into / asp->length);
}

/* ---------------------------------------------------------------------------
 * ADC, 8 bits over +-2.0 V, round half away from zero
 * ------------------------------------------------------------------------- */
int kkp_chan_adc(double volts)
{
    double scaled = volts * 64.0;
    double rounded = scaled >= 0.0 ? floor(scaled + 0.5) : -floor(-scaled + 0.5);

    if (rounded > 127.0)
        return 127;
    if (rounded < -128.0)
        return -128;
    return (int)rounded;
}
