/* ============================================================================
 * model_rro.c : servo RRO fields against recorded values
 * ============================================================================ */
#include <math.h>
#include <stdarg.h>
#include <stdint.h>

#include "kkp_mdl_servo.h"
#include "kkp_model.h"
#include "model_test.h"

/* Unit testbench reference, an independent one-sample-at-a-time decoder */
void *sv_ref_new(int lanes);
void sv_ref_free(void *h);
void sv_ref_log(void *h, long long cycle, int lane, int value);
void sv_ref_gate(void *h, long long cycle, int level);
int sv_ref_predict_rro(void *h, long long first, int sam, int win, int fmt, int burst, int rro,
                       int rwin, int rmark, int wedge);
long long sv_ref_word(void *h);
long long sv_ref_rro_word(void *h);
int sv_ref_rro_outcome(void *h);
long long sv_ref_pes_due(void *h);
long long sv_ref_rro_due(void *h);

/* Unit testbench generator */
void *sv_gen_new(int seed);
void sv_gen_free(void *h);
void sv_gen_rro(void *h, int flags, int pattern, int bits, int rro_read, int rro_write,
                double scale);
int sv_gen_wedge(void *h, int lead, int pre_symbols, int pattern, int mark, int gray_bits, int boff,
                 int blen, int bsp, int period, int track, double offset, double amp,
                 double gray_scale, double sigma, double dc, double phase, double pw50);
int sv_gen_sample(void *h, int n);

#define MAX_LINES  160
#define MAX_WEDGES 96
#define REGS       7

static const uint32_t reg_address[REGS] = {KKP_REG_SV_SAM,   KKP_REG_SV_WIN, KKP_REG_SV_FMT,
                                           KKP_REG_SV_BURST, KKP_REG_SV_RRO, KKP_REG_SV_RWIN,
                                           KKP_REG_SV_RMARK};
static const uint32_t reg_reset[REGS] = {KKP_SV_SAM_RESET,   KKP_SV_WIN_RESET, KKP_SV_FMT_RESET,
                                         KKP_SV_BURST_RESET, KKP_SV_RRO_RESET, KKP_SV_RWIN_RESET,
                                         KKP_SV_RMARK_RESET};

/* ---------------------------------------------------------------------------
 * Scripts and their wedges
 * ------------------------------------------------------------------------- */
typedef struct {
    char     text[MAX_LINES][192];
    int      lines;
    uint32_t regs[REGS];
    uint32_t wedge_regs[MAX_WEDGES][REGS];
    int      wedges;
} script_t;

typedef struct {
    /* model */
    long long pes;
    long long rro;
    int       pes_last;
    int       rro_last;
    int       words;
    long long pes_due;
    long long pes_named;
    int       outcome;
    long long rro_named;
    long long rro_due;
    int       recorded;
    int       rro_read;
    int       rro_write;

    /* gate and reference */
    long long rise;
    int       predicted;
    long long ref_pes;
    long long ref_rro;
    int       ref_outcome;
    long long ref_pes_due;
    long long ref_rro_due;
} wedge_t;

static void script_init(script_t *sc)
{
    memset(sc, 0, sizeof *sc);
    memcpy(sc->regs, reg_reset, sizeof sc->regs);
}

static void line(script_t *sc, const char *format, ...)
{
    va_list args;

    va_start(args, format);
    vsnprintf(sc->text[sc->lines++], sizeof sc->text[0], format, args);
    va_end(args);
}

static void reg(script_t *sc, int index, uint32_t value)
{
    sc->regs[index] = value;
    line(sc, "reg 0x%03x=0x%08x", reg_address[index], value);
}

static void servo(script_t *sc, const char *format, ...)
{
    va_list args;

    va_start(args, format);
    vsnprintf(sc->text[sc->lines++], sizeof sc->text[0], format, args);
    va_end(args);
    memcpy(sc->wedge_regs[sc->wedges++], sc->regs, sizeof sc->regs);
}

static uint32_t rro_reg(int enable, int bits, int threshold)
{
    return (uint32_t)threshold << 16 | (uint32_t)bits << 8 | (uint32_t)enable;
}

static int enabled(const script_t *sc, int k)
{
    return (int)(sc->wedge_regs[k][4] & 1u);
}

/* Plays a script and collects each wedge's words, the model's truth and
 * timing, and the reference's words on the same samples and gate. Returns
 * the number of wedges. */
static int between;

