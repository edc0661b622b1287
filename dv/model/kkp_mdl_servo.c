/* ============================================================================
 * kkp_mdl_servo.c : servo wedge channel and demodulator prediction
 * ============================================================================ */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kkp_mdl_servo.h"

/* ---------------------------------------------------------------------------
 * Wedge format
 * ------------------------------------------------------------------------- */
#define SV_LEAD        32
#define SV_PRE_SYMBOLS 36
#define SV_SAM_SYMBOLS 16
#define SV_SYMBOL      8
#define SV_MARK_LAST   (SV_LEAD + SV_SYMBOL * (SV_PRE_SYMBOLS + SV_SAM_SYMBOLS) - 1)
#define SV_BURSTS      4
#define SV_PEAK_SPAN   8
#define SV_RRO_PAD     16
#define SV_RRO_SYMBOLS 8

/* Samples recorded after the last sample the demodulator may read, so that
 * pulse tails reach it, and cycles the gate stays up behind them */
#define SV_TAIL        48
#define SV_GATE_TAIL   2

#define SV_MAX_PARTS   8
#define SV_MAX_WINDOWS 64

/* Burst stripes, centred on these radial positions plus multiples of two */
static const double sv_stripe[SV_BURSTS] = {0.5, -0.5, 0.0, 1.0};

/* ---------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */
typedef struct {
    int          index;
    kkp_sv_cmd_t cmd;
    int          served;
} sv_entry_t;

typedef struct {
    double       weight;
    int          count;
    kkp_trans_t *trans;
    int          first[2];
    double       level[2];
} sv_part_t;

typedef struct {
    double start;
    double end;
    int    used;
} sv_window_t;

struct kkp_sv {
    int             readers;
    int             lanes;
    kkp_sv_regs_t   regs;
    int             entries;
    sv_entry_t     *entry;
    int             next;

    sv_window_t     window[SV_MAX_WINDOWS];
    int             windows;

    /* wedge being played, in wedge samples from sample 0 */
    int             playing;
    sv_entry_t     *cur;
    kkp_sv_fmt_t    fmt;
    kkp_chan_cfg_t  cfg;          /* channel with lengths in samples        */
    double          amp;
    double          asym;
    double          speed;        /* recorded samples per ADC sample        */
    double          phase;        /* recorded position of sample 0          */
    double          skew;         /* reader 1, samples                      */
    long long       sample0;      /* lane 0 of the cycle being stepped      */
    long long       gate_on;
    long long       gate_off;
    long long       play_end;
    long long       gate_cycle;
    int             needed;
    int             parts;
    sv_part_t       part[SV_MAX_PARTS];
    kkp_rng_t       rng;
    int            *captured;
    int             captures;
    int             capacity;
};

/* ---------------------------------------------------------------------------
 * Register fields
 * ------------------------------------------------------------------------- */
void kkp_sv_fields(const kkp_sv_regs_t *regs, kkp_sv_fmt_t *fmt)
{
    static const int period[4] = {8, 16, 32, 32};
    static const int step[4] = {4, 2, 1, 1};
    int select = (int)((regs->fmt >> 8) & 3u);

    fmt->pattern = (int)(regs->sam & 0xFFFFu);
    fmt->threshold = (int)(regs->sam >> 16);
    fmt->start = (int)(regs->win & 0xFFFu);
    fmt->end = (int)((regs->win >> 16) & 0xFFFu);
    fmt->gray_bits = (int)(regs->fmt & 0x1Fu);
    if (fmt->gray_bits > 16)
        fmt->gray_bits = 16;
    fmt->period = period[select];
    fmt->step = step[select];
    fmt->conf_thr = (int)((regs->fmt >> 16) & 0xFFu);
    fmt->gain = (int)(regs->fmt >> 24);
    fmt->offset = (int)(regs->burst & 0xFFFu);
    fmt->length = (int)((regs->burst >> 12) & 0xFFu);
    fmt->spacing = (int)((regs->burst >> 20) & 0x1FFu);
    fmt->rro_enable = (int)(regs->rro & 1u);
    fmt->rro_bits = (int)((regs->rro >> 8) & 0x1Fu);
    if (fmt->rro_bits == 0)
        fmt->rro_bits = 1;
    if (fmt->rro_bits > 16)
        fmt->rro_bits = 16;
    fmt->rro_threshold = (int)(regs->rro >> 16);
    fmt->rro_start = (int)(regs->rwin & 0xFFFu);
    fmt->rro_end = (int)((regs->rwin >> 16) & 0xFFFu);
    fmt->rro_pattern = (int)(regs->rmark & 0xFFu);
}

