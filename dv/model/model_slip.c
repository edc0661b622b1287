/* ============================================================================
 * model_slip.c : timing slips of the bit-true model per sector
 * ============================================================================ */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kkp_mdl.h"
#include "kkp_mdl_read.h"
#include "kkp_model.h"

#define CMD_SECTORS  32
#define MAX_SECTORS  4096
#define RING         (1 << 16)
#define DRAIN_CYCLES 40000
#define RMS_FIRST    128.0
#define RMS_LAST     2176.0

/* ---------------------------------------------------------------------------
 * Options
 * ------------------------------------------------------------------------- */
typedef struct {
    int      large;
    double   ratio;
    double   offset;
    double   snr;
    double   jitter;
    int      sectors;
    unsigned seed;
    unsigned loop_gain;
    int      decode;
    int      verbose;
} options_t;

static void usage(void)
{
    fprintf(stderr, "usage: model_slip build=large|small ratio=R offset=O snr=DB sectors=N "
                    "[jitter=J] [seed=S] [loop_gain=X] [decode=0] [verbose=1]\n");
    exit(2);
}

static void parse(int argc, char **argv, options_t *opt)
{
    int i;

    memset(opt, 0, sizeof *opt);
    opt->large = 1;
    opt->ratio = 0.9375;
    opt->snr = 24.0;
    opt->jitter = 0.02;
    opt->sectors = 64;
    opt->seed = 1;
    opt->loop_gain = 0x69523;
    opt->decode = 1;
    for (i = 1; i < argc; i++) {
        char *eq = strchr(argv[i], '=');
        const char *val;

        if (!eq)
            usage();
        *eq = 0;
        val = eq + 1;
        if (!strcmp(argv[i], "build"))
            opt->large = !strcmp(val, "large");
        else if (!strcmp(argv[i], "ratio"))
            opt->ratio = atof(val);
        else if (!strcmp(argv[i], "offset"))
            opt->offset = atof(val);
        else if (!strcmp(argv[i], "snr"))
            opt->snr = atof(val);
        else if (!strcmp(argv[i], "jitter"))
            opt->jitter = atof(val);
        else if (!strcmp(argv[i], "sectors"))
            opt->sectors = atoi(val);
        else if (!strcmp(argv[i], "seed"))
            opt->seed = (unsigned)strtoul(val, NULL, 0);
        else if (!strcmp(argv[i], "loop_gain"))
            opt->loop_gain = (unsigned)strtoul(val, NULL, 0);
        else if (!strcmp(argv[i], "decode"))
            opt->decode = atoi(val);
        else if (!strcmp(argv[i], "verbose"))
            opt->verbose = atoi(val);
        else
            usage();
    }
    if (opt->sectors < CMD_SECTORS || opt->sectors > MAX_SECTORS || opt->sectors % CMD_SECTORS)
        usage();
}

static void feed(void *model, const char *line)
{
    if (kkp_model_line(model, line) != 0) {
        fprintf(stderr, "model_slip: line rejected: %s (%s)\n", line, kkp_model_error(model));
        exit(1);
    }
}

/* Read-chain registers of the nominal channel, as the top-level tests set
 * them, with the loop gains of the case. */
static void script(void *model, const options_t *opt)
{
    static const char *setup[] = {
        "reg 0x040=0x2bc",
        "reg 0x044=0x1020",
        "reg 0x048=0x2002",
        "reg 0x04c=0xa028096",
        "reg 0x054=0",
        "reg 0x060=0x300000",
        "reg 0x05c=4",
        NULL
    };
    char line[512];
    int i;

    for (i = 0; setup[i]; i++)
        feed(model, setup[i]);
    snprintf(line, sizeof line, "reg 0x050=0x%x", opt->loop_gain);
    feed(model, line);
    snprintf(line, sizeof line, "channel snr=%.4f jitter=%.6f offset=%.4f%% seed=%u data=%u",
             opt->snr, opt->jitter, 100.0 * opt->offset, opt->seed, opt->seed);
    feed(model, line);
    snprintf(line, sizeof line,
             "zone 14 ratio=%.6f target=gpr3 budget=3 freeze=1 "
             "seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,"
             "-0.0128,-0.0057,-0.0003,-0.0091",
             opt->ratio);
    feed(model, line);
    for (i = 0; i < opt->sectors / CMD_SECTORS; i++) {
        snprintf(line, sizeof line, "read zone=14 count=%d lba=%d", CMD_SECTORS,
                 100000 + i * CMD_SECTORS);
        feed(model, line);
    }
}

/* ---------------------------------------------------------------------------
 * Per-sector results
 * ------------------------------------------------------------------------- */
typedef struct {
    int    slips;
    double sum2;
    int    count;
    long   last_bit;
    int    ok;
} sector_t;

