/* ============================================================================
 * model_loopback.c : noiseless sectors through the channel, ideal slicing
 * ============================================================================ */
#include "kkp_mdl.h"
#include "kkp_model.h"
#include "model_test.h"

#define MAX_SAMPLES 200000
#define SLICE       20.0

typedef struct {
    double pos;
    int    value;
} sample_t;

static int cmp_sample(const void *x, const void *y)
{
    double a = ((const sample_t *)x)->pos;
    double b = ((const sample_t *)y)->pos;

    return (a > b) - (a < b);
}

/* Slice the interpolated readback at every bit's transition instant. */
static int slice(sample_t *smp, int count, int bits, uint8_t *nrz)
{
    int level = 0;
    int errors = 0;
    int at = 0;
    int n;

    qsort(smp, (size_t)count, sizeof *smp, cmp_sample);
    for (n = 0; n < bits; n++) {
        double value;

        while (at + 1 < count && smp[at + 1].pos <= n)
            at++;
        if (at + 1 >= count || smp[at].pos > n)
            return -1;
        value = smp[at].value + (smp[at + 1].value - smp[at].value) * (n - smp[at].pos) /
                                    (smp[at + 1].pos - smp[at].pos);
        if (value > SLICE) {
            errors += level == 1;
            level = 1;
        } else if (value < -SLICE) {
            errors += level == 0;
            level = 0;
        }
        nrz[n] = (uint8_t)level;
    }
    return errors;
}

/* Descramble an unsplit fragment's data and compare it with the user data. */
static void check_user(const uint8_t *frame, uint32_t lba)
{
    static uint8_t cw[KKP_CW_BITS];
    static uint8_t scr[KKP_INFO_BITS];
    static uint64_t beats[KKP_BEATS];
    uint32_t crc = 0;
    int wrong = 0;
    int i;

    memcpy(cw, frame + 160, 1024);
    memcpy(cw + 1024, frame + 1216, KKP_CW_BITS - 1024);
    kkp_scrambler(scr, KKP_INFO_BITS);
    kkp_user_data(99u, lba, beats);
    for (i = 0; i < KKP_USER_BITS; i++)
        wrong += (cw[i] ^ scr[i]) != ((beats[i / 64] >> (i % 64)) & 1u);
    for (i = 0; i < 32; i++)
        crc = (crc << 1) | (uint32_t)(cw[KKP_USER_BITS + i] ^ scr[KKP_USER_BITS + i]);
    CHECK(wrong == 0, "lba %u: %d user bits wrong", lba, wrong);
    CHECK(crc == kkp_crc_sector(beats, lba), "lba %u: CRC field %08x", lba, crc);
}

static void run(int readers, int lanes, int slots, double ratio)
{
    static sample_t smp[2][MAX_SAMPLES];
    static uint8_t want[3][KKP_FRAG_MAX];
    static uint8_t got[KKP_FRAG_MAX];
    static uint64_t beats[KKP_BEATS];
    static uint8_t info[KKP_INFO_BITS];
    static uint8_t cw[KKP_CW_BITS];
    char line[128];
    const int split_bytes = 1874;
    int want_bits[3];
    int count[2] = {0, 0};
    int frag = -1;
    int gate_before = 0;
    int frags_seen = 0;
    unsigned int adc[4];
    int gates;
    int cycles = 0;
    kkp_code_t code;
    char err[256];
    void *m = kkp_model_new(readers, lanes, slots);
    int r;
    int k;

    CHECK(m != NULL, "no model for %d/%d/%d", readers, lanes, slots);
    if (!m)
        return;
    CHECK(kkp_code_load(&code, err, sizeof err) == 0, "code: %s", err);

    CHECK(kkp_model_line(m, "channel media=long noise=off density=0.8 skew=0.25 data=99") == 0, "%s",
          kkp_model_error(m));
    snprintf(line, sizeof line, "zone 3 ratio=%g target=pr2 budget=1", ratio);
    CHECK(kkp_model_line(m, line) == 0, "%s", kkp_model_error(m));
    CHECK(kkp_model_line(m, "read zone=3 count=2 split=1@1874 lba=1000") == 0, "%s",
          kkp_model_error(m));

    /* fragments the write path records */
    for (k = 0; k < 2; k++) {
        kkp_user_data(99u, 1000u + (uint32_t)k, beats);
        kkp_info_bits(beats, 1000u + (uint32_t)k, info);
        kkp_code_encode(&code, info, cw);
        if (k == 0) {
            want_bits[0] = kkp_frame(cw, 0, 0, want[0]);
        } else {
            want_bits[1] = kkp_frame(cw, split_bytes, 0, want[1]);
            want_bits[2] = kkp_frame(cw, split_bytes, 1, want[2]);
        }
    }

    while (kkp_model_step(m, 1, adc, &gates) && cycles < 400000) {
        int gate = gates & KKP_GATE_RD;

        cycles++;
        if (gate && !gate_before) {
            if (frag >= 0) {
                for (r = 0; r < readers; r++) {
                    int errors = slice(smp[r], count[r], want_bits[frag], got);

                    CHECK(errors == 0, "fragment %d reader %d: %d slicing faults", frag, r,
                          errors);
                    CHECK(memcmp(got, want[frag], (size_t)want_bits[frag]) == 0,
                          "fragment %d reader %d bits differ", frag, r);
                    if (frag == 0)
                        check_user(got, 1000u);
                }
            }
            frag++;
            frags_seen++;
            count[0] = count[1] = 0;
        }
        gate_before = gate;
        if (!gate || frag > 2)
            continue;
        for (r = 0; r < readers; r++) {
            for (k = 0; k < lanes; k++) {
                int index = r * lanes + k;
                int value = (int)((adc[index / 4] >> (8 * (index % 4))) & 0xFFu);

                if (count[r] < MAX_SAMPLES) {
                    smp[r][count[r]].pos = kkp_model_true_pos(m, r, k);
                    smp[r][count[r]].value = value >= 128 ? value - 256 : value;
                    count[r]++;
                }
            }
        }
    }
    CHECK(frags_seen == 3, "%d read gates instead of 3", frags_seen);
    if (frag == 2) {
        for (r = 0; r < readers; r++) {
            int errors = slice(smp[r], count[r], want_bits[2], got);

            CHECK(errors == 0, "fragment 2 reader %d: %d slicing faults", r, errors);
            CHECK(memcmp(got, want[2], (size_t)want_bits[2]) == 0,
                  "fragment 2 reader %d bits differ", r);
        }
    }
    CHECK(cycles < 400000, "time line did not end");
    printf("build %d/%d/%d ratio %g: %d cycles\n", readers, lanes, slots, ratio, cycles);
    kkp_model_free(m);
}

int main(void)
{
    run(1, 4, 2, 0.5);
    run(2, 8, 4, 0.5);
    return test_finish("model_loopback");
}
