/* ============================================================================
 * model_cut_pre.c : reads after a gate cut in the preamble
 * ============================================================================ */
#include "kkp_mdl.h"
#include "kkp_mdl_read.h"
#include "kkp_model.h"
#include "model_test.h"

#define MAX_CYCLES 100000
#define LBA_CUT    5000u
#define LBA_NEXT   6000u

typedef struct {
    const char *name;
    int         readers;
    int         lanes;
    int         slots;
    int         latency;   /* soft detector LAT */
} build_t;

static const build_t builds[2] = {
    {"large", 2, 8, 4, 128},
    {"small", 1, 4, 2, 148},
};

/* Corners reached, per build and case */
typedef struct {
    int runs;
    int loads_overlap;   /* next raw sof before the cut fragment was taken */
    int sdet_overlap;    /* pk_sof groups closer than LAT */
    int eq_overlap;      /* both command entries queued at once */
} reach_t;

static void line(void *m, const char *text)
{
    CHECK(kkp_model_line(m, text) == 0, "'%s': %s", text, kkp_model_error(m));
}

static void run(const char *root, const build_t *b, int same_step, int cut, int spacing,
                int take, const char *offset, int seed, reach_t *reach)
{
    static uint64_t beats[KKP_BEATS];
    const char *seeds = "seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,"
                        "-0.0128,-0.0057,-0.0003,-0.0091";
    void *m = kkp_model_new(b->readers, b->lanes, b->slots);
    char text[512];
    char tag[128];
    unsigned int adc[4];
    long long word;
    long long mask;
    long long beat;
    long long a;
    long long v;
    long long fall = -1;
    long long rise = -1;
    long long cycle = 0;
    int accepted = 1;
    int was_high = 0;
    int gates;
    int kind;
    int last;
    int known;
    int flush = 0;
    int wrong = 0;
    int high;
    int k;
    rd_count_t count;

    snprintf(tag, sizeof tag, "%s %s cut=%d spacing=%d take=%d offset=%s", b->name,
             same_step ? "a" : "b", cut, spacing, take, offset);
    CHECK(m != NULL, "%s: no model", tag);
    if (!m)
        return;
    snprintf(text, sizeof text, "%s/dv/tests/cases/tb_setup.cmd", root);
    CHECK(kkp_model_file(m, text) == 0, "%s: setup rejected", tag);
    snprintf(text, sizeof text, "channel density=2.0 snr=30 jitter=1%% offset=%s seed=%d data=%d",
             offset, seed, seed);
    line(m, text);
    snprintf(text, sizeof text, "zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 %s", seeds);
    line(m, text);
    snprintf(text, sizeof text, "zone 6 ratio=%s target=gpr3 budget=2 freeze=1 %s",
             same_step ? "0.9375" : "0.5", seeds);
    line(m, text);
    snprintf(text, sizeof text, "gate drop sector=0 at=%d", cut);
    line(m, text);
    snprintf(text, sizeof text, "read zone=5 count=1 lba=%u stop=1", LBA_CUT);
    line(m, text);
    snprintf(text, sizeof text, "read zone=6 count=1 lba=%u take=%d", LBA_NEXT, take);
    line(m, text);
    kkp_model_watch(m, 0);
    while (kkp_model_next(m, &kind, &a, &v))
        ;

    /* the second read is taken so that its gate rises spacing cycles after
     * the first cycle in which the cut gate is low */
    while (cycle < MAX_CYCLES && (kkp_model_step(m, accepted, adc, &gates) || flush++ < 2000)) {
        high = (gates & KKP_GATE_RD) != 0;
        if (was_high && !high && fall < 0)
            fall = cycle;
        if (high && !was_high && fall >= 0 && rise < 0)
            rise = cycle;
        if (fall >= 0 && cycle == fall + spacing - take)
            accepted = 2;
        was_high = high;
        cycle++;
    }
    CHECK(cycle < MAX_CYCLES, "%s: time line did not end", tag);
    CHECK(rise - fall == spacing, "%s: gate rose %lld cycles after the fall", tag, rise - fall);

    /* the cut sector: sync_fail, no decoder pass, 512 zero beats */
    CHECK(kkp_model_exp_stat(m, &word, &mask) == 1, "%s: cut sector has no status", tag);
    CHECK(word == ((1ll << 60) | (1ll << (48 + KKP_F_SYNCFAIL)) | LBA_CUT),
          "%s: cut sector status %016llx", tag, word);
    for (k = 0; k < KKP_BEATS; k++) {
        if (kkp_model_exp_rdata(m, &beat, &last, &known) != 1)
            wrong++;
        else
            wrong += beat != 0 || last != (k == KKP_BEATS - 1) || !known;
    }
    CHECK(wrong == 0, "%s: cut sector, %d beats wrong", tag, wrong);

    /* the next sector: ok, no flag, every user bit */
    wrong = 0;
    kkp_user_data((uint64_t)seed, LBA_NEXT, beats);
    CHECK(kkp_model_exp_stat(m, &word, &mask) == 1, "%s: next sector has no status", tag);
    CHECK((word >> 60) == 1 && ((word >> 59) & 1) && ((word >> 48) & 0x3FF) == 0 &&
              (uint32_t)word == LBA_NEXT,
          "%s: next sector status %016llx", tag, word);
    for (k = 0; k < KKP_BEATS; k++) {
        if (kkp_model_exp_rdata(m, &beat, &last, &known) != 1)
            wrong++;
        else
            wrong += (uint64_t)beat != beats[k] || last != (k == KKP_BEATS - 1) || !known;
    }
    CHECK(wrong == 0, "%s: next sector, %d beats wrong", tag, wrong);
    CHECK(kkp_model_exp_stat(m, &word, &mask) == 0, "%s: status beyond the commands", tag);

    /* the cut fragment keeps its nominal loads, the next one is estimated */
    rd_counts(kkp_model_chain(m), &count);
    CHECK(count.nominal == 1 && count.estimates == 1, "%s: %lld nominal, %lld estimated", tag,
          count.nominal, count.estimates);

    /* at these spacings the next fragment starts inside the cut one's delay */
    if (spacing <= 48)
        CHECK(count.loads_peak >= 2 && count.pk_sof_gap < b->latency && count.eq_cmd_peak >= 2,
              "%s: fragments never in flight together (%d loads, pk_sof %lld apart, %d entries)",
              tag, count.loads_peak, count.pk_sof_gap, count.eq_cmd_peak);
    reach->runs++;
    reach->loads_overlap += count.loads_peak >= 2;
    reach->sdet_overlap += count.pk_sof_gap < b->latency;
    reach->eq_overlap += count.eq_cmd_peak >= 2;
    kkp_model_free(m);
}