int main(int argc, char **argv)
{
    static double start_pos[RING];
    static double advance[RING];
    static sector_t sec[MAX_SECTORS];
    options_t opt;
    void *model;
    int lanes;
    int kind;
    long long a;
    long long b;
    int commands = 0;
    unsigned int adc[4];
    int gates;
    int frag = -1;
    int known = 0;
    long long idle = 0;
    long long cycle = 0;
    int slipped = 0;
    int failed = 0;
    int failed_slipped = 0;
    double cold_sum2 = 0.0;
    int cold_count = 0;
    double warm_sum2 = 0.0;
    int warm_count = 0;
    int s;

    parse(argc, argv, &opt);
    lanes = opt.large ? 8 : 4;
    model = kkp_model_new(opt.large ? 2 : 1, lanes, opt.large ? 4 : 2);
    if (!model) {
        fprintf(stderr, "model_slip: model did not start\n");
        return 1;
    }
    kkp_model_watch(model, 0);
    rd_sdet_enable = opt.decode;
    script(model, &opt);
    while (kkp_model_next(model, &kind, &a, &b))
        if (kind == KKP_ACT_CMD)
            commands++;
    for (s = 0; s < opt.sectors; s++)
        sec[s].last_bit = -1000;

    /* without the soft detector no status word becomes known */
    while (opt.decode ? known < opt.sectors : idle < 2000) {
        int running = kkp_model_step(model, commands, adc, &gates);
        const rd_bd_t *bd = rd_bd(kkp_model_chain(model));
        long long word;
        long long mask;
        long long beat;
        int last;
        int beat_known;
        int k;

        start_pos[cycle & (RING - 1)] = kkp_model_true_pos(model, 0, 0);
        advance[cycle & (RING - 1)] = kkp_model_true_pos(model, 0, 1) -
                                      start_pos[cycle & (RING - 1)];
        frag += bd->sof;

        /* baud instants of reader 0 against the written bit centres */
        for (k = 0; k < bd->cnt && frag >= 0 && frag < opt.sectors; k++) {
            long long at = bd->instant[k];
            long long adc_cycle = at >= 0 ? at / (64 * lanes) : -1;
            sector_t *t = &sec[frag];
            double pos;
            double error;
            long bit;

            if (adc_cycle < 0 || adc_cycle >= cycle || cycle - adc_cycle >= RING ||
                start_pos[adc_cycle & (RING - 1)] < -1.0e8) {
                t->last_bit = -1000;
                continue;
            }
            pos = start_pos[adc_cycle & (RING - 1)] +
                  (double)(at - adc_cycle * 64 * lanes) / 64.0 * advance[adc_cycle & (RING - 1)];
            bit = (long)floor(pos);
            error = pos - 0.5 - (double)bit;
            if (pos >= 16.0 && t->last_bit >= 16 && bit != t->last_bit + 1) {
                t->slips++;
                if (opt.verbose && t->slips == 1)
                    fprintf(stderr, "sector %d: baud at bit %ld after bit %ld\n", frag, bit,
                            t->last_bit);
            }
            t->last_bit = bit;
            if (pos >= RMS_FIRST && pos < RMS_LAST) {
                t->sum2 += error * error;
                t->count++;
            }
        }

        while (opt.decode && known < opt.sectors && kkp_model_exp_stat(model, &word, &mask))
            sec[known++].ok = (int)((word >> 59) & 1);
        while (kkp_model_exp_rdata(model, &beat, &last, &beat_known))
            ;
        cycle++;
        if (!running && ++idle > DRAIN_CYCLES)
            break;
    }
    if ((opt.decode && known < opt.sectors) || frag + 1 != opt.sectors) {
        fprintf(stderr, "model_slip: %d status words and %d fragments for %d sectors\n", known,
                frag + 1, opt.sectors);
        return 1;
    }

    for (s = 0; s < opt.sectors; s++) {
        int slip = sec[s].slips != 0;

        slipped += slip;
        if (opt.verbose > 1)
            fprintf(stderr, "sector %d: rms %.4f slips %d ok %d\n", s,
                    sec[s].count ? sqrt(sec[s].sum2 / sec[s].count) : -1.0, sec[s].slips, sec[s].ok);
        failed += opt.decode && !sec[s].ok;
        failed_slipped += opt.decode && slip && !sec[s].ok;
        if (sec[s].count < 1900 && !slip) {
            fprintf(stderr, "model_slip: sector %d has %d measured bauds\n", s, sec[s].count);
            return 1;
        }
        if (slip)
            continue;
        if (s % CMD_SECTORS == 0) {
            cold_sum2 += sec[s].sum2;
            cold_count += sec[s].count;
        } else {
            warm_sum2 += sec[s].sum2;
            warm_count += sec[s].count;
        }
    }
    printf("SLIP build=%s ratio=%.4f offset=%+.3f%% snr=%.1f sectors=%d slipped=%d failed=%d "
           "failed_slipped=%d cold_rms=%.4f warm_rms=%.4f\n",
           opt.large ? "large" : "small", opt.ratio, 100.0 * opt.offset, opt.snr, opt.sectors,
           slipped, failed, failed_slipped,
           cold_count ? sqrt(cold_sum2 / cold_count) : -1.0,
           warm_count ? sqrt(warm_sum2 / warm_count) : -1.0);
    kkp_model_free(model);
    return 0;
}