int kkp_sv_sign_extend(int v, int bits)
{
    v &= (1 << bits) - 1;
    return (v >> (bits - 1)) & 1 ? v - (1 << bits) : v;
}

/* The last sample of a peak window opened at WE, then the bursts behind a
 * mark found there, then an RRO field behind an RRO peak window opened at RE */
int kkp_sv_samples_needed(const kkp_sv_fmt_t *fmt)
{
    int mark = fmt->end + SV_PEAK_SPAN - 1;
    int bursts = mark + fmt->offset + (SV_BURSTS - 1) * fmt->spacing + fmt->length;
    int last = mark > bursts ? mark : bursts;

    if (fmt->rro_enable) {
        int field = mark + fmt->rro_end + SV_PEAK_SPAN - 1 + 32 * (fmt->rro_bits + 1);

        if (field > last)
            last = field;
    }
    return last + 1;
}

/* ---------------------------------------------------------------------------
 * Life and commands
 * ------------------------------------------------------------------------- */
kkp_sv_t *kkp_sv_new(int readers, int lanes)
{
    kkp_sv_t *sv = (kkp_sv_t *)calloc(1, sizeof *sv);

    if (!sv)
        return NULL;
    sv->readers = readers;
    sv->lanes = lanes;
    sv->regs.sam = KKP_SV_SAM_RESET;
    sv->regs.win = KKP_SV_WIN_RESET;
    sv->regs.fmt = KKP_SV_FMT_RESET;
    sv->regs.burst = KKP_SV_BURST_RESET;
    sv->regs.rro = KKP_SV_RRO_RESET;
    sv->regs.rwin = KKP_SV_RWIN_RESET;
    sv->regs.rmark = KKP_SV_RMARK_RESET;
    return sv;
}

static void parts_clear(kkp_sv_t *sv)
{
    int k;

    for (k = 0; k < sv->parts; k++)
        free(sv->part[k].trans);
    memset(sv->part, 0, sizeof sv->part);
    sv->parts = 0;
}

void kkp_sv_free(kkp_sv_t *sv)
{
    if (!sv)
        return;
    parts_clear(sv);
    free(sv->entry);
    free(sv->captured);
    free(sv);
}

int kkp_sv_reg(kkp_sv_t *sv, uint32_t address, uint32_t value)
{
    switch (address) {
    case KKP_REG_SV_SAM:   sv->regs.sam = value;   return 1;
    case KKP_REG_SV_WIN:   sv->regs.win = value;   return 1;
    case KKP_REG_SV_FMT:   sv->regs.fmt = value;   return 1;
    case KKP_REG_SV_BURST: sv->regs.burst = value; return 1;
    case KKP_REG_SV_RRO:   sv->regs.rro = value;   return 1;
    case KKP_REG_SV_RWIN:  sv->regs.rwin = value;  return 1;
    case KKP_REG_SV_RMARK: sv->regs.rmark = value; return 1;
    default:                                       return 0;
    }
}

int kkp_sv_add(kkp_sv_t *sv, int index, kkp_sv_cmd_t *cmd)
{
    kkp_sv_fmt_t fmt;

    kkp_sv_fields(&sv->regs, &fmt);
    if ((cmd->recorded & KKP_SV_REC_FIELDS) &&
        (kkp_sv_sign_extend(cmd->rro_read, fmt.rro_bits) != cmd->rro_read ||
         kkp_sv_sign_extend(cmd->rro_write, fmt.rro_bits) != cmd->rro_write))
        return -1;
    sv->entry = (sv_entry_t *)realloc(sv->entry, (size_t)(sv->entries + 1) * sizeof *sv->entry);
    if (!sv->entry) {
        fprintf(stderr, "kkp_model: out of memory\n");
        exit(2);
    }
    cmd->regs = sv->regs;
    sv->entry[sv->entries].index = index;
    sv->entry[sv->entries].cmd = *cmd;
    sv->entry[sv->entries].served = 0;
    sv->entries++;
    return 0;
}

int kkp_sv_next(const kkp_sv_t *sv)
{
    return sv->next < sv->entries ? sv->entry[sv->next].index : -1;
}