static int play(int small, script_t *sc, wedge_t *w)
{
    int lanes = small ? 4 : 8;
    void *m = kkp_model_new(small ? 1 : 2, lanes, small ? 2 : 4);
    void *ref = sv_ref_new(lanes);
    unsigned int adc[4];
    long long cycles = 0;
    long long word;
    long long mask;
    int before = 0;
    int rises = 0;
    int pending = 0;
    int read_seen = 0;
    int gates;
    int k;

    memset(w, 0, (size_t)sc->wedges * sizeof *w);
    between = 0;
    for (k = 0; k < sc->lines; k++)
        CHECK(kkp_model_line(m, sc->text[k]) == 0, "'%s': %s", sc->text[k], kkp_model_error(m));

    while (cycles < 2000000 && (kkp_model_step(m, 1000, adc, &gates) || cycles % 1000 != 0)) {
        long long now = kkp_model_cycle(m);
        int lane;

        cycles++;
        for (lane = 0; lane < lanes; lane++) {
            int value = (int)((adc[lane / 4] >> (8 * (lane % 4))) & 0xFFu);

            sv_ref_log(ref, now, lane, value >= 128 ? value - 256 : value);
        }
        sv_ref_gate(ref, now, (gates & KKP_GATE_SERVO) != 0);
        if ((gates & KKP_GATE_SERVO) && !(before & KKP_GATE_SERVO) && rises < sc->wedges) {
            w[rises++].rise = now;
            pending++;
        }
        if ((gates & KKP_GATE_RD) && !(before & KKP_GATE_RD)) {
            between += read_seen ? pending : 0;
            pending = 0;
            read_seen = 1;
        }
        CHECK(!((gates & KKP_GATE_SERVO) && (gates & (KKP_GATE_RD | KKP_GATE_WR))),
              "servo gate with a read or write gate in cycle %lld", now);
        before = gates;

        for (k = 0; k < rises; k++) {
            const uint32_t *r = sc->wedge_regs[k];

            if (w[k].predicted || now < w[k].rise + 8)
                continue;
            if (!sv_ref_predict_rro(ref, w[k].rise, (int)r[0], (int)r[1], (int)r[2], (int)r[3],
                                    (int)r[4], (int)r[5], (int)r[6], k))
                continue;
            w[k].predicted = 1;
            w[k].ref_pes = sv_ref_word(ref);
            w[k].ref_rro = sv_ref_rro_word(ref);
            w[k].ref_outcome = sv_ref_rro_outcome(ref);
            w[k].ref_pes_due = sv_ref_pes_due(ref);
            w[k].ref_rro_due = sv_ref_rro_due(ref);
        }
    }
    CHECK(rises == sc->wedges, "%d servo gates for %d wedges", rises, sc->wedges);

    /* words in order, the RRO word right behind its PES word */
    for (k = 0; k < sc->wedges; k++) {
        int found;
        int wedge;
        int track;
        double pos;
        int last;

        if (kkp_model_exp_servo_last(m, &word, &mask, &last) != 1) {
            CHECK(0, "wedge %d: no PES word", k);
            break;
        }
        CHECK(mask == -1ll, "wedge %d: PES mask %016llx", k, mask);
        w[k].pes = word;
        w[k].pes_last = last;
        w[k].words = 1;
        CHECK(kkp_model_servo_wedge(m, &found, &w[k].pes_named, &w[k].pes_due, &wedge, &track,
                                    &pos) == 1 && wedge == k,
              "wedge %d: no timing", k);
        if (!enabled(sc, k))
            continue;
        if (kkp_model_exp_servo_last(m, &word, &mask, &last) != 1) {
            CHECK(0, "wedge %d: no RRO word", k);
            break;
        }
        CHECK(mask == -1ll, "wedge %d: RRO mask %016llx", k, mask);
        w[k].rro = word;
        w[k].rro_last = last;
        w[k].words = 2;
        CHECK(kkp_model_servo_rro(m, &w[k].outcome, &w[k].rro_named, &w[k].rro_due, &wedge,
                                  &w[k].recorded, &w[k].rro_read, &w[k].rro_write) == 1 &&
                  wedge == k,
              "wedge %d: no RRO timing", k);
    }
    CHECK(kkp_model_exp_servo_last(m, &word, &mask, &k) == 0, "a word beyond the wedges: %016llx",
          word);
    CHECK(kkp_model_servo_rro(m, &k, &mask, &mask, &k, &k, &k, &k) == 0, "RRO timing left over");

    /* every word and due cycle as the reference decodes the same samples */
    for (k = 0; k < sc->wedges; k++) {
        CHECK(w[k].predicted, "wedge %d: reference never had its samples", k);
        CHECK(((w[k].pes >> 48) & 0xFFFF) == k && !(w[k].pes & 0x80), "wedge %d: PES word %016llx",
              k, w[k].pes);
        CHECK(w[k].pes == w[k].ref_pes, "wedge %d: PES word %016llx, reference %016llx", k,
              w[k].pes, w[k].ref_pes);
        CHECK(w[k].pes_due == w[k].ref_pes_due, "wedge %d: PES due %lld, reference %lld", k,
              w[k].pes_due - w[k].rise, w[k].ref_pes_due - w[k].rise);
        CHECK(w[k].pes_last == !enabled(sc, k), "wedge %d: PES word tlast %d", k, w[k].pes_last);
        if (!enabled(sc, k)) {
            CHECK(w[k].ref_outcome == -1, "wedge %d: reference outcome %d", k, w[k].ref_outcome);
            continue;
        }
        CHECK(w[k].rro_last == 1, "wedge %d: RRO word without tlast", k);
        CHECK(((w[k].rro >> 48) & 0xFFFF) == k && (w[k].rro & 0x80) && !(w[k].rro & 0x70),
              "wedge %d: RRO word %016llx", k, w[k].rro);
        CHECK(w[k].rro == w[k].ref_rro, "wedge %d: RRO word %016llx, reference %016llx", k, w[k].rro,
              w[k].ref_rro);
        CHECK(w[k].outcome == w[k].ref_outcome, "wedge %d: outcome %d, reference %d", k,
              w[k].outcome, w[k].ref_outcome);
        CHECK(w[k].rro_due == w[k].ref_rro_due, "wedge %d: RRO due %lld, reference %lld", k,
              w[k].rro_due - w[k].rise, w[k].ref_rro_due - w[k].rise);
        CHECK(w[k].rro_due > w[k].pes_due, "wedge %d: RRO due %lld, PES due %lld", k, w[k].rro_due,
              w[k].pes_due);
    }
    sv_ref_free(ref);
    kkp_model_free(m);
    return sc->wedges;
}

