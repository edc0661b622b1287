/* ============================================================================
 * model_servo.c : servo wedge channel and demodulator prediction
 * ============================================================================ */
#include <math.h>

#include "kkp_mdl_servo.h"
#include "kkp_model.h"
#include "model_test.h"

typedef struct {
    long long word;
    int       found;
    long long named;
    long long due;
    int       track;
    double    pos;
} wedge_t;

static int track_of(long long word)
{
    return (int)((word >> 32) & 0xFFFF);
}

static double pes_of(long long word)
{
    return (short)((word >> 16) & 0xFFFF) / 4096.0;
}

static int conf_of(long long word)
{
    return (int)((word >> 8) & 0xFF);
}

/* Plays a script on a fresh model and collects its servo words. Returns the
 * number of words, and counts servo gates that rose between read gates. */
static int play(int small, const char *const *lines, wedge_t *out, int most, int *between)
{
    void *m = kkp_model_new(small ? 1 : 2, small ? 4 : 8, small ? 2 : 4);
    unsigned int adc[4];
    long long mask;
    long long cycles = 0;
    int gates;
    int before = 0;
    int pending = 0;
    int read_seen = 0;
    int count = 0;
    int k;

    *between = 0;
    for (k = 0; lines[k]; k++)
        CHECK(kkp_model_line(m, lines[k]) == 0, "'%s': %s", lines[k], kkp_model_error(m));
    while (cycles < 3000000 && (kkp_model_step(m, 1000, adc, &gates) || cycles % 1000 != 0)) {
        cycles++;
        if ((gates & KKP_GATE_SERVO) && !(before & KKP_GATE_SERVO))
            pending++;
        if ((gates & KKP_GATE_RD) && !(before & KKP_GATE_RD)) {
            *between += read_seen ? pending : 0;
            pending = 0;
            read_seen = 1;
        }
        CHECK(!((gates & KKP_GATE_SERVO) && (gates & (KKP_GATE_RD | KKP_GATE_WR))),
              "servo gate with a read or write gate in cycle %lld", cycles);
        before = gates;
    }
    while (count < most && kkp_model_exp_servo(m, &out[count].word, &mask) == 1) {
        CHECK(mask == -1ll, "servo word %d mask %016llx", count, mask);
        CHECK(kkp_model_servo_wedge(m, &out[count].found, &out[count].named, &out[count].due,
                                    &k, &out[count].track, &out[count].pos) == 1,
              "no timing for servo word %d", count);
        CHECK(((out[count].word >> 48) & 0xFFFF) == k, "word %d of wedge %lld, timing of %d",
              count, (out[count].word >> 48) & 0xFFFF, k);
        count++;
    }
    kkp_model_free(m);
    return count;
}

/* ---------------------------------------------------------------------------
 * Tables and register fields
 * ------------------------------------------------------------------------- */
static void tables(void)
{
    kkp_sv_regs_t regs = {KKP_SV_SAM_RESET,   KKP_SV_WIN_RESET, KKP_SV_FMT_RESET,
                          KKP_SV_BURST_RESET, KKP_SV_RRO_RESET, KKP_SV_RWIN_RESET,
                          KKP_SV_RMARK_RESET};
    kkp_sv_fmt_t fmt;

    kkp_sv_fields(&regs, &fmt);
    CHECK(fmt.pattern == 0x46F8 && fmt.threshold == 2400, "SV_SAM %04x %d", fmt.pattern,
          fmt.threshold);
    CHECK(fmt.start == 383 && fmt.end == 511, "SV_WIN %d %d", fmt.start, fmt.end);
    CHECK(fmt.gray_bits == 16 && fmt.period == 16 && fmt.step == 2 && fmt.conf_thr == 4 &&
          fmt.gain == 16, "SV_FMT %d %d %d %d %d", fmt.gray_bits, fmt.period, fmt.step,
          fmt.conf_thr, fmt.gain);
    CHECK(fmt.offset == 273 && fmt.length == 64 && fmt.spacing == 80, "SV_BURST %d %d %d",
          fmt.offset, fmt.length, fmt.spacing);
    regs.fmt = 0x1F;
    kkp_sv_fields(&regs, &fmt);
    CHECK(fmt.gray_bits == 16, "GRAY_BITS 31 taken as %d", fmt.gray_bits);
}

/* A tone of known amplitude in every burst gives the PES of the chapter's
 * formula in real arithmetic, within the rounding of the table and the
 * eight CORDIC steps. */
