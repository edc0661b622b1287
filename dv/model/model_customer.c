/* ============================================================================
 * model_customer.c : the customer's lines through the whole model
 * ============================================================================ */
#include "kkp_mdl.h"
#include "kkp_model.h"
#include "model_test.h"

#define MAX_CYCLES 1000000

int main(int argc, char **argv)
{
    static uint64_t beats[KKP_BEATS];
    const char *root = argc > 1 ? argv[1] : ".";
    char path[1024];
    void *m = kkp_model_new(2, 8, 4);
    unsigned int adc[4];
    long long word;
    long long mask;
    long long beat;
    long long a;
    long long b;
    int gates;
    int kind;
    int last;
    int known;
    int cycles = 0;
    int flush = 0;
    int ok = 0;
    int recovered = 0;
    int sector;
    int k;

    CHECK(m != NULL, "no model");
    if (!m)
        return test_finish("model_customer");
    kkp_model_watch(m, 0);
    snprintf(path, sizeof path, "%s/dv/tests/cases/model_customer_setup.cmd", root);
    CHECK(kkp_model_file(m, path) == 0, "setup rejected");
    snprintf(path, sizeof path, "%s/dv/tests/cases/model_customer.cmd", root);
    CHECK(kkp_model_file(m, path) == 0, "customer's lines rejected");

    /* take the actions up to the statistics, which wait for the statuses */
    while (kkp_model_next(m, &kind, &a, &b) && kind != KKP_ACT_DRAIN)
        ;
    while (cycles < MAX_CYCLES && (kkp_model_step(m, 3, adc, &gates) || flush++ < 400))
        cycles++;
    CHECK(cycles < MAX_CYCLES, "time line did not end");

    /* 32 read sectors, in order, every user bit back */
    for (sector = 0; sector < 32; sector++) {
        uint32_t lba = (14u << 16) + (uint32_t)sector;
        int wrong = 0;

        CHECK(kkp_model_exp_stat(m, &word, &mask) == 1, "read sector %d has no status", sector);
        CHECK((word >> 60) == 1 && (uint32_t)word == lba && mask == -1ll,
              "read sector %d status %016llx", sector, word);
        ok += (int)((word >> 59) & 1);
        recovered += (int)((word >> 48) & 1);
        kkp_user_data(0x4B4F4B4F50550001ull, lba, beats);
        for (k = 0; k < KKP_BEATS; k++) {
            if (kkp_model_exp_rdata(m, &beat, &last, &known) != 1)
                wrong++;
            else
                wrong += (uint64_t)beat != beats[k] || last != (k == KKP_BEATS - 1) || !known;
        }
        CHECK(((word >> 59) & 1) && wrong == 0, "read sector %d status %016llx, %d beats wrong",
              sector, word, wrong);
    }
    printf("32 read sectors: %d ok, %d recovered from SM2, %d cycles\n", ok, recovered, cycles);

    /* 32 write sectors */
    for (sector = 0; sector < 32; sector++) {
        long long want = (2ll << 60) | (1ll << 59) | ((14ll << 16) + sector);

        CHECK(kkp_model_exp_stat(m, &word, &mask) == 1 && word == want,
              "write sector %d status %016llx", sector, word);
    }
    CHECK(kkp_model_exp_stat(m, &word, &mask) == 0, "status beyond the commands");
    CHECK(kkp_model_exp_servo(m, &word, &mask) == 1 && ((word >> 48) & 0xFFFF) == 417,
          "servo word");

    /* statistics after the drain */
    while (kkp_model_next(m, &kind, &a, &b)) {
        if (kind != KKP_ACT_APB_READ)
            continue;
        if (a == 0x0CC)
            printf("STAT_SNR %08llx\n", b);
        if (a == 0x0C4)
            CHECK(b == ok, "STAT_OK %lld, %d ok", b, ok);
        else if (a == 0x0C8)
            CHECK(b == 32 - ok, "STAT_FAIL %lld", b);
        else if (a == 0x0D4)
            CHECK(b == 32, "histogram bin 1 %lld", b);
        else if (a == 0x0CC)
            CHECK((short)(b & 0xFFFF) < 0 && (short)(b >> 16) <= (short)(b & 0xFFFF),
                  "STAT_SNR %08llx with SNR_THR 0", b);

        else
            CHECK(b == 0, "register %llx %lld", a, b);
    }
    kkp_model_free(m);
    return test_finish("model_customer");
}