static int rro_read_of(long long word)
{
    return (short)((word >> 32) & 0xFFFF);
}

static int rro_write_of(long long word)
{
    return (short)((word >> 16) & 0xFFFF);
}

static int conf_of(long long word)
{
    return (int)((word >> 8) & 0xFF);
}

/* Due cycle of an RRO word from its named cycle, never before the cycle
 * after its PES word */
static int own_latency;
static int behind_pes;

static long long due_after(const wedge_t *w, int latency)
{
    if (w->rro_named + latency > w->pes_due + 1) {
        own_latency++;
        return w->rro_named + latency;
    }
    behind_pes++;
    return w->pes_due + 1;
}

/* Word of a wedge decoded with the values as recorded */
static void expect_decoded(const wedge_t *w, int k, int read, int write, int flags)
{
    CHECK(w->outcome == KKP_RRO_DECODED, "wedge %d: outcome %d", k, w->outcome);
    CHECK(rro_read_of(w->rro) == read && rro_write_of(w->rro) == write,
          "wedge %d: RRO values %d %d, recorded %d %d", k, rro_read_of(w->rro),
          rro_write_of(w->rro), read, write);
    CHECK(w->rro_read == read && w->rro_write == write, "wedge %d: truth %d %d, recorded %d %d", k,
          w->rro_read, w->rro_write, read, write);
    CHECK((w->rro & 0xFF) == (0x80 | flags), "wedge %d: RRO flags %02llx, expected %02x", k,
          w->rro & 0xFF, 0x80 | flags);
    CHECK(w->rro_due == due_after(w, KKP_SV_LAT_RRO), "wedge %d: RRO latency %lld", k,
          w->rro_due - w->rro_named);
}

/* The mark-missing RRO word */
static void expect_missing(const wedge_t *w, int k, int outcome)
{
    CHECK(w->outcome == outcome, "wedge %d: outcome %d, expected %d", k, w->outcome, outcome);
    CHECK(w->rro == ((long long)k << 48 | 0x81), "wedge %d: RRO word %016llx", k, w->rro);
}

/* ---------------------------------------------------------------------------
 * Register fields
 * ------------------------------------------------------------------------- */