/* One read whose first RUN sectors are cut in the preamble, or one cycle after
 * the gate rises, each next gate 4 to 6 cycles after the fall */
#define RUN     20
#define LBA_RUN 7000u

static void run_one_command(const char *root, const build_t *b, int seed)
{
    static uint64_t beats[KKP_BEATS];
    void *m = kkp_model_new(b->readers, b->lanes, b->slots);
    char text[512];
    unsigned int adc[4];
    long long word;
    long long mask;
    long long beat;
    long long a;
    long long v;
    long long fall = -1;
    long long cycle = 0;
    int spaced = 0;
    int rises = 0;
    int was_high = 0;
    int gates;
    int kind;
    int last;
    int known;
    int flush = 0;
    int sector;
    int k;
    rd_count_t count;

    CHECK(m != NULL, "%s run: no model", b->name);
    if (!m)
        return;
    snprintf(text, sizeof text, "%s/dv/tests/cases/tb_setup.cmd", root);
    CHECK(kkp_model_file(m, text) == 0, "%s run: setup rejected", b->name);
    snprintf(text, sizeof text, "channel density=2.0 snr=30 jitter=1%% offset=0.5%% seed=%d data=%d",
             seed, seed);
    line(m, text);
    line(m, "zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,"
            "0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091");
    for (sector = 0; sector < RUN; sector++) {
        /* at -27 the gate is high for 5 bits, which is one cycle */
        int cut = sector == 0 ? 8 : (sector == 5 ? 64 : (sector == 10 ? 127 : -27));

        snprintf(text, sizeof text, "gate drop sector=%d at=%d next=%d", sector, cut,
                 4 + sector % 3);
        line(m, text);
    }
    snprintf(text, sizeof text, "read zone=5 count=%d lba=%u take=4", RUN + 1, LBA_RUN);
    line(m, text);
    kkp_model_watch(m, 0);
    while (kkp_model_next(m, &kind, &a, &v))
        ;

    /* each gate of the run rises its own spacing after the fall before it */
    while (cycle < MAX_CYCLES && (kkp_model_step(m, 1, adc, &gates) || flush++ < 2000)) {
        int high = (gates & KKP_GATE_RD) != 0;

        if (was_high && !high)
            fall = cycle;
        if (high && !was_high) {
            if (rises >= 1 && rises <= RUN)
                spaced += cycle - fall == 4 + (rises - 1) % 3;
            rises++;
        }
        was_high = high;
        cycle++;
    }
    CHECK(cycle < MAX_CYCLES, "%s run: time line did not end", b->name);
    CHECK(rises == RUN + 1 && spaced == RUN, "%s run: %d gates, %d placed", b->name, rises,
          spaced);

    for (sector = 0; sector <= RUN; sector++) {
        uint32_t lba = LBA_RUN + (uint32_t)sector;
        int wrong = 0;

        kkp_user_data((uint64_t)seed, lba, beats);
        CHECK(kkp_model_exp_stat(m, &word, &mask) == 1, "%s run: sector %d has no status",
              b->name, sector);
        if (sector < RUN)
            CHECK(word == ((1ll << 60) | (1ll << (48 + KKP_F_SYNCFAIL)) | lba),
                  "%s run: cut sector %d status %016llx", b->name, sector, word);
        else
            CHECK((word >> 60) == 1 && ((word >> 59) & 1) && ((word >> 48) & 0x3FF) == 0 &&
                      (uint32_t)word == lba,
                  "%s run: last sector status %016llx", b->name, word);
        for (k = 0; k < KKP_BEATS; k++) {
            uint64_t want = sector < RUN ? 0 : beats[k];

            if (kkp_model_exp_rdata(m, &beat, &last, &known) != 1)
                wrong++;
            else
                wrong += (uint64_t)beat != want || last != (k == KKP_BEATS - 1) || !known;
        }
        CHECK(wrong == 0, "%s run: sector %d, %d beats wrong", b->name, sector, wrong);
    }
    CHECK(kkp_model_exp_stat(m, &word, &mask) == 0, "%s run: status beyond the command",
          b->name);

    /* every cut fragment in flight at once with the ones before it */
    rd_counts(kkp_model_chain(m), &count);
    CHECK(count.nominal == RUN && count.estimates == 1, "%s run: %lld nominal, %lld estimated",
          b->name, count.nominal, count.estimates);
    CHECK(count.loads_peak >= 14 && count.sdet_peak >= 14,
          "%s run: at most %d load records and %d soft-detector fragments in flight", b->name,
          count.loads_peak, count.sdet_peak);
    printf("%s run of %d cut sectors: %d load records, %d soft-detector fragments in flight, "
           "pk_sof %lld cycles apart\n",
           b->name, RUN, count.loads_peak, count.sdet_peak, count.pk_sof_gap);
    kkp_model_free(m);
}

