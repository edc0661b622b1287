/* ============================================================================
 * loss_driver.c : bit-true model run for the loss measurement
 * ============================================================================ */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <stdint.h>

#include "kkp_model.h"
#include "kkp_mdl.h"
#include "kkp_mdl_read.h"

#define READERS      2
#define LANES        8
#define SLOTS        4
#define MAX_SECTORS  256
#define DRAIN_CYCLES 20000
#define REC_WORDS    64
#define BEATS        512

/* ---------------------------------------------------------------------------
 * Options
 * ------------------------------------------------------------------------- */
typedef struct {
    const char *out;
    double      snr;
    double      jitter;
    double      density;
    uint64_t    seed;
    int         count;
    int         budget;
    uint32_t    lba;
    uint32_t    loop_gain;
    int         np_given;
    uint32_t    np[9];
    int         packed;
    int         noise;
    int         acq;
    const char *trace;
} options_t;

static void usage(void)
{
    fprintf(stderr, "usage: loss_driver out=FILE snr=DB seed=S count=N [budget=B] "
                    "[lba=L] [loop_gain=W] [jitter=J] [density=D] [np=e0,...,e8] [packed=1] "
                    "[noise=0] [acq=1] [trace=FILE]\n");
    exit(2);
}

static void parse(int argc, char **argv, options_t *opt)
{
    memset(opt, 0, sizeof(*opt));
    opt->snr = 24.0;
    opt->jitter = 0.02;
    opt->density = 2.0;
    opt->seed = 1;
    opt->count = 32;
    opt->budget = 3;
    opt->lba = 32000;
    opt->loop_gain = 0xF0069944u;
    opt->noise = 1;
    for (int i = 1; i < argc; i++) {
        char *eq = strchr(argv[i], '=');
        if (!eq)
            usage();
        *eq = 0;
        const char *key = argv[i];
        const char *val = eq + 1;
        if (!strcmp(key, "out"))
            opt->out = val;
        else if (!strcmp(key, "snr"))
            opt->snr = atof(val);
        else if (!strcmp(key, "jitter"))
            opt->jitter = atof(val);
        else if (!strcmp(key, "density"))
            opt->density = atof(val);
        else if (!strcmp(key, "seed"))
            opt->seed = strtoull(val, NULL, 0);
        else if (!strcmp(key, "count"))
            opt->count = atoi(val);
        else if (!strcmp(key, "budget"))
            opt->budget = atoi(val);
        else if (!strcmp(key, "lba"))
            opt->lba = (uint32_t)strtoul(val, NULL, 0);
        else if (!strcmp(key, "loop_gain"))
            opt->loop_gain = (uint32_t)strtoul(val, NULL, 0);
        else if (!strcmp(key, "packed"))
            opt->packed = atoi(val);
        else if (!strcmp(key, "noise"))
            opt->noise = atoi(val);
        else if (!strcmp(key, "acq"))
            opt->acq = atoi(val);
        else if (!strcmp(key, "trace"))
            opt->trace = val;
        else if (!strcmp(key, "np")) {
            const char *cursor = val;
            int n = 0;
            while (*cursor && n < 9) {
                char *end;
                opt->np[n++] = (uint32_t)strtoul(cursor, &end, 0);
                cursor = *end == ',' ? end + 1 : end;
                if (end == cursor && *end)
                    usage();
            }
            if (n != 9)
                usage();
            opt->np_given = 1;
        } else
            usage();
    }
    if (!opt->out || opt->count < 1 || opt->count > MAX_SECTORS)
        usage();
}

/* ---------------------------------------------------------------------------
 * Script
 * ------------------------------------------------------------------------- */
static void feed(void *model, const char *line)
{
    if (kkp_model_line(model, line) != 0) {
        fprintf(stderr, "loss_driver: line rejected: %s (%s)\n", line, kkp_model_error(model));
        exit(1);
    }
}

/* Read-chain registers and zone of the nominal channel, as the top-level
 * back-to-back tests set them. LOOP_GAIN is written from the command line,
 * so that both models run the same gains. */
static const char *setup_lines[] = {
    "reg 0x040=0x2bc",
    "reg 0x044=0x1020",
    "reg 0x048=0x2002",
    "reg 0x04c=0xa028096",
    "reg 0x054=0",
    "reg 0x060=0x300000",
    "reg 0x05c=4",
    NULL
};

static const char *zone_seed =
    "seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,"
    "-0.0128,-0.0057,-0.0003,-0.0091";