int kkp_sv_served(const kkp_sv_t *sv, int index)
{
    int k;

    for (k = 0; k < sv->entries; k++)
        if (sv->entry[k].index == index)
            return sv->entry[k].served;
    return 0;
}

/* Cycles from the play start to its end, rounded up */
static long long play_cycles(const kkp_sv_fmt_t *fmt, int lanes)
{
    return 2 + (kkp_sv_samples_needed(fmt) + SV_TAIL + lanes - 1) / lanes + SV_GATE_TAIL + 2;
}

double kkp_sv_span_bits(const kkp_sv_t *sv, const kkp_chan_cfg_t *cfg, double ratio)
{
    kkp_sv_fmt_t fmt;

    if (sv->next >= sv->entries)
        return 0.0;
    kkp_sv_fields(&sv->entry[sv->next].cmd.regs, &fmt);
    return (double)((play_cycles(&fmt, sv->lanes) + 2) * sv->lanes) * ratio * (1.0 + cfg->offset) +
           cfg->lead + cfg->lag;
}

/* ---------------------------------------------------------------------------
 * Wedge windows
 * ------------------------------------------------------------------------- */
void kkp_sv_windows_clear(kkp_sv_t *sv)
{
    sv->windows = 0;
}

void kkp_sv_window_add(kkp_sv_t *sv, double start, double end)
{
    if (sv->windows == SV_MAX_WINDOWS)
        return;
    sv->window[sv->windows].start = start;
    sv->window[sv->windows].end = end;
    sv->window[sv->windows].used = 0;
    sv->windows++;
}

int kkp_sv_window_enter(kkp_sv_t *sv, double pos, double advance, int lanes)
{
    int k;

    for (k = 0; k < sv->windows; k++) {
        sv_window_t *w = &sv->window[k];

        if (!w->used && pos >= w->start && pos < w->start + lanes * advance) {
            w->used = 1;
            return 1;
        }
    }
    return 0;
}

/* ---------------------------------------------------------------------------
 * Recorded pattern
 * ------------------------------------------------------------------------- */
static void put_symbol(int8_t *level, int count, int at, int one)
{
    int k;

    for (k = 0; k < SV_SYMBOL && at + k < count; k++)
        level[at + k] = (int8_t)(((k < SV_SYMBOL / 2) == (one != 0)) ? 1 : -1);
}

/* A dibit for each of the value's low B bits, most significant first, then
 * its even parity dibit, inverted on demand */
static int put_rro_value(int8_t *level, int count, int at, int value, int bits, int wrong)
{
    int parity = wrong;
    int b;

    for (b = bits - 1; b >= 0; b--) {
        int one = (value >> b) & 1;

        parity ^= one;
        put_symbol(level, count, at, one);
        put_symbol(level, count, at + SV_SYMBOL, !one);
        at += 2 * SV_SYMBOL;
    }
    put_symbol(level, count, at, parity);
    put_symbol(level, count, at + SV_SYMBOL, !parity);
    return at + 2 * SV_SYMBOL;
}

/* NRZ level of every recorded sample at radial position r (tracks). The
 * erased medium is at the minus level. */
static void pattern(const kkp_sv_cmd_t *cmd, const kkp_sv_fmt_t *fmt, double r, int8_t *level,
                    int count)
{
    int track = (int)floor(r + 0.5);
    uint32_t gray = ((uint32_t)track ^ ((uint32_t)track >> 1)) & 0xFFFFu;
    int at = SV_LEAD;
    int k;
    int b;

    for (k = 0; k < count; k++)
        level[k] = -1;
    for (k = 0; k < SV_PRE_SYMBOLS; k++, at += SV_SYMBOL)
        put_symbol(level, count, at, 1);
    for (k = 0; k < SV_SAM_SYMBOLS; k++, at += SV_SYMBOL)
        put_symbol(level, count, at, cmd->mark ? (fmt->pattern >> (15 - k)) & 1 : 1);

    for (b = fmt->gray_bits - 1; b >= 0; b--) {
        int one = (int)((gray >> b) & 1u);

        put_symbol(level, count, at, one);
        put_symbol(level, count, at + SV_SYMBOL, !one);
        at += 2 * SV_SYMBOL;
    }

    for (b = 0; b < SV_BURSTS; b++) {
        double into = r - sv_stripe[b];
        int start = SV_MARK_LAST + fmt->offset + b * fmt->spacing;

        if (fabs(into - 2.0 * floor(0.5 * into + 0.5)) >= 0.5)
            continue;
        for (k = 0; k < fmt->length && start + k < count; k++)
            level[start + k] = (int8_t)((k % fmt->period) < fmt->period / 2 ? 1 : -1);
    }

    /* RRO pad, mark and values, the same on every track */
    if (!(cmd->recorded & KKP_SV_REC_FIELDS))
        return;
    at = SV_MARK_LAST + 1 + fmt->offset + (SV_BURSTS - 1) * fmt->spacing + fmt->length + SV_RRO_PAD;
    for (k = 0; k < SV_RRO_SYMBOLS; k++, at += SV_SYMBOL)
        if (!(cmd->recorded & KKP_SV_REC_ERASED))
            put_symbol(level, count, at, (fmt->rro_pattern >> (7 - k)) & 1);
    at = put_rro_value(level, count, at, cmd->rro_read, fmt->rro_bits,
                       (cmd->recorded & KKP_SV_REC_PAR_RD) != 0);
    put_rro_value(level, count, at, cmd->rro_write, fmt->rro_bits,
                  (cmd->recorded & KKP_SV_REC_PAR_WR) != 0);
}