/* argv[1] is the checkout; argv[2] and argv[3], when given, pick one build
 * (large or small) and one part: a cut (8, 64 or 127) or the one-command run.
 * Every part keeps the seeds, offsets and takes of the whole sweep. */
int main(int argc, char **argv)
{
    static const int cuts[3] = {8, 64, 127};
    static const int same[] = {4, 5, 6, 8, 12, 16, 24, 32, 40, 48, 64, 96, 128, 160};
    static const int other[] = {32, 33, 40, 47, 51, 64, 96, 128, 160};
    static const char *offsets[3] = {"0.5%", "-0.5%", "0"};
    const int n_same = (int)(sizeof same / sizeof same[0]);
    const int n_other = (int)(sizeof other / sizeof other[0]);
    const char *root = argc > 1 ? argv[1] : ".";
    const char *want_build = argc > 2 ? argv[2] : NULL;
    const char *want_part = argc > 3 ? argv[3] : NULL;
    int parts = 0;
    int bi;
    int c;
    int s;

    for (bi = 0; bi < 2; bi++) {
        reach_t reach[2];

        if (want_build && strcmp(want_build, builds[bi].name) != 0)
            continue;
        memset(reach, 0, sizeof reach);
        for (c = 0; c < 3; c++) {
            char part[16];

            snprintf(part, sizeof part, "%d", cuts[c]);
            if (want_part && strcmp(want_part, part) != 0)
                continue;
            parts++;
            for (s = 0; s < n_same; s++) {
                int index = (bi * 3 + c) * (n_same + n_other) + s;
                int take = 4 + index % 7;

                run(root, &builds[bi], 1, cuts[c], same[s], take > same[s] ? same[s] : take,
                    offsets[index % 3], 700 + index, &reach[0]);
            }
            for (s = 0; s < n_other; s++) {
                int index = (bi * 3 + c) * (n_same + n_other) + n_same + s;

                run(root, &builds[bi], 0, cuts[c], other[s], 4 + index % 7, offsets[index % 3],
                    700 + index, &reach[1]);
            }
        }
        if (!want_part || strcmp(want_part, "run") == 0) {
            parts++;
            run_one_command(root, &builds[bi], 900 + bi);
        }
        for (c = 0; c < 2; c++) {
            if (reach[c].runs == 0)
                continue;
            printf("%s case %c: %d runs, load records overlapped in %d, soft-detector "
                   "fragments in %d, equalizer entries in %d\n",
                   builds[bi].name, 'a' + c, reach[c].runs, reach[c].loads_overlap,
                   reach[c].sdet_overlap, reach[c].eq_overlap);
        }
    }
    CHECK(parts > 0, "no part named '%s %s'", want_build ? want_build : "",
          want_part ? want_part : "");
    return test_finish("model_cut_pre");
}
