/* ============================================================================
 * model_readchain.c : bit-true read chain decodes the written fragments
 * ============================================================================ */
#include "kkp_mdl.h"
#include "kkp_model.h"
#include "model_test.h"

#define MAX_FRAGS  8
#define MAX_BAUDS  40000
#define MAX_CYCLES 100000

typedef struct {
    const char *name;
    int         readers;
    int         lanes;
    int         slots;
    const char *channel;
    const char *impair;
    const char *read;
    int         recovered;   /* fragment whose alignment must come from SM2 */
    int         max_errors;  /* loop-detector errors allowed per fragment, for the
                              * odd noise event and for bauds an asperity erases */
    int         flags[2];    /* status flags of the two sectors */
    int         ok[2];
} scenario_t;

static unsigned field_of(const unsigned *rec, int at, int width)
{
    unsigned value = 0;
    int k;

    for (k = 0; k < width; k++)
        value |= ((rec[(at + k) / 32] >> ((at + k) % 32)) & 1u) << k;
    return value;
}

static void run(const char *root, const scenario_t *sc)
{
    static uint8_t dec[MAX_FRAGS][MAX_BAUDS];
    static signed char llr[MAX_FRAGS][MAX_BAUDS];
    int llr_count[MAX_FRAGS];
    int llr_frag = -1;
    static uint8_t want[MAX_FRAGS][KKP_FRAG_MAX];
    static uint64_t beats[KKP_BEATS];
    static uint8_t info[KKP_INFO_BITS];
    static uint8_t cw[KKP_CW_BITS];
    int want_bits[MAX_FRAGS];
    int count[MAX_FRAGS];
    int align[MAX_FRAGS];
    int recovered[MAX_FRAGS];
    int fails = 0;
    int frags = 0;
    int frag = -1;
    int cycles = 0;
    int flush = 0;
    int lanes = sc->lanes;
    unsigned int adc[4];
    unsigned int rec[64];
    int gates;
    char path[1024];
    char err[256];
    kkp_code_t code;
    void *m = kkp_model_new(sc->readers, sc->lanes, sc->slots);
    int sector;
    int k;

    memset(count, 0, sizeof count);
    memset(llr_count, 0, sizeof llr_count);
    for (k = 0; k < MAX_FRAGS; k++)
        align[k] = -1;
    CHECK(m != NULL, "%s: no model", sc->name);
    if (!m)
        return;
    CHECK(kkp_code_load(&code, err, sizeof err) == 0, "code: %s", err);
    snprintf(path, sizeof path, "%s/dv/tests/cases/model_readchain.cmd", root);
    CHECK(kkp_model_file(m, path) == 0, "%s: settings rejected", sc->name);
    CHECK(kkp_model_line(m, sc->channel) == 0, "%s: %s", sc->name, kkp_model_error(m));
    if (sc->impair)
        CHECK(kkp_model_line(m, sc->impair) == 0, "%s: %s", sc->name, kkp_model_error(m));
    CHECK(kkp_model_line(m, sc->read) == 0, "%s: %s", sc->name, kkp_model_error(m));
    kkp_model_watch(m, (1 << KKP_STREAM_PK) | (1 << KKP_STREAM_SM) | (1 << KKP_STREAM_SD));

    /* fragments the write path records: LBA 100 on, split 1@1874 */
    for (sector = 0; sector < 2; sector++) {
        int split = (strstr(sc->read, "split") && sector == 1) ? 1874 : 0;
        int f;

        kkp_user_data(0x4B4F4B4F50550001ull, 100u + (uint32_t)sector, beats);
        kkp_info_bits(beats, 100u + (uint32_t)sector, info);
        kkp_code_encode(&code, info, cw);
        for (f = 0; f < kkp_frag_count(split); f++) {
            want_bits[frags] = kkp_frame(cw, split, f, want[frags]);
            frags++;
        }
    }

    /* keep clocking after the time line ends, to drain the pipeline */
    while (cycles < MAX_CYCLES && (kkp_model_step(m, 100, adc, &gates) || flush++ < 400)) {
        cycles++;
        while (kkp_model_exp_stream(m, KKP_STREAM_PK, rec) == 1) {
            int cnt = (int)field_of(rec, 1, 4);
            int dec_at = 5 + 8 * lanes;

            if (field_of(rec, dec_at + 2 * lanes, 1))
                frag++;
            if (frag < 0 || frag >= MAX_FRAGS)
                continue;
            for (k = 0; k < cnt && count[frag] < MAX_BAUDS; k++)
                dec[frag][count[frag]++] = (uint8_t)field_of(rec, dec_at + k, 1);
        }
        while (kkp_model_exp_stream(m, KKP_STREAM_SD, rec) == 1) {
            int cnt = (int)field_of(rec, 1, 4);

            if (field_of(rec, 5 + 6 * lanes, 1))
                llr_frag++;
            if (llr_frag < 0 || llr_frag >= MAX_FRAGS)
                continue;
            for (k = 0; k < cnt && llr_count[llr_frag] < MAX_BAUDS; k++) {
                int value = (int)field_of(rec, 5 + 6 * k, 6);

                llr[llr_frag][llr_count[llr_frag]++] = (signed char)(value >= 32 ? value - 64 : value);
            }
        }
        while (kkp_model_exp_stream(m, KKP_STREAM_SM, rec) == 1) {
            if (field_of(rec, 2, 1) && frag >= 0 && frag < MAX_FRAGS) {
                align[frag] = (int)field_of(rec, 3, 16);
                recovered[frag] = (int)field_of(rec, 19, 1);
            }
            fails += (int)field_of(rec, 20, 1);
        }
    }
    CHECK(cycles < MAX_CYCLES, "%s: time line did not end", sc->name);

    /* sector outcome after one decoder pass */
    for (sector = 0; sector < 2; sector++) {
        long long word;
        long long mask;
        long long beat;
        int last;
        int known;
        int wrong = 0;
        long long want_word = (1ll << 60) | ((long long)sc->ok[sector] << 59) |
                              ((long long)sc->flags[sector] << 48) |
                              ((sc->flags[sector] & 0x10) ? 0 : 1ll << 44) | (100 + sector);

        kkp_user_data(0x4B4F4B4F50550001ull, 100u + (uint32_t)sector, beats);
        CHECK(kkp_model_exp_stat(m, &word, &mask) == 1, "%s: sector %d has no status", sc->name,
              sector);
        CHECK(word == want_word && mask == -1ll, "%s: sector %d status %016llx, want %016llx",
              sc->name, sector, word, want_word);
        for (k = 0; k < KKP_BEATS; k++) {
            if (kkp_model_exp_rdata(m, &beat, &last, &known) != 1) {
                wrong++;
                continue;
            }
            if (sc->ok[sector])
                wrong += (uint64_t)beat != beats[k];
            else if (sc->flags[sector] & 0x10)
                wrong += beat != 0;
            wrong += last != (k == KKP_BEATS - 1) || !known;
        }
        CHECK(wrong == 0, "%s: sector %d has %d wrong beats", sc->name, sector, wrong);
        printf("%s: sector %d status %016llx\n", sc->name, sector, word);
    }

    /* statistics of the two sectors */
    {
        int kind;
        long long a;
        long long b;
        int ok_count = sc->ok[0] + sc->ok[1];
        int ran = !(sc->flags[0] & 0x10) + !(sc->flags[1] & 0x10);

        while (kkp_model_next(m, &kind, &a, &b))
            ;
        CHECK(kkp_model_line(m, "stats read") == 0, "%s: stats read", sc->name);
        while (kkp_model_next(m, &kind, &a, &b)) {
            if (kind != KKP_ACT_APB_READ)
                continue;
            if (a == 0x0C4)
                CHECK(b == ok_count, "%s: STAT_OK %lld", sc->name, b);
            else if (a == 0x0C8)
                CHECK(b == 2 - ok_count, "%s: STAT_FAIL %lld", sc->name, b);
            else if (a == 0x0D0)
                CHECK(b == 2 - ran, "%s: histogram bin 0 %lld", sc->name, b);
            else if (a == 0x0D4)
                CHECK(b == ran, "%s: histogram bin 1 %lld", sc->name, b);
            else if (a == 0x0CC)
                CHECK((short)(b & 0xFFFF) < 0 && (short)(b >> 16) <= (short)(b & 0xFFFF),
                      "%s: STAT_SNR %08llx with SNR_THR 0", sc->name, b);
            else
                CHECK(b == 0, "%s: register %llx %lld", sc->name, a, b);
        }
    }
    CHECK(frag + 1 == frags, "%s: %d fragments packed, %d recorded", sc->name, frag + 1, frags);
    CHECK(fails == (sc->max_errors < 0), "%s: %d sync failures", sc->name, fails);

    for (k = 0; k < frags && k <= frag && sc->max_errors >= 0; k++) {
        int base = align[k] - (KKP_PRE_BITS + KKP_MARK_BITS);
        int errors = 0;
        int soft_errors = 0;
        int soft_zero = 0;
        int n;

        CHECK(align[k] >= 0, "%s: fragment %d never aligned", sc->name, k);
        if (align[k] < 0)
            continue;
        CHECK(recovered[k] == (k == sc->recovered), "%s: fragment %d recovered flag %d",
              sc->name, k, recovered[k]);
        for (n = KKP_PRE_BITS + KKP_MARK_BITS; n < want_bits[k] - KKP_POST_BITS; n++) {
            if (base + n < 0 || base + n >= count[k])
                errors++;
            else
                errors += dec[k][base + n] != want[k][n];
        }
        CHECK(errors <= sc->max_errors, "%s: fragment %d has %d decision errors", sc->name, k,
              errors);
        CHECK(llr_count[k] == count[k], "%s: fragment %d has %d LLRs for %d bauds", sc->name, k,
              llr_count[k], count[k]);
        for (n = KKP_PRE_BITS + KKP_MARK_BITS; n < want_bits[k] - KKP_POST_BITS; n++) {
            int at = base + n;

            if (at < 0 || at >= llr_count[k] || llr[k][at] == 0)
                soft_zero++;
            else
                soft_errors += (llr[k][at] > 0) != want[k][n];
        }
        CHECK(soft_errors <= sc->max_errors && soft_zero <= sc->max_errors,
              "%s: fragment %d has %d LLR sign errors and %d zero LLRs", sc->name, k, soft_errors,
              soft_zero);
        printf("%s: fragment %d aligned at %d%s, %d decision errors, %d LLR sign errors, "
               "%d zero LLRs\n", sc->name, k, align[k], recovered[k] ? " from SM2" : "", errors,
               soft_errors, soft_zero);
    }
    kkp_model_free(m);
}