static void script(void *model, const options_t *opt)
{
    char line[512];

    for (int i = 0; setup_lines[i]; i++)
        feed(model, setup_lines[i]);
    snprintf(line, sizeof(line), "reg 0x050=0x%x", opt->loop_gain);
    feed(model, line);
    if (opt->np_given) {
        for (int i = 0; i < 9; i++) {
            snprintf(line, sizeof(line), "reg 0x068=%d", i);
            feed(model, line);
            snprintf(line, sizeof(line), "reg 0x06c=0x%x", opt->np[i]);
            feed(model, line);
        }
    }
    snprintf(line, sizeof(line),
             "channel density=%.4f snr=%.4f jitter=%.6f seed=%llu data=%llu noise=%s",
             opt->density, opt->snr, opt->jitter, (unsigned long long)opt->seed,
             (unsigned long long)opt->seed, opt->noise ? "on" : "off");
    feed(model, line);
    snprintf(line, sizeof(line), "zone 14 ratio=0.9375 target=gpr3 budget=%d freeze=1 %s",
             opt->budget, zone_seed);
    feed(model, line);
    snprintf(line, sizeof(line), "read zone=14 count=%d lba=%u", opt->count, opt->lba);
    feed(model, line);
}

/* ---------------------------------------------------------------------------
 * Captured sectors
 * ------------------------------------------------------------------------- */
typedef struct {
    int8_t  *smp;      /* reader-interleaved samples of the gate */
    int      nsmp;
    int      cap;
    int8_t  *pk_smp;   /* packed equalized samples of the fragment */
    uint8_t *pk_dec;
    int      npk;
    int      pk_cap;
} capture_t;

static void push_samples(capture_t *c, const unsigned int *adc)
{
    if (c->nsmp + LANES > c->cap) {
        c->cap = c->cap ? 2 * c->cap : 65536;
        c->smp = realloc(c->smp, (size_t)c->cap * READERS);
    }
    for (int lane = 0; lane < LANES; lane++)
        for (int r = 0; r < READERS; r++) {
            int bit = (r * LANES + lane) * 8;
            int v = (adc[bit / 32] >> (bit % 32)) & 0xff;
            c->smp[(size_t)(c->nsmp + lane) * READERS + r] = (int8_t)v;
        }
    c->nsmp += LANES;
}

static uint32_t field(const unsigned int *rec, int *bit, int width)
{
    uint32_t v = 0;
    for (int i = 0; i < width; i++, (*bit)++)
        v |= (uint32_t)((rec[*bit / 32] >> (*bit % 32)) & 1u) << i;
    return v;
}

static void push_packed(capture_t *caps, int *fragment, const unsigned int *rec, int count)
{
    int bit = 0;
    int vld = (int)field(rec, &bit, 1);
    int cnt = (int)field(rec, &bit, 4);
    int smp[LANES], dec[LANES];
    for (int l = 0; l < LANES; l++) {
        int v = (int)field(rec, &bit, 8);
        smp[l] = v >= 128 ? v - 256 : v;
    }
    for (int l = 0; l < LANES; l++)
        dec[l] = (int)field(rec, &bit, 1);
    bit += LANES;
    int sof = (int)field(rec, &bit, 1);
    if (!vld)
        return;
    if (sof)
        (*fragment)++;
    if (*fragment < 0 || *fragment >= count)
        return;
    capture_t *c = &caps[*fragment];
    if (c->npk + LANES > c->pk_cap) {
        c->pk_cap = c->pk_cap ? 2 * c->pk_cap : 65536;
        c->pk_smp = realloc(c->pk_smp, (size_t)c->pk_cap);
        c->pk_dec = realloc(c->pk_dec, (size_t)c->pk_cap);
    }
    for (int l = 0; l < cnt; l++) {
        c->pk_smp[c->npk] = (int8_t)smp[l];
        c->pk_dec[c->npk] = (uint8_t)dec[l];
        c->npk++;
    }
}

/* ---------------------------------------------------------------------------
 * Written frame of a sector
 * ------------------------------------------------------------------------- */
static int frame_bits(const kkp_code_t *code, uint64_t seed, uint32_t lba, uint8_t *out)
{
    uint64_t beats[KKP_BEATS];
    static uint8_t info[KKP_INFO_BITS];
    static uint8_t cw[KKP_CW_BITS];

    kkp_user_data(seed, lba, beats);
    kkp_info_bits(beats, lba, info);
    kkp_code_encode(code, info, cw);
    return kkp_frame(cw, 0, 0, out);
}

/* ---------------------------------------------------------------------------
 * Main
 * ------------------------------------------------------------------------- */
