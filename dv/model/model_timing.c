/* ============================================================================
 * model_timing.c : timing error of the bit-true loop against the channel
 * ============================================================================ */
#include <math.h>

#include "kkp_mdl.h"
#include "kkp_mdl_read.h"
#include "kkp_model.h"
#include "model_test.h"

#define MAX_CYCLES 20000

/* Timing error of every baud from bit 128 (end of the preamble) to bit 2,176
 * of the first fragment, in bit periods from the nearest bit centre, which is
 * where the case's equalizer seed puts the ideal sampling instant. */
static void run(const char *root, const char *channel, double *rms, double *mean)
{
    static double start_pos[MAX_CYCLES];
    static double advance[MAX_CYCLES];
    char path[1024];
    void *m = kkp_model_new(2, 8, 4);
    unsigned int adc[4];
    int gates;
    int cycle = 0;
    int frags = 0;
    double sum = 0.0;
    double square = 0.0;
    int count = 0;

    snprintf(path, sizeof path, "%s/dv/tests/cases/model_readchain.cmd", root);
    CHECK(kkp_model_file(m, path) == 0, "settings rejected");
    CHECK(kkp_model_line(m, channel) == 0, "%s", kkp_model_error(m));
    CHECK(kkp_model_line(m, "read zone=14 count=1 lba=100") == 0, "%s", kkp_model_error(m));
    kkp_model_watch(m, 0);

    while (cycle < MAX_CYCLES && kkp_model_step(m, 1, adc, &gates)) {
        const rd_bd_t *bd = rd_bd(kkp_model_chain(m));
        int k;

        start_pos[cycle] = kkp_model_true_pos(m, 0, 0);
        advance[cycle] = kkp_model_true_pos(m, 0, 1) - start_pos[cycle];
        frags += bd->sof;
        for (k = 0; k < bd->cnt && frags == 1; k++) {
            long long at = bd->instant[k];
            long long adc_cycle = at >= 0 ? at / (64 * 8) : -1;
            double pos;
            double error;

            if (adc_cycle < 0 || adc_cycle >= cycle || start_pos[adc_cycle] < -1.0e8)
                continue;
            pos = start_pos[adc_cycle] + (double)(at - adc_cycle * 64 * 8) / 64.0 * advance[adc_cycle];
            if (pos < 128.0 || pos >= 2176.0)
                continue;
            error = pos - 0.5 - floor(pos - 0.5 + 0.5);
            sum += error;
            square += error * error;
            count++;
        }
        cycle++;
    }
    CHECK(count > 1900, "%s: %d bauds measured", channel, count);
    *mean = count ? sum / count : 0.0;
    *rms = count ? sqrt(square / count) : 1.0;
    kkp_model_free(m);
}

int main(int argc, char **argv)
{
    static const char *channels[] = {
        "channel snr=30 jitter=0 offset=0.5%",
        "channel snr=24 jitter=2% offset=0",
        "channel snr=24 jitter=2% offset=0.5%",
        "channel snr=24 jitter=2% offset=-0.5%",
    };
    const char *root = argc > 1 ? argv[1] : ".";
    size_t k;

    for (k = 0; k < sizeof channels / sizeof channels[0]; k++) {
        double rms;
        double mean;

        run(root, channels[k], &rms, &mean);
        printf("%s: timing error after the preamble, mean %.4f, rms %.4f bit (limit 0.04)\n",
               channels[k], mean, rms);
        CHECK(rms < 0.04, "%s: rms timing error %.4f bit", channels[k], rms);
    }
    return test_finish("model_timing");
}
