/* ============================================================================
 * model_channel.c : noise, DC, offset, skew and ADC of the channel model
 * ============================================================================ */
#include <math.h>

#include "kkp_mdl.h"
#include "kkp_model.h"
#include "model_test.h"

static int sample_of(const unsigned int *adc, int index)
{
    int value = (int)((adc[index / 4] >> (8 * (index % 4))) & 0xFFu);

    return value >= 128 ? value - 256 : value;
}

/* ---------------------------------------------------------------------------
 * Idle samples: noise variance per sample and DC
 * ------------------------------------------------------------------------- */
static void idle_noise(double snr, double dc)
{
    void *m = kkp_model_new(2, 8, 4);
    char line[128];
    unsigned int adc[4];
    int gates;
    double sum = 0.0;
    double square = 0.0;
    double sigma = 64.0 * pow(10.0, -snr / 20.0) / sqrt(0.9375);
    double want = sigma * sigma + 1.0 / 12.0;
    double mean;
    double variance;
    long count = 0;
    int k;
    int lane;

    snprintf(line, sizeof line, "channel snr=%g dc=%g", snr, dc);
    CHECK(kkp_model_line(m, line) == 0, "%s", kkp_model_error(m));
    CHECK(kkp_model_line(m, "zone 1 ratio=0.9375 budget=1") == 0, "zone");
    CHECK(kkp_model_line(m, "read zone=1 count=1") == 0, "read");
    for (k = 0; k < 20000; k++) {
        kkp_model_step(m, 0, adc, &gates);
        for (lane = 0; lane < 16; lane++) {
            double value = sample_of(adc, lane);

            sum += value;
            square += value * value;
            count++;
        }
    }
    mean = sum / count;
    variance = square / count - mean * mean;
    CHECK(fabs(variance / want - 1.0) < 0.03, "snr %g: variance %.3f, want %.3f", snr, variance,
          want);
    CHECK(fabs(mean - 64.0 * dc) < 0.1, "dc %g: mean %.3f", dc, mean);
    printf("snr %g dB, dc %g V: sample variance %.3f (want %.3f), mean %.3f\n", snr, dc, variance,
           want, mean);
    kkp_model_free(m);
}

/* ---------------------------------------------------------------------------
 * True positions: frequency offset and reader skew
 * ------------------------------------------------------------------------- */
static void positions(double offset, double skew)
{
    void *m = kkp_model_new(2, 8, 4);
    char line[128];
    unsigned int adc[4];
    int gates;
    double first = -1.0e9;
    double last = 0.0;
    long samples = 0;
    int worst_skew = 0;
    int k;

    snprintf(line, sizeof line, "channel offset=%g skew=%g noise=off", offset, skew);
    CHECK(kkp_model_line(m, line) == 0, "%s", kkp_model_error(m));
    CHECK(kkp_model_line(m, "zone 1 ratio=0.75 budget=1") == 0, "zone");
    CHECK(kkp_model_line(m, "read zone=1 count=1") == 0, "read");
    for (k = 0; k < 3000 && kkp_model_step(m, 1, adc, &gates); k++) {
        double p0 = kkp_model_true_pos(m, 0, 0);

        if (p0 < -1.0e8)
            continue;
        if (first < -1.0e8)
            first = p0;
        else
            samples += 8;
        last = p0;
        worst_skew |= fabs(p0 - kkp_model_true_pos(m, 1, 0) - skew) > 1e-9;
    }
    CHECK(samples > 0 && fabs((last - first) / samples - 0.75 * (1.0 + offset)) < 1e-9,
          "offset %g: %.9f bits per sample", offset, samples ? (last - first) / samples : 0.0);
    CHECK(!worst_skew, "skew %g not kept between the readers", skew);
    kkp_model_free(m);
}

/* ---------------------------------------------------------------------------
 * ADC clipping and an asperity
 * ------------------------------------------------------------------------- */
static void clipping(void)
{
    void *m = kkp_model_new(1, 4, 2);
    unsigned int adc[1];
    int gates;
    int top = 0;
    int k;
    int lane;

    CHECK(kkp_model_line(m, "channel noise=off") == 0, "channel");
    CHECK(kkp_model_line(m, "zone 1 ratio=0.9375 budget=1") == 0, "zone");
    CHECK(kkp_model_line(m, "asperity sector=0 start=300 len=400 amp=6") == 0, "asperity");
    CHECK(kkp_model_line(m, "read zone=1 count=1") == 0, "read");
    for (k = 0; k < 2000 && kkp_model_step(m, 1, adc, &gates); k++) {
        for (lane = 0; lane < 4; lane++) {
            double pos = kkp_model_true_pos(m, 0, lane);
            int value = sample_of(adc, lane);

            CHECK(value >= -128 && value <= 127, "code %d", value);
            if (pos >= 310.0 && pos < 600.0)
                top += value == 127;
            if (pos >= 310.0 && pos < 600.0)
                CHECK(value == 127, "asperity at %.1f reads %d", pos, value);
        }
    }
    CHECK(top > 100, "%d clipped samples under the asperity", top);
    kkp_model_free(m);
}

