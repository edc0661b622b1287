/* ============================================================================
 * model_cmd.c : script interpreter on the customer's lines
 * ============================================================================ */
#include "kkp_mdl.h"
#include "kkp_model.h"
#include "model_test.h"

/* ---------------------------------------------------------------------------
 * Customer's lines: actions, expected queues and the time line
 * ------------------------------------------------------------------------- */
static void customer(const char *root)
{
    char path[1024];
    void *m = kkp_model_new(2, 8, 4);
    FILE *dump = fopen("cmd_dump.txt", "w");
    long long a;
    long long b;
    long long word;
    long long mask;
    int kind;
    int last;
    int known;
    int data;
    int pcomp;
    int count;
    int drains = 0;
    int peeks = 0;
    int reads = 0;
    int rises[3] = {0, 0, 0};
    int before = 0;
    int hints = 0;
    long long cycles = 0;
    unsigned int adc[4];
    int gates;

    CHECK(m != NULL && dump != NULL, "model or dump");
    if (!m || !dump)
        return;

    snprintf(path, sizeof path, "%s/dv/tests/cases/model_customer.cmd", root);
    CHECK(kkp_model_file(m, path) == 0, "customer's lines rejected: %s", kkp_model_error(m));

    while (kkp_model_next(m, &kind, &a, &b)) {
        if (kind == KKP_ACT_APB_WRITE || kind == KKP_ACT_STAT_SNAP || kind == KKP_ACT_STAT_CLEAR)
            fprintf(dump, "apb %llx %llx\n", a, b);
        else if (kind == KKP_ACT_CMD)
            fprintf(dump, "cmd %llx\n", (unsigned long long)a);
        else if (kind == KKP_ACT_DRAIN)
            drains++;
        else if (kind == KKP_ACT_APB_PEEK)
            peeks++;
        else if (kind == KKP_ACT_APB_READ)
            reads++;
    }
    fclose(dump);
    CHECK(drains == 1 && peeks == 0 && reads == 19, "stats read gave %d drains, %d peeks and %d reads",
          drains, peeks, reads);
    snprintf(path, sizeof path, "cmd cmd_dump.txt");
    run_reference(root, path);

    /* read results wait for the read chain, so nothing is released yet */
    CHECK(kkp_model_exp_stat(m, &word, &mask) == 0, "status before the time line ran");
    CHECK(kkp_model_exp_rdata(m, &word, &last, &known) == 0, "read beat before the time line");

    for (count = 0; kkp_model_wdata(m, &word, &last); count++)
        CHECK(last == (count % 512 == 511), "write beat %d", count);
    CHECK(count == 32 * 512, "%d write beats", count);

    for (count = 0; kkp_model_exp_nrz(m, &data, &pcomp); count++)
        CHECK(data >= 0 && data < 256 && pcomp >= 0 && pcomp < 65536, "NRZ word %d", count);
    CHECK(count == 31 * 4634 + 1900 + 2760, "%d NRZ words", count);

    CHECK(kkp_model_exp_servo(m, &word, &mask) == 0, "servo word before its wedge played");
    CHECK(kkp_model_exp_stream(m, 7, adc) == -1, "unknown stream");
    CHECK(kkp_model_exp_stream(m, KKP_STREAM_SM, adc) == 0, "sync events before any read");

    /* time line: 33 read gates, 33 write gates, one servo gate */
    while (kkp_model_step(m, 3, adc, &gates) && cycles < 2000000) {
        int k;

        cycles++;
        for (k = 0; k < 3; k++)
            rises[k] += ((gates >> k) & 1) && !((before >> k) & 1);
        hints += (gates & KKP_GATE_NRZ) != 0;
        CHECK(!(gates & KKP_GATE_NRZ) || (gates & KKP_GATE_WR), "serializer ready outside gate");
        before = gates;
    }
    CHECK(rises[0] == 33 && rises[1] == 33 && rises[2] == 1, "gates %d %d %d", rises[0],
          rises[1], rises[2]);
    CHECK(hints == 31 * 4634 + 1900 + 2760, "%d serializer words", hints);
    CHECK(kkp_model_exp_servo(m, &word, &mask) == 1 && ((word >> 48) & 0xFFFF) == 417,
          "servo word");

    /* the pipeline drains, then 32 read and 32 write statuses in order */
    for (count = 0; count < 400; count++)
        kkp_model_step(m, 3, adc, &gates);
    for (count = 0; kkp_model_exp_stat(m, &word, &mask); count++) {
        long long lba = (14ll << 16) + count % 32;
        long long kind_lba = ((count < 32 ? 1ll : 2ll) << 60) | lba;

        CHECK((word & ((0xFll << 60) | 0xFFFFFFFFll)) == kind_lba && mask == -1ll,
              "status %d is %016llx", count, word);
        if (count >= 32)
            CHECK(word == (kind_lba | (1ll << 59)), "write status %d is %016llx", count, word);
    }
    CHECK(count == 64, "%d status words", count);
    for (count = 0; kkp_model_exp_rdata(m, &word, &last, &known); count++)
        CHECK(last == (count % 512 == 511) && known, "read beat %d", count);
    CHECK(count == 32 * 512, "%d read beats", count);
    printf("customer's lines: %lld cycles\n", cycles);
    kkp_model_free(m);
}

