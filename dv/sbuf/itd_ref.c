/* ============================================================================
 * itd_ref.c : iterative detector feed reference for the unit testbench
 * ============================================================================ */

/* The detector reference and its channel source are taken whole, so that the
 * fragment arrays can be filled with stored samples and priors. */
#include "../sdet/sdet_ref.c"

#ifdef __cplusplus
extern "C" {
#endif

#define CW_BITS   36864
#define COLS      96
#define ROWS      384
#define SM2_AT    1024
#define MARK_BITS 32
#define SLACK     304
#define FRAGS     2

/* ---------------------------------------------------------------------------
 * Job
 * ------------------------------------------------------------------------- */
enum {
    F_TGT, F_ALIGN0, F_ALIGN1, F_LEN0, F_LEN1, F_SPLIT, F_BYTES, F_FIELDS
};

static int job[F_FIELDS];
static int fr_bits[FRAGS];
static int fr_first[FRAGS];
static int fr_len[FRAGS];
static int fr_align[FRAGS];
static int fr_smp[FRAGS][MAXN];
static int fr_era[FRAGS][MAXN];
static int fr_prior[FRAGS][MAXN];
static int fr_llr[FRAGS][MAXN];
static int fr_obs[FRAGS][MAXN];
static int region[CW_BITS];
static int expect[CW_BITS];
static int placed[COLS];

int itd_get(int field) { return job[field]; }
int itd_smp(int f, int b) { return fr_smp[f][b]; }
int itd_era(int f, int b) { return fr_era[f][b]; }
int itd_prior(int f, int b) { return fr_prior[f][b]; }
int itd_llr(int f, int b) { return fr_llr[f][b]; }
int itd_expect(int col, int row) { return expect[col * ROWS + row]; }
int itd_placed(int col) { return placed[col]; }
void itd_region(int col, int row, int value) { region[col * ROWS + row] = value; }
void itd_obs(int f, int b, int llr) { if (f < FRAGS && b < MAXN) fr_obs[f][b] = llr; }

/* Codeword position of baud b of fragment f, -1 when it has none */
static int place(int f, int b)
{
    int d = b - fr_align[f];

    if (d < 0)
        return -1;
    if (d < SM2_AT)
        return fr_first[f] + d;
    if (d < SM2_AT + MARK_BITS)
        return -1;
    if (d < fr_bits[f] + MARK_BITS)
        return fr_first[f] + d - MARK_BITS;
    return -1;
}

int itd_place(int f, int b) { return place(f, b); }

/* Random sector: geometry, stored samples of each fragment. kind 0 is
 * anything, 1 full fragments only, 2 truncated fragments only, 3 a split
 * sector with nothing stored for fragment 0, 4 an unsplit sector with
 * nothing stored. */
void itd_job_new(int kind, int lanes)
{
    int frags;
    double sigma = 2.0 + sdet_rand(10);
    int tgts[3] = {0x102030, 0x0c2818, 0xf83020};

    (void)lanes;
    job[F_TGT] = tgts[sdet_rand(3)];
    job[F_SPLIT] = kind == 3 || (kind != 4 && sdet_rand(5) < 2);
    job[F_BYTES] = 256 + sdet_rand(4097);
    switch (sdet_rand(6)) {
    case 0: job[F_BYTES] = 48 * (6 + sdet_rand(85)); break;
    case 1: job[F_BYTES] = 48 * (5 + sdet_rand(85)) + 47; break;
    default: break;
    }
    if (!job[F_SPLIT])
        job[F_BYTES] = 0;
    frags = job[F_SPLIT] ? 2 : 1;

    for (int f = 0; f < FRAGS; f++) {
        int cap;
        int full;

        fr_bits[f] = !job[F_SPLIT] ? CW_BITS : (f == 0 ? 8 * job[F_BYTES] : CW_BITS - 8 * job[F_BYTES]);
        fr_first[f] = (job[F_SPLIT] && f == 1) ? 8 * job[F_BYTES] : 0;
        cap = fr_bits[f] + SLACK;
        fr_align[f] = 160 + sdet_rand(110);
        if (sdet_rand(8) == 0)
            fr_align[f] = sdet_rand(24);
        full = fr_align[f] + fr_bits[f] + MARK_BITS + 16 + sdet_rand(40);
        if (full > cap)
            full = cap;
        if (f >= frags) {
            fr_len[f] = 0;
            fr_align[f] = 0;
        } else if (kind == 1 || (kind == 0 && sdet_rand(3) != 0)) {
            fr_len[f] = full;
        } else {
            fr_len[f] = 1 + sdet_rand(full);
            if (sdet_rand(6) == 0)
                fr_len[f] = 1 + sdet_rand(fr_align[f] + 1);
        }
        if (fr_len[f] > 0) {
            sdet_frag_new(fr_len[f], job[F_TGT], sigma, 0.0, sdet_rand(3), 0);
            for (int b = 0; b < fr_len[f]; b++) {
                fr_smp[f][b] = frag_smp[b];
                fr_era[f][b] = frag_era[b];
            }
        }
    }
    /* now and then nothing stored for fragment 0 */
    if (kind >= 3 || (kind == 0 && sdet_rand(8) == 0))
        fr_len[0] = 0;
    job[F_ALIGN0] = fr_align[0];
    job[F_ALIGN1] = fr_align[1];
    job[F_LEN0] = fr_len[0];
    job[F_LEN1] = fr_len[1];
}

/* Priors from the region, then the detector on each fragment */
void itd_prepare(void)
{
    for (int f = 0; f < FRAGS; f++) {
        if (fr_len[f] == 0)
            continue;
        for (int b = 0; b < fr_len[f]; b++) {
            int q = place(f, b);
            fr_prior[f][b] = q < 0 ? 0 : region[q];
            fr_obs[f][b] = 0;
        }
        frag_n = fr_len[f];
        for (int b = 0; b < fr_len[f]; b++) {
            frag_smp[b] = fr_smp[f][b];
            frag_era[b] = fr_era[f][b];
            frag_prior[b] = fr_prior[f][b];
        }
        sdet_ref_run(job[F_TGT]);
        for (int b = 0; b < fr_len[f]; b++)
            fr_llr[f][b] = frag_llr[b];
    }
}

/* Columns after the pass, from the reference LLRs (observed 0) or from the
 * LLRs that the detector returned (observed 1) */
void itd_finish(int observed)
{
    memset(expect, 0, sizeof expect);
    memset(placed, 0, sizeof placed);
    for (int f = 0; f < FRAGS; f++) {
        for (int b = 0; b < fr_len[f]; b++) {
            int q = place(f, b);
            if (q < 0)
                continue;
            expect[q] = observed ? fr_obs[f][b] : fr_llr[f][b];
            placed[q / ROWS] = 1;
        }
    }
}

#ifdef __cplusplus
}
#endif