/* The edges of track bands and burst stripes cut the reader's span into
 * parts that each read a single pattern. */
static int cmp_double(const void *x, const void *y)
{
    double a = *(const double *)x;
    double b = *(const double *)y;

    return (a > b) - (a < b);
}

static void build_parts(kkp_sv_t *sv, const kkp_sv_cmd_t *cmd, int count, double jitter)
{
    double centre = cmd->track + cmd->pos;
    double low = centre - 0.5 * cmd->width;
    double high = centre + 0.5 * cmd->width;
    double edge[64];
    int8_t *level = (int8_t *)malloc((size_t)count);
    int edges = 0;
    double r;
    int k;

    if (!level) {
        fprintf(stderr, "kkp_model: out of memory\n");
        exit(2);
    }
    parts_clear(sv);
    edge[edges++] = low;
    edge[edges++] = high;
    for (r = floor(low) - 0.5; r <= high + 1.0 && edges < 64; r += 0.5)
        if (r > low && r < high)
            edge[edges++] = r;
    qsort(edge, (size_t)edges, sizeof edge[0], cmp_double);

    for (k = 0; k + 1 < edges && sv->parts < SV_MAX_PARTS; k++) {
        sv_part_t *p;
        int before = -1;
        int n;

        if (edge[k + 1] - edge[k] < 1e-9)
            continue;
        p = &sv->part[sv->parts++];
        p->weight = (edge[k + 1] - edge[k]) / cmd->width;
        pattern(cmd, &sv->fmt, 0.5 * (edge[k] + edge[k + 1]), level, count);
        p->trans = (kkp_trans_t *)malloc((size_t)(count + 1) * sizeof *p->trans);
        if (!p->trans) {
            fprintf(stderr, "kkp_model: out of memory\n");
            exit(2);
        }

        /* a level change lies half way between two recorded samples */
        for (n = 0; n < count; n++) {
            if (level[n] != before) {
                kkp_trans_t *t = &p->trans[p->count++];

                t->pos = n - 0.5 + (sv->cfg.noise ? jitter * kkp_rng_gauss(&sv->rng) : 0.0);
                t->amp = level[n] > 0 ? 1.0 : -1.0;
                before = level[n];
            }
        }
    }
    free(level);
}

/* ---------------------------------------------------------------------------
 * Playing a wedge
 * ------------------------------------------------------------------------- */
/* The gate rises two cycles after the play starts, which keeps the rule that
 * a servo command is taken two cycles ahead of its gate. Sample 0 is lane 0
 * of the gate's first cycle. */