static void synthetic(void)
{
    static int samples[1200];
    static int level[1200];
    kkp_sv_regs_t regs = {KKP_SV_SAM_RESET,   KKP_SV_WIN_RESET, KKP_SV_FMT_RESET,
                          KKP_SV_BURST_RESET, KKP_SV_RRO_RESET, KKP_SV_RWIN_RESET,
                          KKP_SV_RMARK_RESET};
    kkp_sv_fmt_t fmt;
    kkp_sv_demod_t d;
    const double amplitude[4][4] = {
        {40, 40, 80, 0}, {60, 20, 40, 40}, {70, 10, 20, 60}, {10, 70, 60, 20}};
    int set;
    int k;
    int n;

    kkp_sv_fields(&regs, &fmt);
    for (set = 0; set < 4; set++) {
        double a[4];
        double nn;
        double mm;
        double s;
        double want;

        /* preamble, mark and the Gray code of track 0 (all zeros) as ideal
         * pulses of 96 on the sample after each transition */
        for (n = 0; n < 1200; n++)
            level[n] = -1;
        for (n = 32; n < 704; n++) {
            int symbol = (n - 32) / 8;
            int one;

            if (symbol < 36)
                one = 1;
            else if (symbol < 52)
                one = (0x46F8 >> (15 - (symbol - 36))) & 1;
            else
                one = (symbol - 52) & 1;
            level[n] = (((n - 32) % 8 < 4) == (one != 0)) ? 1 : -1;
        }
        for (n = 0; n < 1200; n++)
            samples[n] = 48 * (level[n] - (n > 0 ? level[n - 1] : -1));
        /* The correlation peak of ideal pulses lies half way between two
         * samples, so the mark's sample is found first and the bursts are
         * placed behind it. */
        kkp_sv_demod(samples, 1200, 8, &fmt, &d);
        CHECK(d.found && d.mark >= 446 && d.mark <= 448, "set %d: mark %d", set, d.mark);
        for (k = 0; k < 4; k++)
            for (n = 0; n < 64; n++)
                samples[d.mark + 273 + 80 * k + n] =
                    (int)lround(amplitude[set][k] * cos(6.283185307179586 * n / 16.0 + 0.3 * k));
        kkp_sv_demod(samples, 1200, 8, &fmt, &d);
        CHECK(d.track == 0 && d.confidence > 0, "set %d: track %u, confidence %d", set, d.track,
              d.confidence);
        for (k = 0; k < 4; k++) {
            /* a tone of amplitude A gives 32 A 127 at the bin, times the CORDIC gain */
            a[k] = amplitude[set][k] * 32.0 * 127.0 * 1.6468;
            CHECK(fabs((double)d.amplitude[k] - a[k]) < 0.01 * a[k] + 2000.0,
                  "set %d burst %d: amplitude %lld, about %.0f", set, k, d.amplitude[k], a[k]);
        }
        nn = a[0] - a[1];
        mm = a[2] - a[3];
        s = a[0] + a[1] + a[2] + a[3];
        if (fabs(nn) <= fabs(mm))
            want = 4096.0 * nn / s;
        else
            want = (nn < 0 ? -1.0 : 1.0) * (2048.0 - (mm < 0 ? -1.0 : 1.0) * 4096.0 * fabs(mm) / s);
        CHECK(fabs(d.pes - want) < 24.0, "set %d: pes %d, real arithmetic %.1f", set, d.pes, want);
        CHECK(d.named == d.mark + 576, "set %d: last burst sample %d, mark %d", set, d.named,
              d.mark);
    }
}

/* ---------------------------------------------------------------------------
 * Recorded wedges
 * ------------------------------------------------------------------------- */
