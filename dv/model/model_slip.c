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

#define MAX_SECTORS  4096
#define RING         (1 << 16)
#define DRAIN_CYCLES 40000
/* Acquisition error over the 512 bits after the preamble, as the acquisition
 * tests take it, and tracking error over the rest of the sector */
#define ACQ_FIRST    128.0
#define ACQ_LAST     640.0
#define ACQ_BAUDS    500
#define TRACK_BAUDS  30000
#define SHIFT_BIT    20000.0
/* Load error of a cold start, from a line through the bauds that the loop
 * has not yet moved, given at the preamble's centre and end */
#define LOAD_FIRST   8.0
#define LOAD_LAST_INDEX 128
#define LOAD_MIN     48
#define PRE_CENTRE   64.0
#define PRE_END      128.0
/* Detector gain: Mueller-Muller terms of the decision stream against the
 * true timing error of the same baud, over tracked bauds near lock */
#define MAX_BAUDS    40000
#define MM_FIRST     200
#define MM_NEAR      0.15
#define FLAG_ILLEGAL 54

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
    int      count;
    unsigned seed;
    unsigned loop_gain;
    int      decode;
    int      shift;
    int      fundamental;
    int      detector;
    int      verbose;
    long     step;
} options_t;

static void usage(void)
{
    fprintf(stderr, "usage: model_slip build=large|small ratio=R offset=O snr=DB sectors=N "
                    "[count=N] [jitter=J] [seed=S] [loop_gain=X] [decode=0] [shift=SECTOR] "
                    "[preamble=pattern|fundamental] [detector=1] [verbose=1]\n");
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
    opt->count = 32;
    opt->seed = 1;
    opt->loop_gain = 0x69523;
    opt->decode = 1;
    opt->shift = -1;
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
        else if (!strcmp(argv[i], "count"))
            opt->count = atoi(val);
        else if (!strcmp(argv[i], "seed"))
            opt->seed = (unsigned)strtoul(val, NULL, 0);
        else if (!strcmp(argv[i], "loop_gain"))
            opt->loop_gain = (unsigned)strtoul(val, NULL, 0);
        else if (!strcmp(argv[i], "decode"))
            opt->decode = atoi(val);
        else if (!strcmp(argv[i], "shift"))
            opt->shift = atoi(val);
        else if (!strcmp(argv[i], "preamble") &&
                 (!strcmp(val, "pattern") || !strcmp(val, "fundamental")))
            opt->fundamental = !strcmp(val, "fundamental");
        else if (!strcmp(argv[i], "detector"))
            opt->detector = atoi(val);
        else if (!strcmp(argv[i], "verbose"))
            opt->verbose = atoi(val);
        else
            usage();
    }
    if (opt->count < 1 || opt->count > 256 || opt->sectors < opt->count ||
        opt->sectors > MAX_SECTORS || opt->sectors % opt->count)
        usage();

    /* The lowest legal step lies 15 LSB above 2^22 / 0.99, so a zone written
     * as ratio=0.99 is invalid and its read illegal. The top ratio is run at
     * that step instead. */
    if (opt->ratio < 0.5 || opt->ratio > 0.99)
        usage();
    opt->step = (long)floor(4194304.0 / opt->ratio + 0.5);
    if (opt->step < KKP_STEP_MIN)
        opt->step = KKP_STEP_MIN;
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
    snprintf(line, sizeof line,
             "channel media=perp snr=%.4f jitter=%.6f offset=%.4f%% seed=%u data=%u preamble=%s",
             opt->snr, opt->jitter, 100.0 * opt->offset, opt->seed, opt->seed,
             opt->fundamental ? "fundamental" : "pattern");
    feed(model, line);
    snprintf(line, sizeof line,
             "zone 14 step=%ld target=gpr3 budget=3 freeze=1 "
             "seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,"
             "-0.0128,-0.0057,-0.0003,-0.0091",
             opt->step);
    feed(model, line);
    for (i = 0; i < opt->sectors / opt->count; i++) {
        snprintf(line, sizeof line, "read zone=14 count=%d lba=%d", opt->count,
                 100000 + i * opt->count);
        feed(model, line);
    }
}

/* ---------------------------------------------------------------------------
 * Per-sector results
 * ------------------------------------------------------------------------- */
typedef struct {
    int    slips;
    double acq_sum2;
    int    acq_count;
    double track_sum2;
    int    track_count;
    long   last_bit;
    int    ok;
    int    bauds;
    double last_error;
    double fit[5];
} sector_t;