void kkp_sv_start(kkp_sv_t *sv, const kkp_chan_cfg_t *cfg, double ratio, long long cycle)
{
    sv_entry_t *e;
    long long cycles;

    if (sv->next >= sv->entries)
        return;
    e = &sv->entry[sv->next++];
    e->served = 1;
    sv->cur = e;
    sv->playing = 1;
    kkp_sv_fields(&e->cmd.regs, &sv->fmt);

    /* The wedge is read back as Lorentzian pulses whatever the data media,
     * which is the readback the chapter's symbol values assume. */
    kkp_rng_seed(&sv->rng, cfg->seed * 0x9E3779B97F4A7C15ull + (uint64_t)e->index + 1u);
    sv->cfg = *cfg;
    sv->cfg.perp = 0;
    sv->cfg.density = cfg->density / ratio;
    sv->amp = cfg->amp;
    sv->asym = cfg->asym;
    sv->speed = 1.0 + cfg->offset;
    sv->skew = cfg->skew / ratio;
    sv->phase = 0.5 - e->cmd.shift - kkp_rng_uniform(&sv->rng);

    sv->needed = kkp_sv_samples_needed(&sv->fmt);
    cycles = play_cycles(&sv->fmt, sv->lanes);
    sv->sample0 = -3ll * sv->lanes;
    sv->gate_on = 0;
    sv->gate_off = (cycles - 4) * sv->lanes;
    if (e->cmd.drop >= 0 && e->cmd.drop / sv->lanes * sv->lanes < sv->gate_off)
        sv->gate_off = e->cmd.drop / sv->lanes * sv->lanes;
    sv->play_end = (cycles - 2) * sv->lanes;
    sv->gate_cycle = cycle + 2;
    sv->captures = 0;
    build_parts(sv, &e->cmd, sv->needed + SV_TAIL + (int)ceil(e->cmd.shift) + 8,
                cfg->jitter / ratio);
}

int kkp_sv_playing(const kkp_sv_t *sv)
{
    return sv->playing;
}

double kkp_sv_volts(kkp_sv_t *sv, int reader, int lane)
{
    const kkp_sv_cmd_t *cmd = &sv->cur->cmd;
    double at;
    double signal = 0.0;
    int k;

    if (!sv->playing)
        return 0.0;
    if (reader == 0 && lane == 0)
        sv->sample0 += sv->lanes;
    at = (double)(sv->sample0 + lane) * sv->speed + sv->phase - (reader ? sv->skew : 0.0);
    for (k = 0; k < sv->parts; k++) {
        sv_part_t *p = &sv->part[k];

        signal += p->weight * kkp_chan_signal(&sv->cfg, p->trans, p->count, &p->first[reader],
                                              &p->level[reader], at);
    }
    signal += sv->asym * signal * signal / sv->amp;
    signal += kkp_chan_asperity(&cmd->asp, at);
    return signal;
}

int kkp_sv_gate(const kkp_sv_t *sv)
{
    return sv->playing && sv->sample0 >= sv->gate_on && sv->sample0 < sv->gate_off;
}

int kkp_sv_capture(kkp_sv_t *sv, const int *samples, long long cycle, kkp_sv_result_t *res)
{
    kkp_sv_demod_t d;
    int k;

    if (!sv->playing)
        return 0;
    if (sv->sample0 >= 0 && sv->captures < sv->needed + sv->lanes) {
        if (sv->captures + sv->lanes > sv->capacity) {
            sv->capacity = 2 * sv->capacity + 64 * sv->lanes;
            sv->captured = (int *)realloc(sv->captured, (size_t)sv->capacity * sizeof *sv->captured);
            if (!sv->captured) {
                fprintf(stderr, "kkp_model: out of memory\n");
                exit(2);
            }
        }
        if (sv->captures == 0)
            sv->gate_cycle = cycle;
        for (k = 0; k < sv->lanes; k++)
            sv->captured[sv->captures++] = samples[k];
    }
    if (sv->sample0 + sv->lanes < sv->play_end)
        return 0;

    sv->playing = 0;
    kkp_sv_demod_gate(sv->captured, sv->captures, sv->lanes, &sv->fmt,
                      (int)(sv->gate_off / sv->lanes), &d);
    memset(res, 0, sizeof *res);
    res->index = sv->cur->index;
    res->wedge = sv->cur->cmd.wedge;
    res->track = sv->cur->cmd.track;
    res->pos = sv->cur->cmd.pos;
    res->found = d.found;
    res->gate_cycle = sv->gate_cycle;
    res->named_cycle = sv->gate_cycle + d.named / sv->lanes;
    res->due_cycle = res->named_cycle + (d.found ? KKP_SV_LAT_FOUND : KKP_SV_LAT_MISSING);
    res->word = kkp_sv_word(sv->cur->cmd.wedge, &d);
    res->mask = ~0ull;

    res->rro = sv->fmt.rro_enable;
    res->recorded = sv->cur->cmd.recorded;
    res->rro_read = kkp_sv_sign_extend(sv->cur->cmd.rro_read, sv->fmt.rro_bits);
    res->rro_write = kkp_sv_sign_extend(sv->cur->cmd.rro_write, sv->fmt.rro_bits);
    if (res->rro) {
        long long after = res->due_cycle + 1;

        res->rro_outcome = d.rro_outcome;
        res->rro_word = kkp_sv_rro_word(sv->cur->cmd.wedge, &d);
        switch (d.rro_outcome) {
        case KKP_SV_RRO_DECODED:
            res->rro_named_cycle = sv->gate_cycle + d.rro_named / sv->lanes;
            res->rro_due_cycle = res->rro_named_cycle + KKP_SV_LAT_RRO;
            break;
        case KKP_SV_RRO_NO_MARK:
            res->rro_named_cycle = sv->gate_cycle + d.rro_named / sv->lanes;
            res->rro_due_cycle = res->rro_named_cycle + KKP_SV_LAT_RRO_NONE;
            break;
        case KKP_SV_RRO_GATE:
            res->rro_named_cycle = sv->gate_cycle + sv->gate_off / sv->lanes;
            res->rro_due_cycle = res->rro_named_cycle + KKP_SV_LAT_RRO_GATE;
            break;
        default:
            res->rro_named_cycle = res->named_cycle;
            res->rro_due_cycle = after;
            break;
        }
        if (res->rro_due_cycle < after)
            res->rro_due_cycle = after;
    }
    parts_clear(sv);
    return 1;
}

