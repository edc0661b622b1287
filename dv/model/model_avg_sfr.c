/* ============================================================================
 * model_avg_sfr.c : sector failure rate of averaged retries
 * ============================================================================ */
#define _DEFAULT_SOURCE
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/mman.h>
#include <sys/wait.h>
#include <unistd.h>

#include "kkp_mdl.h"
#include "kkp_model.h"

#define READS_MAX  8
#define MAX_CYCLES 400000
#define SNRS_MAX   8


/* Read-chain settings of the nominal channel, as the loss measurement sets
 * them, with the release's loop gains */
static const char *setup_lines[] = {
    "reg 0x040=0x2bc",
    "reg 0x044=0x1020",
    "reg 0x048=0x2002",
    "reg 0x04c=0xa028096",
    "reg 0x050=0xf0069944",
    "reg 0x054=0",
    "reg 0x060=0x300000",
    "reg 0x05c=4",
    NULL,
};

static void feed(void *m, const char *line)
{
    if (kkp_model_line(m, line) != 0) {
        fprintf(stderr, "model_avg_sfr: '%s' rejected: %s\n", line, kkp_model_error(m));
        exit(1);
    }
}

static void die(void *m, const char *what, long long sector)
{
    fprintf(stderr, "model_avg_sfr: %s of sector %lld: %s\n", what, sector, kkp_model_error(m));
    exit(1);
}

/* ---------------------------------------------------------------------------
 * One sector
 * ------------------------------------------------------------------------- */
/* Reads one LBA up to reads times, each kept and combined with the store, and
 * stops at the first read that converges. Returns that read's number (1 to
 * reads), or 0 when none did, with bit 8 + k set when read k lost sync. */
static int sector_trial(double snr, uint64_t seed, int budget, int reads, long long lba)
{
    void *m = kkp_model_new(2, 8, 4);
    char line[512];
    unsigned int adc[4];
    int gates;
    int kind;
    int commands = 0;
    int result = 0;
    int read;
    long long a;
    long long b;

    if (!m) {
        fprintf(stderr, "model_avg_sfr: model did not start\n");
        exit(1);
    }
    kkp_model_watch(m, 0);
    for (read = 0; setup_lines[read]; read++)
        feed(m, setup_lines[read]);
    snprintf(line, sizeof line, "channel density=2.0 snr=%.3f jitter=2%% seed=%llu", snr,
             (unsigned long long)seed);
    feed(m, line);
    snprintf(line, sizeof line,
             "zone 14 ratio=0.9375 target=gpr3 budget=%d freeze=1 seed0=-0.0532,0.1156,"
             "-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091",
             budget);
    feed(m, line);

    for (read = 1; read <= reads; read++) {
        long long sector = read - 1;
        long long word = 0;
        long long mask;
        long long beat;
        long long id;
        int cycles = 0;
        int started = 0;
        int passes = 0;
        int last;
        int known;
        int tuser;
        int used;
        int combined;
        int shift;
        int ok;
        int k;

        snprintf(line, sizeof line, "read zone=14 count=1 lba=%lld keep avg", lba);
        feed(m, line);
        while (kkp_model_next(m, &kind, &a, &b))
            if (kind == KKP_ACT_CMD && ((unsigned long long)a >> 60) != 0)
                commands++;

        /* one sector at a time, so the staging region is always free */
        while (cycles++ < MAX_CYCLES) {
            kkp_model_step(m, commands, adc, &gates);
            /* a sector that lost sync has no pass to start */
            if (!started && kkp_model_avg_sector(m, sector, &used, &combined, &shift) == 1)
                started = 1;
            if (!started && (k = kkp_model_avg_start(m, sector)) != 0) {
                if (k < 0)
                    die(m, "start", sector);
                started = 1;
            }
            if (kkp_model_exp_read_info(m, &id, &k, &passes) == 1)
                break;
        }
        if (cycles >= MAX_CYCLES) {
            fprintf(stderr, "model_avg_sfr: sector %lld never ended\n", sector);
            exit(1);
        }
        if (kkp_model_avg_kept(m, sector, 1) != 1)
            die(m, "kept", sector);
        if (kkp_model_exp_choose(m, passes, 0) != 1)
            die(m, "final", sector);
        if (kkp_model_avg_result(m, sector, passes, &word, &k) != 1)
            die(m, "result", sector);
        ok = (int)((word >> 59) & 1);
        if (!ok && !((word >> (48 + KKP_F_SYNCFAIL)) & 1) && kkp_model_avg_sweep(m, lba) < 1)
            die(m, "sweep", sector);
        if (kkp_model_exp_tuser(m, &tuser) != 1)
            die(m, "tuser", sector);
        kkp_model_exp_stat(m, &word, &mask);
        for (k = 0; k < KKP_BEATS; k++)
            kkp_model_exp_rdata(m, &beat, &last, &known);
        if ((word >> (48 + KKP_F_SYNCFAIL)) & 1)
            result |= 1 << (8 + read);
        if (ok) {
            result |= read;
            break;
        }
    }
    kkp_model_free(m);
    return result;
}