/* Line through the load's bauds: count, sum x, sum x^2, sum e, sum x e */
static void fit_add(sector_t *t, double x, double error)
{
    if (t->fit[0] > 0.0) {
        while (error - t->last_error > 0.5)
            error -= 1.0;
        while (error - t->last_error < -0.5)
            error += 1.0;
    }
    t->last_error = error;
    t->fit[0] += 1.0;
    t->fit[1] += x;
    t->fit[2] += x * x;
    t->fit[3] += error;
    t->fit[4] += x * error;
}

typedef struct {
    int    sectors;
    double centre[2];
    double end[2];
    double slope[2];
    double cross;
} load_t;

/* Regression of the detector's term on the error of the same baud: count,
 * sum e, sum e^2, sum z, sum e z, sum z^2 */
typedef struct {
    float  tau[2][MAX_BAUDS];
    int    dec[MAX_BAUDS];
    int    yg[MAX_BAUDS][3];
    int    era[MAX_BAUDS];
    int    count;
    double sum[6];
} detector_t;

static void detector_fragment(detector_t *d, int parity)
{
    int m;

    for (m = MM_FIRST; m < d->count; m++) {
        double tau = d->tau[parity][m];
        double z = 0.0;
        int j;

        if (d->era[m] || d->era[m - 1] || !(fabs(tau) < MM_NEAR))
            continue;
        for (j = 0; j < 3; j++)
            z += (2 * d->dec[m - 1 - j] - 1) * d->yg[m][j] -
                 (2 * d->dec[m - j] - 1) * d->yg[m - 1][j];
        d->sum[0] += 1.0;
        d->sum[1] += tau;
        d->sum[2] += tau * tau;
        d->sum[3] += z;
        d->sum[4] += tau * z;
        d->sum[5] += z * z;
    }
}

static void load_add(load_t *l, const sector_t *t)
{
    double det = t->fit[0] * t->fit[2] - t->fit[1] * t->fit[1];
    double slope;
    double mean;
    double centre;
    double end;

    if (t->fit[0] < LOAD_MIN || det <= 0.0)
        return;
    slope = (t->fit[0] * t->fit[4] - t->fit[1] * t->fit[3]) / det;
    mean = t->fit[3] / t->fit[0];
    centre = mean + slope * (PRE_CENTRE - t->fit[1] / t->fit[0]);
    end = mean + slope * (PRE_END - t->fit[1] / t->fit[0]);
    l->sectors++;
    l->centre[0] += centre;
    l->centre[1] += centre * centre;
    l->end[0] += end;
    l->end[1] += end * end;
    l->slope[0] += slope;
    l->slope[1] += slope * slope;
    l->cross += end * slope;
}

typedef struct {
    double sum2;
    long   count;
    int    sectors;
    double worst;
} rms_t;

static void rms_add(rms_t *r, double sum2, long count)
{
    r->sum2 += sum2;
    r->count += count;
    r->sectors++;
    if (count && sqrt(sum2 / count) > r->worst)
        r->worst = sqrt(sum2 / count);
}