/* ---------------------------------------------------------------------------
 * Commands held back until the testbench has them accepted
 * ------------------------------------------------------------------------- */
static void hold(void)
{
    void *m = kkp_model_new(1, 4, 2);
    unsigned int adc[1];
    int gates;
    int k;
    int seen = 0;

    kkp_model_line(m, "zone 2 ratio=0.75 target=pr2 budget=1");
    kkp_model_line(m, "read zone=2 count=1");
    for (k = 0; k < 5000; k++) {
        CHECK(kkp_model_step(m, 0, adc, &gates) == 1, "time line ended early");
        seen |= gates;
    }
    CHECK(seen == 0, "gate before the command was accepted");
    for (k = 0; k < 20000 && kkp_model_step(m, 1, adc, &gates); k++)
        seen |= gates;
    CHECK(seen == KKP_GATE_RD && k < 20000, "read gate after acceptance %d", seen);
    kkp_model_free(m);

    /* lines fed while an earlier read plays keep every fragment of both */
    m = kkp_model_new(1, 4, 2);
    kkp_model_line(m, "zone 2 ratio=0.75 target=pr2 budget=1");
    kkp_model_line(m, "read zone=2 count=3 split=1@1000");
    {
        int rises = 0;
        int before = 0;
        int more;

        for (k = 0; k < 200000; k++) {
            if (k == 3000)
                for (more = 0; more < 3; more++)
                    CHECK(kkp_model_line(m, "read zone=2 count=2") == 0, "second read");
            if (!kkp_model_step(m, 100, adc, &gates) && k > 3000)
                break;
            rises += (gates & KKP_GATE_RD) && !(before & KKP_GATE_RD);
            before = gates;
        }
        CHECK(rises == 4 + 3 * 2, "%d read gates for %d fragments", rises, 4 + 3 * 2);
    }
    kkp_model_free(m);
}

/* ---------------------------------------------------------------------------
 * Rejected and illegal lines
 * ------------------------------------------------------------------------- */