/* ---------------------------------------------------------------------------
 * Table
 * ------------------------------------------------------------------------- */
int main(int argc, char **argv)
{
    static const int shown[4] = {1, 2, 4, 8};
    double snr[SNRS_MAX];
    int snrs = 0;
    int trials = 64;
    int jobs = 4;
    int budget = 3;
    uint64_t seed = 9001;
    int *out;
    int total;
    int job;
    int k;
    int s;

    for (k = 1; k < argc; k++) {
        if (strncmp(argv[k], "snr=", 4) == 0 && snrs < SNRS_MAX)
            snr[snrs++] = atof(argv[k] + 4);
        else if (strncmp(argv[k], "trials=", 7) == 0)
            trials = atoi(argv[k] + 7);
        else if (strncmp(argv[k], "jobs=", 5) == 0)
            jobs = atoi(argv[k] + 5);
        else if (strncmp(argv[k], "seed=", 5) == 0)
            seed = strtoull(argv[k] + 5, NULL, 0);
        else if (strncmp(argv[k], "budget=", 7) == 0)
            budget = atoi(argv[k] + 7);
        else {
            fprintf(stderr, "usage: model_avg_sfr snr=DB [snr=DB ...] [trials=N] [jobs=J] "
                            "[seed=S] [budget=B]\n");
            return 2;
        }
    }
    if (snrs == 0 || trials < 1 || jobs < 1)
        return 2;

    /* workers share one result array, each taking every jobs-th sector */
    total = snrs * trials;
    out = (int *)mmap(NULL, (size_t)total * sizeof *out, PROT_READ | PROT_WRITE,
                      MAP_SHARED | MAP_ANONYMOUS, -1, 0);
    if (out == MAP_FAILED)
        return 1;
    memset(out, 0xFF, (size_t)total * sizeof *out);
    for (job = 0; job < jobs; job++) {
        pid_t pid = fork();

        if (pid < 0)
            return 1;
        if (pid == 0) {
            for (k = job; k < total; k += jobs)
                out[k] = sector_trial(snr[k / trials], seed + (uint64_t)k, budget, READS_MAX,
                                      100000 + k);
            _exit(0);
        }
    }
    for (job = 0; job < jobs; job++) {
        int status;

        if (wait(&status) < 0 || !WIFEXITED(status) || WEXITSTATUS(status) != 0) {
            fprintf(stderr, "model_avg_sfr: a worker failed\n");
            return 1;
        }
    }

    printf("Sector failure rate of averaged reads, density 2.0, jitter 2%%, budget %d, "
           "4 local iterations, seed %llu\n\n",
           budget, (unsigned long long)seed);
    printf("%8s %6s %8s %8s %10s %12s\n", "SNR dB", "reads", "sectors", "failed", "rate",
           "last unsynced");
    for (s = 0; s < snrs; s++) {
        for (k = 0; k < 4; k++) {
            int reads = shown[k];
            int failed = 0;
            int sync = 0;
            int t;

            for (t = 0; t < trials; t++) {
                int r = out[s * trials + t];
                int first = r & 0xFF;

                if (r < 0) {
                    fprintf(stderr, "model_avg_sfr: sector %d has no result\n", t);
                    return 1;
                }
                if (first == 0 || first > reads) {
                    failed++;
                    sync += (r >> (8 + reads)) & 1;
                }
            }
            printf("%8.2f %6d %8d %8d %10.4f %12d\n", snr[s], reads, trials, failed,
                   (double)failed / trials, sync);
        }
    }
    return 0;
}