static double rms_of(const rms_t *r)
{
    return r->count ? sqrt(r->sum2 / r->count) : -1.0;
}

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
    rms_t cold;
    rms_t warm;
    rms_t track;
    load_t load;
    static detector_t det;
    int ld_frag = -1;
    int s;

    parse(argc, argv, &opt);
    memset(&cold, 0, sizeof cold);
    memset(&warm, 0, sizeof warm);
    memset(&track, 0, sizeof track);
    memset(&load, 0, sizeof load);
    memset(&det, 0, sizeof det);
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
        if (opt.detector && bd->sof && frag >= 0)
            for (k = 0; k < MAX_BAUDS; k++)
                det.tau[frag & 1][k] = NAN;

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
            /* self-check of the detector: one sector mapped one bit late */
            if (frag == opt.shift && pos >= SHIFT_BIT)
                pos += 1.0;
            bit = (long)floor(pos);
            error = pos - 0.5 - (double)bit;
            if (pos >= 16.0 && t->last_bit >= 16 && bit != t->last_bit + 1) {
                t->slips++;
                if (opt.verbose && t->slips == 1)
                    fprintf(stderr, "sector %d: baud at bit %ld after bit %ld\n", frag, bit,
                            t->last_bit);
            }
            t->last_bit = bit;
            if (opt.detector && t->bauds < MAX_BAUDS)
                det.tau[frag & 1][t->bauds] = (float)error;
            if (t->bauds++ < LOAD_LAST_INDEX && pos >= LOAD_FIRST)
                fit_add(t, pos, error);
            if (pos >= ACQ_FIRST && pos < ACQ_LAST) {
                t->acq_sum2 += error * error;
                t->acq_count++;
            } else if (pos >= ACQ_LAST) {
                t->track_sum2 += error * error;
                t->track_count++;
            }
        }

        if (opt.detector) {
            const rd_ld_t *ld = rd_ld(kkp_model_chain(model));

            if (ld->sof) {
                ld_frag++;
                det.count = 0;
            }
            for (k = 0; k < ld->cnt && det.count < MAX_BAUDS; k++, det.count++) {
                det.dec[det.count] = ld->dec[k];
                det.era[det.count] = ld->era[k];
                det.yg[det.count][0] = ld->yg[k][0];
                det.yg[det.count][1] = ld->yg[k][1];
                det.yg[det.count][2] = ld->yg[k][2];
            }
            if (ld->eof && ld_frag >= 0)
                detector_fragment(&det, ld_frag & 1);
        }

        while (known < opt.sectors && kkp_model_exp_stat(model, &word, &mask)) {
            if ((word >> FLAG_ILLEGAL) & 1) {
                fprintf(stderr, "model_slip: sector %d reported illegal\n", known);
                return 1;
            }
            sec[known++].ok = (int)((word >> 59) & 1);
        }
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
            fprintf(stderr, "sector %d: acquisition rms %.4f tracking rms %.4f slips %d ok %d\n", s,
                    sec[s].acq_count ? sqrt(sec[s].acq_sum2 / sec[s].acq_count) : -1.0,
                    sec[s].track_count ? sqrt(sec[s].track_sum2 / sec[s].track_count) : -1.0,
                    sec[s].slips, sec[s].ok);
        failed += opt.decode && !sec[s].ok;
        failed_slipped += opt.decode && slip && !sec[s].ok;
        if (slip)
            continue;
        if (sec[s].acq_count < ACQ_BAUDS || sec[s].track_count < TRACK_BAUDS) {
            fprintf(stderr, "model_slip: sector %d has %d and %d measured bauds\n", s,
                    sec[s].acq_count, sec[s].track_count);
            return 1;
        }
        rms_add(s % opt.count == 0 ? &cold : &warm, sec[s].acq_sum2, sec[s].acq_count);
        if (s % opt.count == 0)
            load_add(&load, &sec[s]);
        rms_add(&track, sec[s].track_sum2, sec[s].track_count);
    }
    printf("SLIP build=%s ratio=%.6f offset=%+.3f%% snr=%.1f sectors=%d slipped=%d failed=%d "
           "failed_slipped=%d cold_rms=%.6f cold_worst=%.4f cold_sectors=%d cold_bauds=%ld "
           "warm_rms=%.6f warm_worst=%.4f warm_bauds=%ld track_rms=%.6f track_bauds=%ld "
           "load_sectors=%d load_centre=%.6f load_centre2=%.8f load_end=%.6f load_end2=%.8f "
           "load_slope=%.8f load_slope2=%.10f load_cross=%.10f\n",
           opt.large ? "large" : "small", 4194304.0 / (double)opt.step, 100.0 * opt.offset,
           opt.snr, opt.sectors, slipped, failed, failed_slipped, rms_of(&cold), cold.worst,
           cold.sectors, cold.count, rms_of(&warm), warm.worst, warm.count, rms_of(&track),
           track.count, load.sectors, load.centre[0], load.centre[1], load.end[0], load.end[1],
           load.slope[0], load.slope[1], load.cross);
    if (opt.detector) {
        double *v = det.sum;
        double var_tau = v[0] * v[2] - v[1] * v[1];
        double slope = var_tau > 0.0 ? (v[0] * v[4] - v[1] * v[3]) / var_tau : 0.0;
        double mean = v[0] > 0.0 ? v[3] / v[0] : 0.0;
        double spread = v[0] > 0.0 ? v[5] / v[0] - mean * mean : 0.0;

        printf("DETECTOR terms=%.0f gain=%.3f mean=%.4f sigma=%.3f\n", v[0], slope, mean,
               sqrt(spread > 0.0 ? spread : 0.0));
    }
    kkp_model_free(model);
    return 0;
}