/* ---------------------------------------------------------------------------
 * Demodulator prediction
 * ------------------------------------------------------------------------- */
static int sat(long long value, int bits)
{
    long long high = (1ll << (bits - 1)) - 1;

    if (value > high)
        return (int)high;
    if (value < -high - 1)
        return (int)(-high - 1);
    return (int)value;
}

/* Arithmetic shift right, rounding toward minus infinity */
static long long asr(long long value, int shift)
{
    return value >= 0 ? value >> shift : -((-value + (1ll << shift) - 1) >> shift);
}

static const int sv_cs_first[9] = {127, 125, 117, 106, 90, 71, 49, 25, 0};

static int cs(int m)
{
    m &= 31;
    if (m <= 8)
        return sv_cs_first[m];
    if (m <= 16)
        return -sv_cs_first[16 - m];
    return cs(32 - m);
}

static int sn(int m)
{
    return cs((m + 24) & 31);
}

static long long cordic(long long in_phase, long long quadrature)
{
    long long x = in_phase < 0 ? -in_phase : in_phase;
    long long y = quadrature < 0 ? -quadrature : quadrature;
    int i;

    for (i = 0; i < 8; i++) {
        long long x_next;
        long long y_next;

        if (y >= 0) {
            x_next = x + asr(y, i);
            y_next = y - asr(x, i);
        } else {
            x_next = x - asr(y, i);
            y_next = y + asr(x, i);
        }
        x = x_next;
        y = y_next;
    }
    return x;
}

static long long signed_q(long long v, long long q)
{
    return v < 0 ? -q : q;
}

/* RRO mark correlation r[n], with symbols before sample 7 taken as zero */
static long long rro_corr(const long long *s, int n, int pattern)
{
    long long r = 0;
    int j;

    for (j = 0; j < SV_RRO_SYMBOLS; j++) {
        int weight = ((pattern >> (7 - j)) & 1) ? 1 : -1;
        int at = n - 8 * (7 - j);

        r += at >= 7 ? weight * s[at] : 0;
    }
    return r;
}

static int odd_ones(uint32_t v)
{
    int odd = 0;

    for (; v; v &= v - 1)
        odd ^= 1;
    return odd;
}