static void errors(void)
{
    static const char *rejected[] = {
        "read zone=14 count=32 split=9",
        "read zone=14",
        "read zone=14 count=4 color=red",
        "read zone=64 count=4",
        "zone 64 ratio=0.9",
        "zone 3 target=pr9",
        "servo",
        "stats write",
        "format c:",
        "channel snr=abc",
        "gate drop sector=2",
        "read zone=14 count=600",
    };
    void *m = kkp_model_new(1, 4, 2);
    long long word;
    long long mask;
    int count;
    size_t k;

    for (k = 0; k < sizeof rejected / sizeof rejected[0]; k++) {
        CHECK(kkp_model_line(m, rejected[k]) == -1, "'%s' was taken", rejected[k]);
        CHECK(kkp_model_error(m)[0] != '\0', "'%s' gave no reason", rejected[k]);
    }
    CHECK(kkp_model_line(m, "  # comment") == 0 && kkp_model_line(m, "") == 0, "blank lines");

    /* legal zone, then commands that are encodable but illegal */
    CHECK(kkp_model_line(m, "zone 14 ratio=0.9375 target=gpr3 budget=3") == 0, "zone 14");
    CHECK(kkp_model_line(m, "zone 20 ratio=1.0 target=gpr3 budget=3") == 0, "zone 20");
    CHECK(kkp_model_line(m, "zone 21 ratio=0.9 budget=0") == 0, "zone 21");
    CHECK(kkp_model_line(m, "read zone=14 count=4 split=1@5000") == 0, "split beyond range");
    CHECK(kkp_model_line(m, "read zone=14 count=2 split=2@1000") == 0, "split sector >= count");
    CHECK(kkp_model_line(m, "read zone=15 count=1") == 0, "zone never loaded");
    CHECK(kkp_model_line(m, "write zone=20 count=1") == 0, "ratio 1.0");
    CHECK(kkp_model_line(m, "read zone=21 count=1") == 0, "budget 0");
    CHECK(kkp_model_line(m, "read zone=14 count=0") == 0, "count 0");
    CHECK(kkp_model_line(m, "read zone=14 count=257") == 0, "count 257");
    CHECK(kkp_model_line(m, "read zone=14 count=1 split=0@255") == 0, "split below range");
    CHECK(kkp_model_line(m, "read zone=14 count=1 split=0@4352") == 0, "split at the top");

    for (count = 0; kkp_model_exp_stat(m, &word, &mask); count++) {
        int illegal = (int)((word >> 54) & 1);
        int ok = (int)((word >> 59) & 1);

        if (count < 4 + 2 + 1 + 1 + 1 + 257 + 1)
            CHECK(illegal && !ok, "status %d should be illegal: %016llx", count, word);
        else
            CHECK(!illegal && ok, "status %d should be good: %016llx", count, word);
    }
    /* the last read is legal, so its status waits for the read chain */
    CHECK(count == 4 + 2 + 1 + 1 + 1 + 257 + 1, "%d status words", count);
    kkp_model_free(m);
}

/* ---------------------------------------------------------------------------
 * A zone write that leaves a queued read's entry not valid
 * ------------------------------------------------------------------------- */
static void requeued(void)
{
    void *m = kkp_model_new(1, 4, 2);
    long long word;
    long long mask;
    int last;
    int known;
    int count;

    CHECK(kkp_model_line(m, "zone 15 ratio=0.9375 target=gpr2 budget=2") == 0, "zone 15");
    CHECK(kkp_model_line(m, "read zone=15 count=2 lba=200") == 0, "read of zone 15");
    CHECK(kkp_model_line(m, "zone 15 ratio=0.9375 budget=0 queued=1") == 0, "invalid entry: %s",
          kkp_model_error(m));

    /* the read is illegal at its dispatch, so nothing waits for the chain */
    for (count = 0; kkp_model_exp_stat(m, &word, &mask); count++)
        CHECK(word == ((1ll << 60) | (1ll << (48 + 6)) | (200 + count)) && mask == -1ll,
              "status %d is %016llx", count, word);
    CHECK(count == 2, "%d status words", count);
    for (count = 0; kkp_model_exp_rdata(m, &word, &last, &known); count++)
        CHECK(word == 0 && known && last == (count % 512 == 511), "read beat %d", count);
    CHECK(count == 2 * 512, "%d read beats", count);

    /* only legal commands of the entry can be made illegal */
    CHECK(kkp_model_line(m, "read zone=15 count=1") == 0, "illegal read of zone 15");
    CHECK(kkp_model_line(m, "zone 15 ratio=0.9375 valid=0 queued=1") == -1,
          "an illegal queued read was taken");
    CHECK(kkp_model_line(m, "zone 16 ratio=0.9375 budget=2") == 0, "zone 16");
    CHECK(kkp_model_line(m, "read zone=16 count=1") == 0, "read of zone 16");
    CHECK(kkp_model_line(m, "zone 16 ratio=0.9375 budget=2 queued=2") == -1,
          "a queued command of another entry was taken");
    kkp_model_free(m);
}

/* ---------------------------------------------------------------------------
 * A zone write that leaves a queued write's entry not valid
 * ------------------------------------------------------------------------- */