static void fields(void)
{
    kkp_sv_regs_t regs = {KKP_SV_SAM_RESET,   KKP_SV_WIN_RESET, KKP_SV_FMT_RESET,
                          KKP_SV_BURST_RESET, KKP_SV_RRO_RESET, KKP_SV_RWIN_RESET,
                          KKP_SV_RMARK_RESET};
    kkp_sv_fmt_t fmt;

    kkp_sv_fields(&regs, &fmt);
    CHECK(!fmt.rro_enable && fmt.rro_bits == 12 && fmt.rro_threshold == 1200,
          "SV_RRO %d %d %d", fmt.rro_enable, fmt.rro_bits, fmt.rro_threshold);
    CHECK(fmt.rro_start == 640 && fmt.rro_end == 672, "SV_RWIN %d %d", fmt.rro_start,
          fmt.rro_end);
    CHECK(fmt.rro_pattern == 0xE4, "SV_RMARK %02x", fmt.rro_pattern);
    regs.rro = 0x1;
    kkp_sv_fields(&regs, &fmt);
    CHECK(fmt.rro_enable && fmt.rro_bits == 1, "BITS 0 taken as %d", fmt.rro_bits);
    regs.rro = 0x1F00;
    kkp_sv_fields(&regs, &fmt);
    CHECK(fmt.rro_bits == 16, "BITS 31 taken as %d", fmt.rro_bits);
    CHECK(kkp_sv_sign_extend(0x800, 12) == -2048 && kkp_sv_sign_extend(0x7FF, 12) == 2047 &&
          kkp_sv_sign_extend(1, 1) == -1 && kkp_sv_sign_extend(0x8000, 16) == -32768,
          "sign extension");
}

/* Lines the parser must refuse */
static void syntax(void)
{
    static const char *const bad[] = {
        "servo wedge=1 rro=2048,0",       "servo wedge=1 rro=0,-2049",
        "servo wedge=1 rro=1.5,0",        "servo wedge=1 rro=3",
        "servo wedge=1 rro_parity=read",  "servo wedge=1 rro=1,1 rro_parity=none",
        "servo wedge=1 rro=1,1 rro_mark=off", "servo wedge=1 drop=63", NULL};
    void *m = kkp_model_new(2, 8, 4);
    int k;

    for (k = 0; bad[k]; k++)
        CHECK(kkp_model_line(m, bad[k]) != 0, "'%s' taken", bad[k]);
    CHECK(kkp_model_line(m, "servo wedge=1 rro=2047,-2048 rro_parity=both rro_mark=erased drop=64") ==
              0,
          "full line refused: %s", kkp_model_error(m));
    CHECK(kkp_model_line(m, "reg 0x090=0x04B00101") == 0, "SV_RRO with B = 1");
    CHECK(kkp_model_line(m, "servo wedge=2 rro=-1,0") == 0, "B = 1: %s", kkp_model_error(m));
    CHECK(kkp_model_line(m, "servo wedge=3 rro=1,0") != 0, "B = 1 took the value 1");
    kkp_model_free(m);
}

/* ---------------------------------------------------------------------------
 * Values over the full range of B bits
 * ------------------------------------------------------------------------- */
static void values(int small, int bits, int noise)
{
    static script_t sc;
    static wedge_t w[MAX_WEDGES];
    int low = -(1 << (bits - 1));
    int high = (1 << (bits - 1)) - 1;
    int read[24];
    int write[24];
    int count = 0;
    int reached = 0;
    uint64_t rng = 0x2545F4914F6CDD1Dull ^ (uint64_t)(bits * 131 + small * 7 + noise);
    int k;

    /* both ends, zero, minus one, alternating bits and random values */
    read[count] = low, write[count++] = high;
    read[count] = high, write[count++] = low;
    read[count] = 0, write[count++] = bits > 1 ? 1 : -1;
    read[count] = -1, write[count++] = 0;
    if (bits > 1) {
        read[count] = kkp_sv_sign_extend((int)(0x5555u & ((1u << bits) - 1u)), bits);
        write[count++] = kkp_sv_sign_extend((int)(0xAAAAu & ((1u << bits) - 1u)), bits);
    }
    while (count < 12) {
        rng ^= rng << 13;
        rng ^= rng >> 7;
        rng ^= rng << 17;
        read[count] = kkp_sv_sign_extend((int)(rng & 0xFFFFu), bits);
        write[count++] = kkp_sv_sign_extend((int)((rng >> 16) & 0xFFFFu), bits);
    }

    script_init(&sc);
    line(&sc, noise ? "channel seed=%d" : "channel noise=off", 40 + bits);
    reg(&sc, 4, rro_reg(1, bits, 1200));
    for (k = 0; k < count; k++)
        servo(&sc, "servo wedge=%d track=%d pos=%.3f rro=%d,%d", k, 300 + k,
              noise ? 0.0 : 0.02 * (k % 5) - 0.04, read[k], write[k]);
    play(small, &sc, w);
    for (k = 0; k < count; k++) {
        CHECK(w[k].recorded == KKP_RRO_REC_FIELDS, "wedge %d: recorded %x", k, w[k].recorded);
        CHECK(read[k] >= low && read[k] <= high && write[k] >= low && write[k] <= high,
              "value outside %d bits", bits);
        expect_decoded(&w[k], k, read[k], write[k], 0);
        CHECK(conf_of(w[k].rro) >= (noise ? 6 : 10), "wedge %d: confidence %d", k,
              conf_of(w[k].rro));
        reached += rro_read_of(w[k].rro) == low || rro_write_of(w[k].rro) == low;
    }
    CHECK(reached >= 2, "B = %d: the most negative value decoded %d times", bits, reached);
    printf("values B = %d, %s build, noise %s: %d wedges\n", bits, small ? "small" : "large",
           noise ? "on" : "off", count);
}