/* ---------------------------------------------------------------------------
 * Preamble played as its fundamental
 * ------------------------------------------------------------------------- */
#define PI 3.14159265358979323846

/* Magnitude of harmonic k of a 2T preamble over its middle 64 bits, four
 * points a bit, with or without the harmonics taken out */
static double pre_bin(const kkp_chan_cfg_t *cfg, int k, int fundamental)
{
    double re = 0.0;
    double im = 0.0;
    int n;

    for (n = 0; n < 256; n++) {
        double x = 32.0 + 0.25 * n;
        double v = kkp_chan_pre_pattern(cfg, x);

        if (fundamental)
            v += kkp_chan_pre_change(cfg, x);
        re += v * cos(0.5 * PI * k * x);
        im -= v * sin(0.5 * PI * k * x);
    }
    return 2.0 * sqrt(re * re + im * im) / 256.0;
}

static void pre_harmonic(int perp)
{
    kkp_chan_cfg_t cfg;
    double want;
    double before;
    double after;

    kkp_chan_defaults(&cfg);
    cfg.perp = perp;
    want = 20.0 * log10((perp ? 1.0 / 3.0 : 1.0) * exp(-PI * cfg.density / 2.0));
    before = 20.0 * log10(pre_bin(&cfg, 3, 0) / pre_bin(&cfg, 1, 0));
    after = 20.0 * log10(pre_bin(&cfg, 3, 1) / pre_bin(&cfg, 1, 1));
    /* the medium's reach adds to the played harmonic on the arctangent medium */
    CHECK(before > want - 0.5 && before < want + 4.0, "%s: third harmonic at %.2f dB, want %.2f dB",
          perp ? "perp" : "long", before, want);
    CHECK(after < -80.0, "%s: third harmonic at %.2f dB with the fundamental alone",
          perp ? "perp" : "long", after);
    CHECK(fabs(pre_bin(&cfg, 1, 1) / pre_bin(&cfg, 1, 0) - 1.0) < 0.02,
          "%s: fundamental changed", perp ? "perp" : "long");
    printf("%s medium: preamble third harmonic %.2f dB (%.2f dB without the medium's reach), "
           "%.2f dB as the fundamental alone\n", perp ? "perp" : "long", before, want, after);
}

/* The option reaches the samples: the difference of two noiseless reads
 * holds the third harmonic the channel predicts */
static void pre_samples(void)
{
    void *m[2];
    unsigned int adc[2][4];
    int gates;
    double re = 0.0;
    double im = 0.0;
    kkp_chan_cfg_t cfg;
    double want;
    double seen;
    int count = 0;
    int k;
    int j;
    int lane;

    kkp_chan_defaults(&cfg);
    cfg.amp = 1.8;
    want = 64.0 * pre_bin(&cfg, 3, 0);
    for (j = 0; j < 2; j++) {
        m[j] = kkp_model_new(1, 4, 2);
        CHECK(kkp_model_line(m[j], j ? "channel noise=off amp=1.8 preamble=fundamental"
                                     : "channel noise=off amp=1.8") == 0,
              "%s", kkp_model_error(m[j]));
        CHECK(kkp_model_line(m[j], "zone 1 ratio=0.9375 budget=1") == 0, "zone");
        CHECK(kkp_model_line(m[j], "read zone=1 count=1") == 0, "read");
    }
    for (k = 0; k < 3000; k++) {
        kkp_model_step(m[0], 1, adc[0], &gates);
        kkp_model_step(m[1], 1, adc[1], &gates);
        for (lane = 0; lane < 4; lane++) {
            double pos = kkp_model_true_pos(m[0], 0, lane);
            double diff = sample_of(adc[0], lane) - sample_of(adc[1], lane);

            if (pos < 32.0 || pos >= 96.0)
                continue;
            re += diff * cos(1.5 * PI * pos);
            im -= diff * sin(1.5 * PI * pos);
            count++;
        }
    }
    seen = count ? 2.0 * sqrt(re * re + im * im) / count : 0.0;
    CHECK(count > 60 && fabs(seen / want - 1.0) < 0.3,
          "third harmonic taken out of the samples %.3f LSB, want %.3f LSB (%d samples)", seen,
          want, count);
    printf("preamble=fundamental: %.3f LSB of third harmonic taken out (want %.3f)\n", seen,
           want);
    kkp_model_free(m[0]);
    kkp_model_free(m[1]);
}

int main(void)
{
    idle_noise(20.0, 0.0);
    idle_noise(14.0, 0.25);
    idle_noise(30.0, -0.5);
    positions(0.005, 0.25);
    positions(-0.005, 2.0);
    positions(0.0, 0.0);
    clipping();
    pre_harmonic(1);
    pre_harmonic(0);
    pre_samples();
    return test_finish("model_channel");
}
