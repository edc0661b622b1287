/* ============================================================================
 * model_acq_case.h : acquisition estimator cases on synthetic preambles
 * ============================================================================ */
#ifndef MODEL_ACQ_CASE_H
#define MODEL_ACQ_CASE_H

#include <math.h>

#include "kkp_mdl_read.h"
#include "model_test.h"

#define PI 3.14159265358979323846

typedef struct {
    const char *name;
    double ratio;      /* bauds per sample, zone step */
    double offset;     /* relative error of the samples per baud */
    int    lead;       /* bauds of silence before the preamble */
    int    pre_len;    /* bauds of preamble, silence after it, 0 endless */
    double shift;      /* turns the pattern moves by after pre_len, 0 silence */
    int    spike_win;  /* window whose samples 8 to 15 carry an asperity on
                        * reader 0, so it and the window before are flagged,
                        * -1 none */
    int    spike_win2; /* second such window, -1 none */
    int    late_step;  /* step set this many cycles before the gate, 0 early */
    int    first;      /* expected anchor and phase window, -1 none */
    int    last;
    int    dropped;    /* expected outlier, -1 none */
    int    loads;      /* gain and DC loads expected */
    int    spike_both; /* the asperities also reach reader 1 */
    int    lead_reader; /* expected lead reader */
    int    own_loads;   /* the other reader loads from its own clean windows */
    int    skew;        /* reader 1's lag in 1/64 baud, also written to SKEW */
    double centre_tol;  /* bit-centre tolerance in bauds, 0 for 0.06 */
} acq_case_t;

static const double AMP = 40.0;
static const double DC = 10.0;
static const double PHASE = 0.3; /* turns */
static const int PREF = 128;

static int64_t window_start(int64_t step, int k)
{
    return (16 * k * step + (1ll << 22) - 1) >> 22;
}

static void run_case(const acq_case_t *c)
{
    rd_chain_t *rd = rd_new(2, 8);
    rd_cfg_t cfg;
    rd_acq_t acq;
    int64_t step = (int64_t)floor(4194304.0 / c->ratio + 0.5);
    double t_true = 1.0 / c->ratio * (1.0 + c->offset); /* samples per baud */
    int64_t spike[2] = {-1, -1};
    int adc[RD_READERS][RD_LANES];
    int64_t start = 64 * 8; /* sample number of the fragment start */
    int cycle;

    memset(&cfg, 0, sizeof cfg);
    cfg.ta_thr = 600;
    cfg.ta_guard = 0;
    cfg.fe_cfg = (uint32_t)PREF << 16;
    cfg.zone[0] = (uint32_t)step;
    cfg.skew = (uint32_t)c->skew & 0x1FFu;
    if (c->spike_win >= 0)
        spike[0] = window_start(step, c->spike_win) + 8;
    if (c->spike_win2 >= 0)
        spike[1] = window_start(step, c->spike_win2) + 8;

    for (cycle = 0; cycle < 150; cycle++) {
        int gate = cycle >= 64;
        int r;
        int l;

        /* step from the zone entry, late cases change it shortly before */
        cfg.zone[0] = (uint32_t)((c->late_step && cycle < 64 - c->late_step) ? step + 1 : step);
        for (r = 0; r < 2; r++) {
            for (l = 0; l < 8; l++) {
                int64_t n = (int64_t)cycle * 8 + l - start;
                double t = (double)n - (c->lead + (r ? c->skew / 64.0 : 0.0)) * t_true;
                double v = DC;
                int s;

                if (n >= 0 && t >= 0.0 && (c->pre_len == 0 || t < c->pre_len * t_true))
                    v += AMP * cos(2.0 * PI * (t / (4.0 * t_true) + PHASE));
                else if (n >= 0 && t >= 0.0 && c->shift != 0.0)
                    v += AMP * cos(2.0 * PI * (t / (4.0 * t_true) + PHASE + c->shift));
                for (s = 0; s < 2; s++)
                    if ((r == 0 || c->spike_both) && spike[s] >= 0 && n >= spike[s] &&
                        n < spike[s] + 8)
                        v = 120.0;
                adc[r][l] = (int)floor(v + 0.5);
            }
        }
        rd_cycle(rd, &cfg, adc, gate, 1);
    }
    rd_acq(rd, &acq);

    CHECK(acq.done, "%s: estimate not complete", c->name);
    CHECK(acq.first == c->first && acq.last == c->last, "%s: set %d..%d (0x%03x), expected %d..%d",
          c->name, acq.first, acq.last, acq.set, c->first, c->last);
    CHECK(acq.lead == c->lead_reader, "%s: reader %d leads, expected %d", c->name, acq.lead,
          c->lead_reader);
    if (c->lead_reader && !c->own_loads)
        CHECK(!acq.dc_ok[0] && !acq.gain_ok[0], "%s: loads valid for the flagged reader 0",
              c->name);
    CHECK(acq.dropped == c->dropped, "%s: window %d dropped, expected %d", c->name, acq.dropped,
          c->dropped);
    if (!c->loads)
        CHECK(!acq.dc_ok[0] && !acq.dc_ok[1] && !acq.gain_ok[0] && !acq.gain_ok[1],
              "%s: loads valid with windows 4 and 6 flagged", c->name);
    if (c->first < 0) {
        CHECK(acq.pos == 3 * (1ll << 22) && acq.integ_load == 0 && acq.s_load == step,
              "%s: nominal position and step expected", c->name);
    } else {
        double s_true = t_true * 4194304.0;
        double p = (double)acq.pos / 4194304.0 - 3.0;
        double turns = (p - c->lead * t_true) / (4.0 * t_true) + PHASE;
        double frac = 4.0 * (turns - floor(turns)); /* bauds within the 4-baud period */
        double centre = frac - floor(frac);         /* bit centres at half a baud */
        int r;

        for (r = c->own_loads ? 0 : c->lead_reader; r < 2 && c->loads; r++) {
            double gain = acq.gain[r] / 4096.0 * 4.0 * AMP;

            CHECK(acq.dc_ok[r] && fabs(acq.dc[r] / 64.0 - DC) <= 2.0,
                  "%s: reader %d DC %.2f, expected %.1f", c->name, r, acq.dc[r] / 64.0, DC);
            CHECK(acq.gain_ok[r] && fabs(gain / PREF - 1.0) < 0.05,
                  "%s: reader %d gain maps the preamble to %.1f, expected %d", c->name, r,
                  gain, PREF);
        }
        if (c->last > c->first) {
            CHECK(fabs(acq.s_load - s_true) < 2.0e-4 * s_true,
                  "%s: loaded step %lld, true %.0f (zone %lld)", c->name, (long long)acq.s_load,
                  s_true, (long long)step);
        } else {
            CHECK(acq.integ_load == 0 && acq.s_load == step, "%s: one-window run moved the step",
                  c->name);
        }
        /* the grid is counted back with the zone's ratio, so it can start a baud late */
        CHECK(p >= 0.0 && p < 2.0 * acq.s_load / 4194304.0,
              "%s: position %.3f outside the first two bauds", c->name, p);
        CHECK(fabs(centre - 0.5) < (c->centre_tol > 0.0 ? c->centre_tol : 0.06),
              "%s: position %.3f samples is %.3f baud from a bit centre", c->name, p,
              centre - 0.5);
        printf("%s: set 0x%03x, step %lld (true %.0f), position %.3f samples, "
               "centre error %.3f baud, gain %d, dc %d\n",
               c->name, acq.set, (long long)acq.s_load, s_true, p, centre - 0.5,
               acq.gain[0], acq.dc[0]);
    }
    rd_free(rd);
}

#endif