/* ---------------------------------------------------------------------------
 * Parity, erased mark, no fields, servo mark missing
 * ------------------------------------------------------------------------- */
static void faults(int small)
{
    static script_t sc;
    static wedge_t w[MAX_WEDGES];
    int lanes = small ? 4 : 8;
    int reached[6] = {0, 0, 0, 0, 0, 0};
    int k;

    script_init(&sc);
    line(&sc, "channel seed=%d", 71 + small);
    reg(&sc, 4, rro_reg(1, 12, 1200));
    servo(&sc, "servo wedge=0 track=11 rro=120,-35");
    servo(&sc, "servo wedge=1 track=12 rro=120,-35 rro_parity=read");
    servo(&sc, "servo wedge=2 track=13 rro=-2048,2047 rro_parity=write");
    servo(&sc, "servo wedge=3 track=14 rro=7,-7 rro_parity=both");
    servo(&sc, "servo wedge=4 track=15 rro=120,-35 rro_mark=erased");
    servo(&sc, "servo wedge=5 track=16");
    servo(&sc, "servo wedge=6 track=17 mark=off rro=120,-35");
    servo(&sc, "servo wedge=7 track=18 rro=-1,1");
    play(small, &sc, w);

    expect_decoded(&w[0], 0, 120, -35, 0);
    expect_decoded(&w[1], 1, 120, -35, 0x4);
    expect_decoded(&w[2], 2, -2048, 2047, 0x8);
    expect_decoded(&w[3], 3, 7, -7, 0xC);
    reached[0] = (w[1].rro & 0x0C) == 0x4 && (w[1].recorded & KKP_RRO_REC_PAR_RD);
    reached[1] = (w[2].rro & 0x0C) == 0x8 && (w[2].recorded & KKP_RRO_REC_PAR_WR);
    reached[2] = (w[3].rro & 0x0C) == 0xC;

    /* no RRO mark in the window, with the mark erased and with no field */
    expect_missing(&w[4], 4, KKP_RRO_NO_MARK);
    expect_missing(&w[5], 5, KKP_RRO_NO_MARK);
    CHECK(w[4].recorded == (KKP_RRO_REC_FIELDS | KKP_RRO_REC_ERASED) && w[5].recorded == 0,
          "recorded %x and %x", w[4].recorded, w[5].recorded);
    /* sample p + RE with the mark at 447 or a sample either side */
    for (k = 4; k <= 5; k++) {
        CHECK(w[k].rro_due == due_after(&w[k], KKP_SV_LAT_RRO_NONE), "wedge %d: RRO latency %lld",
              k, w[k].rro_due - w[k].rro_named);
        CHECK(w[k].rro_named >= w[k].rise + (446 + 672) / lanes &&
                  w[k].rro_named <= w[k].rise + (448 + 672) / lanes,
              "wedge %d: window end in cycle %lld", k, w[k].rro_named - w[k].rise);
    }
    reached[3] = w[4].outcome == KKP_RRO_NO_MARK && w[5].outcome == KKP_RRO_NO_MARK;

    /* servo mark missing: both words flagged, the RRO word right behind */
    CHECK(w[6].pes == (6ll << 48 | 1), "wedge 6: PES word %016llx", w[6].pes);
    expect_missing(&w[6], 6, KKP_RRO_MISSING);
    CHECK(w[6].rro_due == w[6].pes_due + 1, "wedge 6: RRO due %lld after the PES word",
          w[6].rro_due - w[6].pes_due);
    reached[4] = w[6].outcome == KKP_RRO_MISSING;

    expect_decoded(&w[7], 7, -1, 1, 0);
    reached[5] = w[7].outcome == KKP_RRO_DECODED;
    for (k = 0; k < 6; k++)
        CHECK(reached[k], "%s build: fault case %d not reached", small ? "small" : "large", k);
    printf("faults, %s build: parity read, write and both, erased mark, no field, mark missing\n",
           small ? "small" : "large");
}