int main(int argc, char **argv)
{
    static const scenario_t scenarios[] = {
        {"clean large", 2, 8, 4, "channel snr=30 jitter=0 skew=0.25", NULL,
         "read zone=14 count=2 lba=100", -1, 4, {0, 0}, {1, 1}},
        {"clean small", 1, 4, 2, "channel snr=30 jitter=0", NULL,
         "read zone=14 count=2 lba=100", -1, 4, {0, 0}, {1, 1}},
        {"offset +0.5%", 2, 8, 4, "channel snr=30 jitter=0 offset=0.5%", NULL,
         "read zone=14 count=2 lba=100", -1, 4, {0, 0}, {1, 1}},
        {"offset -0.5%", 2, 8, 4, "channel snr=30 jitter=0 offset=-0.5%", NULL,
         "read zone=14 count=2 lba=100", -1, 4, {0, 0}, {1, 1}},
        {"split", 2, 8, 4, "channel snr=30 jitter=0", NULL,
         "read zone=14 count=2 lba=100 split=1@1874", -1, 4, {0, 0}, {1, 1}},
        {"asperity over SM1", 2, 8, 4, "channel snr=30 jitter=0",
         "asperity sector=1 start=120 len=48 amp=6", "read zone=14 count=2 lba=100", 1, 64,
         {0, 1}, {1, 1}},
        {"gate drop", 2, 8, 4, "channel snr=30 jitter=0", "gate drop sector=1 at=36400",
         "read zone=14 count=2 lba=100", -1, 1000, {0, 2}, {1, 1}},
        {"both marks lost", 2, 8, 4, "channel snr=30 jitter=0",
         "asperity sector=0 start=110 len=1200 amp=6", "read zone=14 count=2 lba=100", -1, -1,
         {0x10, 0}, {0, 1}},
        {"nominal", 2, 8, 4, "channel snr=24 jitter=2%", NULL, "read zone=14 count=2 lba=100", -1,
         400, {0, 0}, {1, 1}},
        {"nominal +0.5%", 2, 8, 4, "channel snr=24 jitter=2% offset=0.5% seed=7", NULL,
         "read zone=14 count=2 lba=100", -1, 400, {0, 0}, {1, 1}},
    };
    const char *root = argc > 1 ? argv[1] : ".";
    size_t k;

    for (k = 0; k < sizeof scenarios / sizeof scenarios[0]; k++)
        run(root, &scenarios[k]);
    return test_finish("model_readchain");
}