static void sweep(int small, int noise)
{
    static char text[40][96];
    const char *lines[42];
    wedge_t w[40];
    int between;
    int count;
    int k;

    lines[0] = noise ? "channel seed=11" : "channel noise=off";
    for (k = 0; k < 34; k++) {
        int track = k < 17 ? 2468 : 1357;
        double pos = -0.5 + (k % 17) / 16.0;

        snprintf(text[k], sizeof text[k], "servo wedge=%d track=%d pos=%.4f", k, track, pos);
        lines[k + 1] = text[k];
    }
    lines[35] = NULL;
    count = play(small, lines, w, 40, &between);
    CHECK(count == 34, "%d servo words", count);
    for (k = 0; k < count; k++) {
        double truth = w[k].track + w[k].pos - track_of(w[k].word);
        int inner = fabs(w[k].pos) < (noise ? 0.4 : 0.45);

        CHECK(w[k].found && (w[k].word & 1) == 0, "wedge %d: mark missing", k);
        CHECK(!inner || track_of(w[k].word) == w[k].track, "wedge %d: track %d of %d", k,
              track_of(w[k].word), w[k].track);
        CHECK(fabs(pes_of(w[k].word) - truth) < (noise ? 0.06 : 0.02),
              "wedge %d: pes %.4f at %.4f", k, pes_of(w[k].word), truth);
        CHECK(w[k].due == w[k].named + KKP_SV_LAT_FOUND, "wedge %d: due %lld, named %lld", k,
              w[k].due, w[k].named);
        if (!noise && fabs(w[k].pos) < 0.01)
            CHECK(conf_of(w[k].word) >= 12, "wedge %d: confidence %d on track", k,
                  conf_of(w[k].word));
        if (!noise && fabs(fabs(w[k].pos) - 0.5) < 0.01)
            CHECK(conf_of(w[k].word) <= 4 && (w[k].word & 2), "wedge %d: confidence %d between tracks", k,
                  conf_of(w[k].word));
    }
    printf("sweep %s build, noise %s: %d wedges\n", small ? "small" : "large", noise ? "on" : "off",
           count);
}

static void missing_mark(int small)
{
    const char *lines[] = {"channel seed=12", "servo wedge=5 track=9 mark=off",
                           "servo wedge=6 track=9 pos=0.2", NULL};
    wedge_t w[4];
    int between;
    int count = play(small, lines, w, 4, &between);

    CHECK(count == 2, "%d servo words", count);
    CHECK(w[0].word == ((5ll << 48) | 1) && !w[0].found, "mark off gives %016llx", w[0].word);
    CHECK(w[0].due == w[0].named + KKP_SV_LAT_MISSING, "missing mark: due %lld named %lld",
          w[0].due, w[0].named);
    CHECK(w[1].found && track_of(w[1].word) == 9, "wedge after it: %016llx", w[1].word);
}

/* Eight Gray bits through SV_FMT, and a window that never holds the mark */
static void registers(void)
{
    const char *lines[] = {"channel noise=off", "reg 0x078=0x10040108",
                           "servo wedge=1 track=0xA5", "reg 0x074=0x00ff00e0",
                           "servo wedge=2 track=3", NULL};
    wedge_t w[4];
    int between;
    int count = play(0, lines, w, 4, &between);

    CHECK(count == 2, "%d servo words", count);
    CHECK(w[0].found && track_of(w[0].word) == 0xA5, "eight Gray bits: track %x",
          track_of(w[0].word));
    CHECK(!w[1].found && w[1].word == ((2ll << 48) | 1), "window 224 to 255: %016llx",
          w[1].word);
}

/* Servo wedges in the windows of a read, and the read still decoded */
static void interleaved(void)
{
    const char *lines[] = {
        "reg 0x040=0x2bc", "reg 0x044=0x1020", "reg 0x048=0x2002", "reg 0x04c=0xa028096",
        "reg 0x050=0x69523", "reg 0x060=0x300000", "reg 0x05c=4",
        "channel seed=13 wedges=1",
        "zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 "
        "seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,"
        "-0.0003,-0.0091",
        "read zone=14 count=3 split=1@1000 lba=7",
        "servo wedge=31 track=40 pos=0.1", "servo wedge=32 track=41 pos=-0.1",
        "servo wedge=33 track=42", "servo wedge=34 track=43", "servo wedge=35 track=44", NULL};
    wedge_t w[8];
    int between;
    int count = play(0, lines, w, 8, &between);
    int k;

    CHECK(count == 5, "%d servo words", count);
    CHECK(between == 3, "%d servo gates between read gates", between);
    for (k = 0; k < count; k++)
        CHECK(w[k].found && track_of(w[k].word) == 40 + k, "wedge %d: %016llx", k, w[k].word);
}

int main(int argc, char **argv)
{
    (void)argc;
    (void)argv;
    tables();
    synthetic();
    sweep(0, 0);
    sweep(1, 0);
    sweep(0, 1);
    sweep(1, 1);
    missing_mark(0);
    missing_mark(1);
    registers();
    interleaved();
    return test_finish("model_servo");
}