/* ---------------------------------------------------------------------------
 * Servo gate falling before, inside and after the RRO field
 * ------------------------------------------------------------------------- */
static void gate_fall(int small)
{
    static script_t sc;
    static wedge_t w[MAX_WEDGES];
    int lanes = small ? 4 : 8;
    static const int drop[] = {300, 800, 1090, 1300, 1504, 1536, 1700};
    int inside = 0;
    int k;

    /* The nominal field ends at sample 1,519, or one sample either side. */
    script_init(&sc);
    line(&sc, "channel seed=%d", 81 + small);
    reg(&sc, 4, rro_reg(1, 12, 1200));
    for (k = 0; k < 7; k++)
        servo(&sc, "servo wedge=%d track=%d rro=%d,%d drop=%d", k, 500 + k, 100 * k - 300,
              50 - 20 * k, drop[k]);
    servo(&sc, "servo wedge=7 track=520 mark=off rro=1,2 drop=200");
    servo(&sc, "servo wedge=8 track=521 drop=700");
    play(small, &sc, w);

    for (k = 0; k < 5; k++) {
        long long fall = w[k].rise + drop[k] / lanes;
        long long after = w[k].pes_due + 1;
        long long due = fall + KKP_SV_LAT_RRO_GATE > after ? fall + KKP_SV_LAT_RRO_GATE : after;

        expect_missing(&w[k], k, KKP_RRO_GATE);
        CHECK(w[k].rro_named == fall, "wedge %d: gate low from cycle %lld, seen %lld", k,
              fall - w[k].rise, w[k].rro_named - w[k].rise);
        CHECK(w[k].rro_due == due, "wedge %d: RRO due %lld, expected %lld", k,
              w[k].rro_due - w[k].rise, due - w[k].rise);
        CHECK(!(w[k].pes & 1) && ((w[k].pes >> 32) & 0xFFFF) == 500 + k,
              "wedge %d: PES word %016llx with the gate down at %d", k, w[k].pes, drop[k]);
        inside += drop[k] >= 1104 && w[k].outcome == KKP_RRO_GATE;
    }
    CHECK(w[3].rro_due == w[3].rro_named + KKP_SV_LAT_RRO_GATE &&
              w[3].rro_due > w[3].pes_due + 1,
          "gate latency %lld", w[3].rro_due - w[3].rro_named);
    for (k = 5; k < 7; k++)
        expect_decoded(&w[k], k, 100 * k - 300, 50 - 20 * k, 0);
    expect_missing(&w[7], 7, KKP_RRO_MISSING);
    expect_missing(&w[8], 8, KKP_RRO_GATE);
    CHECK(inside >= 2, "%d gate falls inside the value dibits", inside);
    printf("gate fall, %s build: %d wedges, %d falls inside the values\n",
           small ? "small" : "large", sc.wedges, inside);
}

/* ---------------------------------------------------------------------------
 * Latched registers
 * ------------------------------------------------------------------------- */
static void latched(int small)
{
    static script_t sc;
    static wedge_t w[MAX_WEDGES];

    script_init(&sc);
    line(&sc, "channel seed=%d", 91 + small);
    reg(&sc, 4, rro_reg(1, 8, 1200));
    servo(&sc, "servo wedge=0 track=30 rro=-128,127");
    reg(&sc, 4, rro_reg(0, 8, 1200));
    servo(&sc, "servo wedge=1 track=31 rro=5,6");
    reg(&sc, 4, rro_reg(1, 16, 1200));
    reg(&sc, 6, 0x1B);
    servo(&sc, "servo wedge=2 track=32 rro=-32768,32767");
    reg(&sc, 6, 0xE4);
    reg(&sc, 5, 0x02B00270);
    servo(&sc, "servo wedge=3 track=33 rro=300,-300");
    reg(&sc, 4, rro_reg(1, 3, 1200));
    servo(&sc, "servo wedge=4 track=34 rro=-4,3");
    play(small, &sc, w);

    expect_decoded(&w[0], 0, -128, 127, 0);
    CHECK(w[1].words == 1 && w[1].pes_last == 1, "wedge 1 with ENABLE clear: %d words",
          w[1].words);
    expect_decoded(&w[2], 2, -32768, 32767, 0);
    expect_decoded(&w[3], 3, 300, -300, 0);
    expect_decoded(&w[4], 4, -4, 3, 0);
    printf("latched registers, %s build\n", small ? "small" : "large");
}

/* ---------------------------------------------------------------------------
 * Confidence
 * ------------------------------------------------------------------------- */