/* RRO mark search and value dibits behind the servo mark at out->mark */
static void rro_field(const long long *s, int count, int lanes, const kkp_sv_fmt_t *fmt, int fall,
                      kkp_sv_demod_t *out)
{
    int bits = fmt->rro_bits;
    uint32_t mask = (uint32_t)((1ull << bits) - 1u);
    uint32_t read;
    uint32_t write;
    int first = -1;
    int i;
    int n;

    for (n = out->mark + fmt->rro_start; n <= out->mark + fmt->rro_end; n++) {
        if (n < count && rro_corr(s, n, fmt->rro_pattern) >= fmt->rro_threshold) {
            first = n;
            break;
        }
    }
    if (first < 0) {
        out->rro_named = out->mark + fmt->rro_end;
        out->rro_outcome = KKP_SV_RRO_NO_MARK;
    } else {
        long long best = rro_corr(s, first, fmt->rro_pattern);

        out->rro_mark = first;
        for (n = first + 1; n < first + SV_PEAK_SPAN && n < count; n++) {
            long long r = rro_corr(s, n, fmt->rro_pattern);

            if (r > best) {
                best = r;
                out->rro_mark = n;
            }
        }
        out->rro_named = out->rro_mark + 32 * (bits + 1);
        out->rro_outcome = KKP_SV_RRO_DECODED;
    }

    /* a gate low after the wedge's start, up to the field's end, ends it */
    if (fall >= 2 && fall <= out->rro_named / lanes) {
        out->rro_outcome = KKP_SV_RRO_GATE;
        return;
    }
    if (out->rro_outcome != KKP_SV_RRO_DECODED)
        return;

    out->rro_weakest = -1;
    for (i = 0; i < 2 * bits + 2; i++) {
        int at = out->rro_mark + 16 * (i + 1);
        long long h = (at < count && at >= 15) ? s[at - 8] - s[at] : 0;
        long long magnitude = h < 0 ? -h : h;

        out->rro_bits = (out->rro_bits << 1) | (h > 0 ? 1u : 0u);
        if (out->rro_weakest < 0 || magnitude < out->rro_weakest)
            out->rro_weakest = (int)magnitude;
    }
    read = (uint32_t)(out->rro_bits >> (bits + 2)) & mask;
    write = (uint32_t)(out->rro_bits >> 1) & mask;
    out->rro_read = kkp_sv_sign_extend((int)read, bits);
    out->rro_write = kkp_sv_sign_extend((int)write, bits);
    out->rro_confidence = (out->rro_weakest >> 4) > 255 ? 255 : out->rro_weakest >> 4;
    if (out->rro_confidence < fmt->conf_thr)
        out->rro_flags |= 2;
    if (odd_ones(read) ^ (int)((out->rro_bits >> (bits + 1)) & 1u))
        out->rro_flags |= 4;
    if (odd_ones(write) ^ (int)(out->rro_bits & 1u))
        out->rro_flags |= 8;
}

/* Mark correlation c[n], with symbols before sample 7 taken as zero */
static long long mark_corr(const long long *s, int n, int pattern)
{
    long long c = 0;
    int j;

    for (j = 0; j < 16; j++) {
        int weight = ((pattern >> (15 - j)) & 1) ? 1 : -1;
        int at = n - 8 * (15 - j);

        c += at >= 7 ? weight * s[at] : 0;
    }
    return c;
}

void kkp_sv_demod(const int *samples, int count, int lanes, const kkp_sv_fmt_t *fmt,
                  kkp_sv_demod_t *out)
{
    kkp_sv_demod_gate(samples, count, lanes, fmt, -1, out);
}