static void requeued_write(void)
{
    void *m = kkp_model_new(1, 4, 2);
    const long long illegal = 1ll << (48 + 6);
    unsigned int adc[1];
    long long word;
    long long mask;
    int last;
    int data;
    int pcomp;
    int gates;
    int before = 0;
    int rises = 0;
    int count;
    int k;

    CHECK(kkp_model_line(m, "zone 14 ratio=0.9375 budget=2") == 0, "zone 14");
    CHECK(kkp_model_line(m, "zone 16 ratio=0.9375 budget=2") == 0, "zone 16");
    CHECK(kkp_model_line(m, "write zone=14 count=1 lba=300") == 0, "write of zone 14");
    CHECK(kkp_model_line(m, "write zone=16 count=2 split=1@1000 lba=400") == 0,
          "write of zone 16");
    CHECK(kkp_model_line(m, "zone 16 ratio=0.9375 budget=0 queued=1") == 0, "invalid entry: %s",
          kkp_model_error(m));

    /* the legal write keeps its result, the queued one is illegal */
    for (count = 0; kkp_model_exp_stat(m, &word, &mask); count++) {
        long long expected = count == 0 ? (2ll << 60) | (1ll << 59) | 300
                                        : (2ll << 60) | illegal | (399 + count);

        CHECK(word == expected && mask == -1ll, "write status %d is %016llx", count, word);
    }
    CHECK(count == 3, "%d status words", count);

    /* its data is still taken, and only the legal write drives NRZ */
    for (count = 0; kkp_model_wdata(m, &word, &last); count++)
        CHECK(last == (count % 512 == 511), "write beat %d", count);
    CHECK(count == 3 * 512, "%d write beats", count);
    for (count = 0; kkp_model_exp_nrz(m, &data, &pcomp); count++)
        ;
    CHECK(count == 4634, "%d NRZ words", count);

    /* and it takes its three fragments */
    for (k = 0; k < 400000 && kkp_model_step(m, 2, adc, &gates); k++) {
        rises += (gates & KKP_GATE_WR) && !(before & KKP_GATE_WR);
        before = gates;
    }
    CHECK(rises == 4, "%d write gates", rises);
    kkp_model_free(m);
}

/* ---------------------------------------------------------------------------
 * First gate a set number of steps after the command is counted
 * ------------------------------------------------------------------------- */
static void take(void)
{
    static const int builds[2][3] = {{1, 4, 2}, {2, 8, 4}};
    static const char *ratios[3] = {"0.5", "0.9375", "0.99"};
    static const char *offsets[3] = {"-0.5%", "0", "0.5%"};
    static const int takes[5] = {1, 4, 24, 26, 40};
    unsigned int adc[4];
    char line[160];
    void *m;
    int b;
    int r;
    int o;
    int t;
    int k;

    for (b = 0; b < 2; b++)
        for (r = 0; r < 3; r++)
            for (o = 0; o < 3; o++)
                for (t = 0; t < 5; t++) {
                    int kind = (r + o + t) % 2 ? KKP_GATE_WR : KKP_GATE_RD;
                    int gates = 0;

                    m = kkp_model_new(builds[b][0], builds[b][1], builds[b][2]);
                    snprintf(line, sizeof line, "channel offset=%s seed=%d", offsets[o], 7 + t);
                    kkp_model_line(m, line);
                    snprintf(line, sizeof line, "zone 2 ratio=%s target=pr2 budget=1", ratios[r]);
                    kkp_model_line(m, line);
                    snprintf(line, sizeof line, "%s zone=2 count=1 take=%d",
                             kind == KKP_GATE_RD ? "read" : "write", takes[t]);
                    CHECK(kkp_model_line(m, line) == 0, "'%s' rejected", line);
                    for (k = 0; k < 40; k++)
                        kkp_model_step(m, 0, adc, &gates);
                    for (k = 0; k < 100 && !(gates & kind); k++)
                        kkp_model_step(m, 1, adc, &gates);
                    CHECK(k == takes[t], "%s at build %d, ratio %s, offset %s: gate in step %d",
                          line, b, ratios[r], offsets[o], k);
                    kkp_model_free(m);
                }

    m = kkp_model_new(1, 4, 2);
    kkp_model_line(m, "zone 2 ratio=0.75 target=pr2 budget=1");
    CHECK(kkp_model_line(m, "read zone=2 count=1 take=0") != 0, "take=0 taken");
    CHECK(kkp_model_line(m, "read zone=2 count=1 take=4097") != 0, "take=4097 taken");
    kkp_model_free(m);
}

int main(int argc, char **argv)
{
    const char *root = argc > 1 ? argv[1] : ".";

    customer(root);
    hold();
    errors();
    requeued();
    requeued_write();
    take();
    return test_finish("model_cmd");
}