/* At a fifth of the amplitude every dibit is weak, yet decided right */
static void weak(int small)
{
    static script_t sc;
    static wedge_t w[MAX_WEDGES];
    int low = 0;
    int k;

    script_init(&sc);
    line(&sc, "channel noise=off amp=0.2");
    reg(&sc, 0, 0x01E046F8);
    reg(&sc, 4, rro_reg(1, 12, 240));
    for (k = 0; k < 6; k++)
        servo(&sc, "servo wedge=%d track=%d rro=%d,%d", k, 60 + k, 333 * k - 1000, 1000 - 333 * k);
    play(small, &sc, w);
    for (k = 0; k < 6; k++) {
        expect_decoded(&w[k], k, 333 * k - 1000, 1000 - 333 * k, 2);
        low += (w[k].rro & 2) && conf_of(w[k].rro) < 4;
    }
    CHECK(low == 6, "%d low-confidence words at a fifth of the amplitude", low);
}

/* At low SNR some words are weak or wrong, and a strong word with good
 * parity holds the recorded values */
static void low_snr(int small)
{
    static script_t sc;
    static wedge_t w[MAX_WEDGES];
    int low = 0;
    int strong = 0;
    int wrong = 0;
    int k;

    script_init(&sc);
    line(&sc, "channel seed=%d snr=8", 101 + small);
    reg(&sc, 4, rro_reg(1, 12, 1200));
    for (k = 0; k < 48; k++)
        servo(&sc, "servo wedge=%d track=%d rro=%d,%d", k, 700 + k, 77 * k - 1800, 1700 - 71 * k);
    play(small, &sc, w);
    for (k = 0; k < 48; k++) {
        int right = rro_read_of(w[k].rro) == 77 * k - 1800 && rro_write_of(w[k].rro) == 1700 - 71 * k;

        if (w[k].outcome != KKP_RRO_DECODED)
            continue;
        CHECK(((w[k].rro >> 1) & 1) == (conf_of(w[k].rro) < 4), "wedge %d: flags %02llx, confidence %d",
              k, w[k].rro & 0xFF, conf_of(w[k].rro));
        wrong += !right;
        if (w[k].rro & 0xE) {
            low += (w[k].rro & 2) != 0;
            continue;
        }
        strong++;
        CHECK(right, "wedge %d: confident word %016llx with good parity, recorded %d %d", k,
              w[k].rro, 77 * k - 1800, 1700 - 71 * k);
    }
    CHECK(low >= 4 && strong >= 4, "low SNR: %d weak and %d strong words", low, strong);
    CHECK(wrong >= 1, "low SNR: no value decided wrong");
    printf("low SNR, %s build: %d weak words, %d with a wrong value, %d strong with good parity\n",
           small ? "small" : "large", low, wrong, strong);
}

/* ---------------------------------------------------------------------------
 * Wedges with RRO fields in the windows of a read
 * ------------------------------------------------------------------------- */
static void interleaved(void)
{
    static script_t sc;
    static wedge_t w[MAX_WEDGES];
    int k;

    script_init(&sc);
    line(&sc, "reg 0x040=0x2bc");
    line(&sc, "reg 0x044=0x1020");
    line(&sc, "reg 0x048=0x2002");
    line(&sc, "reg 0x04c=0xa028096");
    line(&sc, "reg 0x050=0x69523");
    line(&sc, "reg 0x060=0x300000");
    line(&sc, "reg 0x05c=4");
    line(&sc, "channel seed=13 wedges=1");
    line(&sc, "zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 "
              "seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,"
              "-0.0057,-0.0003,-0.0091");
    line(&sc, "read zone=14 count=3 split=1@1000 lba=7");
    reg(&sc, 4, rro_reg(1, 12, 1200));
    for (k = 0; k < 5; k++)
        servo(&sc, "servo wedge=%d track=%d rro=%d,%d", k, 40 + k, 400 * k - 900, 37 * k);
    play(0, &sc, w);
    CHECK(between == 3, "%d servo gates between read gates", between);
    for (k = 0; k < 5; k++)
        expect_decoded(&w[k], k, 400 * k - 900, 37 * k, 0);
    printf("interleaved: %d wedges, %d between read fragments\n", sc.wedges, between);
}

/* ---------------------------------------------------------------------------
 * Unit testbench generator through the model's decoder
 * ------------------------------------------------------------------------- */