int main(int argc, char **argv)
{
    options_t opt;
    parse(argc, argv, &opt);

    void *model = kkp_model_new(READERS, LANES, SLOTS);
    if (!model) {
        fprintf(stderr, "loss_driver: model did not start\n");
        return 1;
    }
    kkp_model_watch(model, opt.packed ? (1 << KKP_STREAM_PK) : 0);
    script(model, &opt);

    /* Actions */
    int kind;
    long long a, b;
    int commands = 0;
    while (kkp_model_next(model, &kind, &a, &b))
        if (kind == KKP_ACT_CMD)
            commands++;

    /* Cycles */
    capture_t *caps = calloc((size_t)opt.count, sizeof(capture_t));
    long long *status = calloc((size_t)opt.count, sizeof(long long));
    int64_t *beats = calloc((size_t)opt.count * BEATS, sizeof(int64_t));
    int beat_sector = 0;
    int beat_index = 0;
    unsigned int adc[4];
    unsigned int rec[REC_WORDS];
    int gates = 0;
    int prev_gate = 0;
    int gate_fragment = -1;
    int pk_fragment = -1;
    int known = 0;
    int acq_done = 0;
    int trace_fragment = -1;
    FILE *trace = opt.trace ? fopen(opt.trace, "wb") : NULL;
    long long idle = 0;
    int running = 1;

    while (known < opt.count) {
        running = kkp_model_step(model, commands, adc, &gates);
        int gate = gates & KKP_GATE_RD;
        if (gate && !prev_gate)
            gate_fragment++;
        if (gate && gate_fragment >= 0 && gate_fragment < opt.count)
            push_samples(&caps[gate_fragment], adc);
        prev_gate = gate;

        /* Reader-0 baud instants of each fragment, for diagnostics */
        if (trace) {
            const rd_bd_t *bd = rd_bd(kkp_model_chain(model));
            if (bd->sof)
                trace_fragment++;
            for (int lane = 0; lane < bd->cnt; lane++) {
                long long row[3] = { trace_fragment, kkp_model_cycle(model),
                                     (long long)bd->instant[lane] };
                fwrite(row, sizeof(row), 1, trace);
            }
        }

        /* Acquisition estimate of each fragment, for diagnostics */
        if (opt.acq) {
            rd_acq_t acq;
            rd_acq(kkp_model_chain(model), &acq);
            if (acq.done && !acq_done)
                fprintf(stderr, "acq %d first %d last %d s_load %.6f pos %.4f\n",
                        gate_fragment, acq.first, acq.last, (double)acq.s_load / 4194304.0,
                        (double)acq.pos / 4194304.0);
            acq_done = acq.done;
        }

        while (opt.packed && kkp_model_exp_stream(model, KKP_STREAM_PK, rec) == 1)
            push_packed(caps, &pk_fragment, rec, opt.count);

        long long word, mask;
        while (known < opt.count && kkp_model_exp_stat(model, &word, &mask))
            status[known++] = word;
        long long beat;
        int last, beat_known;
        while (kkp_model_exp_rdata(model, &beat, &last, &beat_known)) {
            if (beat_sector < opt.count && beat_index < BEATS)
                beats[(size_t)beat_sector * BEATS + beat_index] = beat;
            beat_index++;
            if (last) {
                beat_sector++;
                beat_index = 0;
            }
        }

        if (!running && ++idle > DRAIN_CYCLES)
            break;
    }
    if (known < opt.count) {
        fprintf(stderr, "loss_driver: %d of %d status words known\n", known, opt.count);
        return 1;
    }
    if (gate_fragment + 1 != opt.count) {
        fprintf(stderr, "loss_driver: %d fragments for %d sectors\n", gate_fragment + 1,
                opt.count);
        return 1;
    }

    /* Output */
    kkp_code_t code;
    char err[256];
    if (kkp_code_load(&code, err, sizeof(err)) != 0) {
        fprintf(stderr, "loss_driver: code table: %s\n", err);
        return 1;
    }
    FILE *f = fopen(opt.out, "wb");
    if (!f) {
        perror(opt.out);
        return 1;
    }
    static uint8_t frame[KKP_FRAG_MAX];
    int32_t header[2] = { opt.count, READERS };
    fwrite(header, sizeof(header), 1, f);
    for (int s = 0; s < opt.count; s++) {
        uint32_t lba = opt.lba + (uint32_t)s;
        int32_t nframe = frame_bits(&code, opt.seed, lba, frame);
        int64_t word = status[s];
        int32_t nsmp = caps[s].nsmp;
        int32_t npk = caps[s].npk;
        fwrite(&word, sizeof(word), 1, f);
        fwrite(&lba, sizeof(lba), 1, f);
        fwrite(&nframe, sizeof(nframe), 1, f);
        fwrite(frame, 1, (size_t)nframe, f);
        fwrite(&nsmp, sizeof(nsmp), 1, f);
        fwrite(caps[s].smp, 1, (size_t)nsmp * READERS, f);
        fwrite(&npk, sizeof(npk), 1, f);
        fwrite(caps[s].pk_smp, 1, (size_t)npk, f);
        fwrite(caps[s].pk_dec, 1, (size_t)npk, f);
        fwrite(&beats[(size_t)s * BEATS], sizeof(int64_t), BEATS, f);
    }
    fclose(f);
    if (trace)
        fclose(trace);
    kkp_model_free(model);
    return 0;
}