void kkp_sv_demod_gate(const int *samples, int count, int lanes, const kkp_sv_fmt_t *fmt,
                       int fall, kkp_sv_demod_t *out)
{
    int *z = (int *)calloc((size_t)count + 1, sizeof *z);
    long long *s = (long long *)calloc((size_t)count + 1, sizeof *s);
    long long sum = 0;
    long long n_val;
    long long m_val;
    long long total;
    int n;
    int k;
    int i;

    memset(out, 0, sizeof *out);
    out->rro_outcome = fmt->rro_enable ? KKP_SV_RRO_MISSING : -1;
    out->rro_mark = -1;
    out->rro_named = -1;
    if (!z || !s) {
        fprintf(stderr, "kkp_model: out of memory\n");
        exit(2);
    }

    /* DC and gain */
    for (n = 0; n < 64 && n < count; n++)
        sum += samples[n];
    out->dc = (int)asr(sum + 32, 6);
    for (n = 0; n < count; n++) {
        int dc = n >= 64 + 2 * lanes ? out->dc : 0;

        z[n] = sat(asr((long long)(samples[n] - dc) * fmt->gain + 8, 4), 10);
    }

    /* symbol values */
    for (n = 7; n < count; n++)
        s[n] = (long long)z[n - 7] + z[n - 6] - z[n - 5] - z[n - 4] - z[n - 3] - z[n - 2] +
               z[n - 1] + z[n];

    /* mark search: the largest correlation from the first crossing on */
    out->mark = -1;
    for (n = fmt->start; n <= fmt->end && n < count; n++) {
        if (mark_corr(s, n, fmt->pattern) >= fmt->threshold) {
            long long best = mark_corr(s, n, fmt->pattern);
            int first = n;

            out->mark = n;
            for (n = first + 1; n < first + SV_PEAK_SPAN && n < count; n++) {
                long long c = mark_corr(s, n, fmt->pattern);

                if (c > best) {
                    best = c;
                    out->mark = n;
                }
            }
            break;
        }
    }
    if (out->mark < 0) {
        out->named = fmt->end;
        out->flags = 1;
        free(z);
        free(s);
        return;
    }
    out->found = 1;

    /* Gray code and confidence */
    out->weakest = -1;
    out->gray = 0;
    for (i = 0; i < fmt->gray_bits; i++) {
        int at = out->mark + 16 * (i + 1);
        long long g = (at < count && at >= 15) ? s[at - 8] - s[at] : 0;
        long long magnitude = g < 0 ? -g : g;

        if (g > 0)
            out->gray |= 1u << (fmt->gray_bits - 1 - i);
        if (out->weakest < 0 || magnitude < out->weakest)
            out->weakest = (int)magnitude;
    }
    out->track = out->gray;
    for (i = 1; i < 16; i++)
        out->track ^= out->gray >> i;
    out->track &= 0xFFFFu;
    if (fmt->gray_bits == 0) {
        out->track = 0;
        out->confidence = 255;
    } else {
        out->confidence = (out->weakest >> 4) > 255 ? 255 : out->weakest >> 4;
    }
    if (out->confidence < fmt->conf_thr)
        out->flags |= 2;

    /* burst DFTs and amplitudes */
    for (k = 0; k < SV_BURSTS; k++) {
        int start = out->mark + fmt->offset + k * fmt->spacing;
        int j;

        for (j = 0; j < fmt->length; j++) {
            int m = (fmt->step * j) & 31;
            int value = start + j < count ? z[start + j] : 0;

            out->burst_i[k] += (long long)value * cs(m);
            out->burst_q[k] += (long long)value * sn(m);
        }
        out->amplitude[k] = cordic(out->burst_i[k], out->burst_q[k]);
    }
    out->named = out->mark + fmt->offset + 3 * fmt->spacing + fmt->length - 1;

    /* PES */
    n_val = out->amplitude[0] - out->amplitude[1];
    m_val = out->amplitude[2] - out->amplitude[3];
    if (out->track & 1u) {
        n_val = -n_val;
        m_val = -m_val;
    }
    total = out->amplitude[0] + out->amplitude[1] + out->amplitude[2] + out->amplitude[3];
    if (total == 0) {
        out->pes = 0;
    } else if ((n_val < 0 ? -n_val : n_val) <= (m_val < 0 ? -m_val : m_val)) {
        long long q = (8192 * (n_val < 0 ? -n_val : n_val) + total) / (2 * total);

        out->pes = (int)signed_q(n_val, q);
    } else {
        long long q = (8192 * (m_val < 0 ? -m_val : m_val) + total) / (2 * total);

        out->pes = (int)signed_q(n_val, 2048 - signed_q(m_val, q));
    }

    if (fmt->rro_enable)
        rro_field(s, count, lanes, fmt, fall, out);
    free(z);
    free(s);
}

uint64_t kkp_sv_word(int wedge, const kkp_sv_demod_t *d)
{
    if (!d->found)
        return ((uint64_t)(wedge & 0xFFFF) << 48) | 1u;
    return ((uint64_t)(wedge & 0xFFFF) << 48) | ((uint64_t)(d->track & 0xFFFFu) << 32) |
           ((uint64_t)(d->pes & 0xFFFF) << 16) | ((uint64_t)(d->confidence & 0xFF) << 8) |
           (uint64_t)(d->flags & 0xFF);
}

uint64_t kkp_sv_rro_word(int wedge, const kkp_sv_demod_t *d)
{
    if (d->rro_outcome != KKP_SV_RRO_DECODED)
        return ((uint64_t)(wedge & 0xFFFF) << 48) | 0x81u;
    return ((uint64_t)(wedge & 0xFFFF) << 48) | ((uint64_t)(d->rro_read & 0xFFFF) << 32) |
           ((uint64_t)(d->rro_write & 0xFFFF) << 16) | ((uint64_t)(d->rro_confidence & 0xFF) << 8) |
           0x80u | (uint64_t)(d->rro_flags & 0x0F);
}