static void generator(void)
{
    static const int bits[4] = {12, 1, 16, 7};
    static const int flags[6] = {1, 5, 9, 13, 3, 0};
    static int samples[4096];
    void *gen = sv_gen_new(5);
    kkp_sv_regs_t regs = {KKP_SV_SAM_RESET,   KKP_SV_WIN_RESET, KKP_SV_FMT_RESET,
                          KKP_SV_BURST_RESET, KKP_SV_RRO_RESET, KKP_SV_RWIN_RESET,
                          KKP_SV_RMARK_RESET};
    kkp_sv_fmt_t fmt;
    kkp_sv_demod_t d;
    int decoded = 0;
    int b;
    int f;
    int n;

    for (b = 0; b < 4; b++) {
        for (f = 0; f < 6; f++) {
            int low = -(1 << (bits[b] - 1));
            int read = f & 1 ? low : low + 1;
            int write = -1 - low - (f & 1);
            int want = (flags[f] >> 2) & 3;

            regs.rro = rro_reg(1, bits[b], 1200);
            kkp_sv_fields(&regs, &fmt);
            sv_gen_rro(gen, flags[f], 0xE4, bits[b], read, write, f == 3 ? 0.1 : 1.0);
            sv_gen_wedge(gen, 32, 36, 0x46F8, 1, 16, 273, 64, 80, 16, 1000 + f, 0.0, 90.0, 1.0, 1.5,
                         2.0, 0.1 * f, 2.5);
            for (n = 0; n < 4096; n++)
                samples[n] = sv_gen_sample(gen, n);
            kkp_sv_demod(samples, 4096, 8, &fmt, &d);
            CHECK(d.found && d.track == (uint32_t)(1000 + f), "B %d flags %d: track %u", bits[b],
                  flags[f], d.track);
            if (!(flags[f] & 1) || (flags[f] & 2)) {
                CHECK(d.rro_outcome == KKP_SV_RRO_NO_MARK, "B %d flags %d: outcome %d", bits[b],
                      flags[f], d.rro_outcome);
                continue;
            }
            CHECK(d.rro_outcome == KKP_SV_RRO_DECODED && d.rro_read == read && d.rro_write == write,
                  "B %d flags %d: outcome %d, values %d %d, recorded %d %d", bits[b], flags[f],
                  d.rro_outcome, d.rro_read, d.rro_write, read, write);
            CHECK((d.rro_flags >> 2) == want, "B %d flags %d: parity flags %d", bits[b], flags[f],
                  d.rro_flags >> 2);
            CHECK(((d.rro_flags >> 1) & 1) == (f == 3), "B %d flags %d: confidence %d", bits[b],
                  flags[f], d.rro_confidence);
            decoded++;
        }
    }
    CHECK(decoded == 16, "%d generator wedges decoded", decoded);
    sv_gen_free(gen);
}

/* ---------------------------------------------------------------------------
 * PES words alike with the fields on and off
 * ------------------------------------------------------------------------- */
static void pes_alike(int small)
{
    static script_t on;
    static script_t off;
    static wedge_t a[MAX_WEDGES];
    static wedge_t b[MAX_WEDGES];
    int k;

    script_init(&on);
    script_init(&off);
    line(&on, "channel noise=off");
    line(&off, "channel noise=off");
    reg(&on, 4, rro_reg(1, 12, 1200));
    for (k = 0; k < 8; k++) {
        servo(&on, "servo wedge=%d track=%d pos=%.2f", k, 900 + k, 0.1 * k - 0.4);
        servo(&off, "servo wedge=%d track=%d pos=%.2f", k, 900 + k, 0.1 * k - 0.4);
    }
    play(small, &on, a);
    play(small, &off, b);
    for (k = 0; k < 8; k++) {
        CHECK(a[k].pes == b[k].pes, "wedge %d: PES word %016llx with the fields on, %016llx off", k,
              a[k].pes, b[k].pes);
        CHECK(a[k].pes_due - a[k].rise == b[k].pes_due - b[k].rise, "wedge %d: PES timing", k);
        CHECK(a[k].words == 2 && b[k].words == 1, "wedge %d: %d and %d words", k, a[k].words,
              b[k].words);
    }
}

int main(int argc, char **argv)
{
    int small;

    (void)argc;
    (void)argv;
    fields();
    syntax();
    generator();
    interleaved();
    for (small = 0; small < 2; small++) {
        values(small, 12, 0);
        values(small, 12, 1);
        values(small, 1, 1);
        values(small, 16, 1);
        values(small, 5, 1);
        faults(small);
        gate_fall(small);
        latched(small);
        weak(small);
        low_snr(small);
        pes_alike(small);
    }
    CHECK(own_latency >= 10 && behind_pes >= 10,
          "%d RRO words timed by their own latency, %d right behind their PES word", own_latency,
          behind_pes);
    printf("%d RRO words timed by their own latency, %d right behind their PES word\n",
           own_latency, behind_pes);
    return test_finish("model_rro");
}
