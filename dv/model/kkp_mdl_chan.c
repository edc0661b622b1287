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
