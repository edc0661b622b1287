/* ============================================================================
 * model_iter.c : global iterations of the reference model
 * ============================================================================ */
#include "kkp_mdl.h"
#include "kkp_model.h"
#include "model_test.h"

#define SECTORS    8
#define MAX_CYCLES 400000

typedef struct {
    long long word[SECTORS];
    uint32_t  crc[SECTORS];
    int       passes[SECTORS];
    uint32_t  it_crc[SECTORS];
    int       sectors;
} run_t;

static uint32_t crc_step(uint32_t crc, uint64_t value)
{
    int k;

    for (k = 0; k < 64; k++) {
        uint32_t bit = ((uint32_t)(value >> k) & 1u) ^ (crc >> 31);

        crc = (crc << 1) ^ (bit ? KKP_CRC_POLY : 0u);
    }
    return crc;
}

/* One read of the case file. count is the global-iteration count chosen for
 * every sector: 0 keeps the unforced run, 1 takes the first pass. */
static void run(const char *root, int count, run_t *out)
{
    char path[1024];
    void *m = kkp_model_new(2, 8, 4);
    unsigned int adc[4];
    unsigned int rec[2];
    long long a;
    long long b;
    long long word;
    long long mask;
    long long beat;
    int kind;
    int gates;
    int last;
    int known;
    int cycles = 0;
    int flush = 0;
    int sector;

    memset(out, 0, sizeof *out);
    CHECK(m != NULL, "no model");
    if (!m)
        return;
    kkp_model_watch(m, 0);
    snprintf(path, sizeof path, "%s/dv/tests/cases/tb_setup.cmd", root);
    CHECK(kkp_model_file(m, path) == 0, "setup rejected");
    snprintf(path, sizeof path, "%s/dv/tests/cases/model_iter.cmd", root);
    CHECK(kkp_model_file(m, path) == 0, "case rejected: %s", kkp_model_error(m));
    while (kkp_model_next(m, &kind, &a, &b))
        ;
    while (cycles < MAX_CYCLES && (kkp_model_step(m, 1, adc, &gates) || flush++ < 400))
        cycles++;
    CHECK(cycles < MAX_CYCLES, "time line did not end");

    for (sector = 0; sector < SECTORS; sector++) {
        long long id;
        int budget;
        int passes;
        int frags;
        int pass;
        int k;

        if (kkp_model_exp_read_info(m, &id, &budget, &passes) != 1) {
            CHECK(0, "sector %d not known", sector);
            break;
        }
        CHECK(id == sector && budget == 3 && passes >= 1 && passes <= 3,
              "sector %d: id %lld budget %d passes %d", sector, id, budget, passes);
        CHECK(kkp_model_exp_choose(m, passes + 1, 0) == -1, "sector %d takes %d passes", sector,
              passes + 1);
        CHECK(kkp_model_exp_choose(m, count ? count : passes, 0) == 1, "sector %d choice", sector);
        CHECK(kkp_model_exp_stat(m, &word, &mask) == 1, "sector %d status", sector);
        out->word[sector] = word;
        out->passes[sector] = passes;
        for (k = 0; k < KKP_BEATS; k++) {
            CHECK(kkp_model_exp_rdata(m, &beat, &last, &known) == 1 && known &&
                      last == (k == KKP_BEATS - 1),
                  "sector %d beat %d", sector, k);
            out->crc[sector] = crc_step(out->crc[sector], (uint64_t)beat);
        }

        /* detector passes of the unforced run */
        CHECK(kkp_model_it_info(m, id, &pass, &frags) == 1 && pass == passes - 1 && frags == 1,
              "sector %d: %d detector passes, %d fragments", sector, pass, frags);
        for (pass = 1; pass < passes; pass++) {
            int len = kkp_model_it_llr(m, id, pass, 0, 0, rec);
            int start;

            CHECK(len > 36864 && len <= 36864 + 304, "sector %d pass %d length %d", sector, pass,
                  len);
            for (start = 0; start < len; start += 8) {
                kkp_model_it_llr(m, id, pass, 0, start, rec);
                out->it_crc[sector] = crc_step(out->it_crc[sector],
                                               ((uint64_t)rec[1] << 32) | rec[0]);
            }
        }
        CHECK(kkp_model_it_llr(m, id, passes + 1, 0, 0, rec) == -1,
              "sector %d pass beyond the run", sector);
        CHECK((kkp_model_it_llr(m, id, passes, 0, 0, rec) > 0) == (passes < 3),
              "sector %d: detector pass after the converged pass", sector);
        out->sectors++;
    }
    CHECK(kkp_model_exp_stat(m, &word, &mask) == 0, "status beyond the read");
    kkp_model_free(m);
}

int main(int argc, char **argv)
{
    static run_t unforced;
    static run_t again;
    static run_t first;
    const char *root = argc > 1 ? argv[1] : ".";
    int ok_unforced = 0;
    int ok_first = 0;
    int sector;

    run(root, 0, &unforced);
    run(root, 0, &again);
    run(root, 1, &first);

    for (sector = 0; sector < SECTORS; sector++) {
        long long w = unforced.word[sector];
        int k = (int)((w >> 44) & 15);

        ok_unforced += (int)((w >> 59) & 1);
        ok_first += (int)((first.word[sector] >> 59) & 1);
        printf("sector %d: %s after %d global iterations, %d unsatisfied checks; first pass %s\n",
               sector, ((w >> 59) & 1) ? "ok" : "failed", k, (int)((w >> 32) & 0xFFF),
               ((first.word[sector] >> 59) & 1) ? "ok" : "failed");

        /* deterministic results and detector passes */
        CHECK(again.word[sector] == w && again.crc[sector] == unforced.crc[sector] &&
                  again.it_crc[sector] == unforced.it_crc[sector],
              "sector %d differs between two runs", sector);

        /* iterations: the converged pass, or the budget */
        CHECK(k == unforced.passes[sector] && (((w >> 59) & 1) || k == 3),
              "sector %d: %d iterations, ok %d", sector, k, (int)((w >> 59) & 1));
        CHECK(((first.word[sector] >> 44) & 15) == 1, "sector %d forced to one pass", sector);
        if (k == 1)
            CHECK(first.word[sector] == w && first.crc[sector] == unforced.crc[sector],
                  "sector %d converged at pass 1 but its pass-1 result differs", sector);
    }
    printf("converged: %d of %d after the global iterations, %d after one pass\n", ok_unforced,
           SECTORS, ok_first);
    CHECK(ok_unforced > ok_first, "global iterations converge no more sectors than one pass");
    CHECK(unforced.passes[5] == 3, "burst sector needs %d passes", unforced.passes[5]);
    return test_finish("model_iter");
}
