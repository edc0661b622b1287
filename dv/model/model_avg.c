/* ============================================================================
 * model_avg.c : soft averaging of the reference model
 * ============================================================================ */
#include <math.h>

#include "kkp_mdl.h"
#include "kkp_mdl_iter.h"
#include "kkp_model.h"
#include "model_test.h"

#define MAX_CYCLES 3000000
#define MAX_SECTORS 32

/* ---------------------------------------------------------------------------
 * Reference store, kept apart from the model's
 * ------------------------------------------------------------------------- */
typedef struct {
    int       sum[KKP_CW_BITS];
    long long lba;
    int       reads;
} ref_t;

typedef struct {
    void       *m;
    const char *root;
    int         commands;
    int         clears;
    ref_t       ref;
    kkp_code_t  code;
    int         count[MAX_SECTORS];  /* final count reported, -1 none */
    int         forced[MAX_SECTORS];
    int         tuser[MAX_SECTORS];  /* expected tuser of each capture sector */
    uint64_t    last_beats[KKP_BEATS];
    long long   last_word;
    long long   stat_words[8];      /* first status words drained */
    long long   words[4];           /* APB reads of the last "avg stat" */
    int         nwords;
    long long   held_empty;         /* write empty held behind a keep step, -1 none */
    int         writeouts[5];       /* write-outs checked, by shift */
} bench_t;

static int reference_shift(int reads)
{
    int n = reads + 1;
    int s = 0;

    if (reads == 0)
        return 0;
    while ((1 << s) < n)
        s++;
    return s;
}

static int reference_combine(int sum, int llr, int shift)
{
    double r;

    if (shift == 0)
        return llr;
    r = floor(((double)(sum + llr) + ldexp(1.0, shift - 1)) / ldexp(1.0, shift));
    return r > 31.0 ? 31 : r < -31.0 ? -31 : (int)r;
}

static int clamp31(int value)
{
    return value > 31 ? 31 : value < -31 ? -31 : value;
}

static void unpack(const unsigned int *data, int width, int *values)
{
    int r;

    for (r = 0; r < KKP_Z; r++) {
        int v = 0;
        int bit;

        for (bit = 0; bit < width; bit++)
            v |= (int)((data[(width * r + bit) / 32] >> ((width * r + bit) % 32)) & 1u) << bit;
        values[r] = v >= (1 << (width - 1)) ? v - (1 << width) : v;
    }
}

/* A whole pass's LLRs of one kind: 0 load, 1 chan, 2 ext */
static int pass_llr(void *m, long long sector, int pass, int which, int *llr)
{
    unsigned int data[KKP_COL_WORDS];
    int k;

    for (k = 0; k < KKP_COLS; k++) {
        int rc = which == 0   ? kkp_model_avg_load(m, sector, pass, k, data)
                 : which == 1 ? kkp_model_avg_chan(m, sector, pass, k, data)
                              : kkp_model_avg_ext(m, sector, pass, k, data);

        if (rc != 1)
            return rc;
        unpack(data, 6, llr + KKP_Z * k);
    }
    return 1;
}

/* ---------------------------------------------------------------------------
 * Bench
 * ------------------------------------------------------------------------- */
static void feed(bench_t *b, const char *line)
{
    CHECK(kkp_model_line(b->m, line) == 0, "line '%s' rejected: %s", line, kkp_model_error(b->m));
}

/* Take every action queued, and count commands and clears */
static void actions(bench_t *b, long long *reads, int *nreads)
{
    int kind;
    long long a;
    long long v;

    while (kkp_model_next(b->m, &kind, &a, &v)) {
        if (kind == KKP_ACT_CMD && ((unsigned long long)a >> 60) != 0)
            b->commands++;
        if (kind == KKP_ACT_APB_WRITE && a == 0x008 && (v & 8))
            b->clears++;
        if (kind == KKP_ACT_APB_READ && reads && *nreads < 4)
            reads[(*nreads)++] = v;
    }
}

/* Play the time line of every command fed */
static void play(bench_t *b)
{
    unsigned int adc[4];
    int gates;
    int flush = 0;
    long long cycles = 0;

    actions(b, NULL, NULL);
    while (cycles < MAX_CYCLES && (kkp_model_step(b->m, b->commands, adc, &gates) || flush++ < 600))
        cycles++;
    CHECK(cycles < MAX_CYCLES, "time line did not end");
}

static void bench_start(bench_t *b, const char *root)
{
    char path[1024];
    char error[256];

    memset(b, 0, sizeof *b);
    memset(b->count, -1, sizeof b->count);
    b->held_empty = -1;
    b->root = root;
    b->m = kkp_model_new(2, 8, 4);
    CHECK(b->m != NULL, "no model");
    CHECK(kkp_code_load(&b->code, error, sizeof error) == 0, "code: %s", error);
    kkp_model_watch(b->m, 0);
    snprintf(path, sizeof path, "%s/dv/tests/cases/tb_setup.cmd", root);
    CHECK(kkp_model_file(b->m, path) == 0, "setup rejected");
}

static void bench_stop(bench_t *b)
{
    kkp_model_free(b->m);
    b->m = NULL;
}

/* Feed a line of register reads and take their predictions */
static void stat_read(bench_t *b)
{
    feed(b, "avg stat");
    b->nwords = 0;
    actions(b, b->words, &b->nwords);
    CHECK(b->nwords == 2, "avg stat gave %d reads", b->nwords);
}

static void bench_case(bench_t *b, const char *name)
{
    char path[1024];

    snprintf(path, sizeof path, "%s/dv/tests/cases/%s", b->root, name);
    CHECK(kkp_model_file(b->m, path) == 0, "case %s rejected", name);
}

/* Store of the model against the reference */
static void check_store(bench_t *b, const char *when)
{
    unsigned int data[KKP_STORE_WORDS];
    int values[KKP_Z];
    int reads;
    int pending;
    long long lba;
    int bad = 0;
    int k;
    int r;

    CHECK(kkp_model_avg_state(b->m, &reads, &lba, &pending) == 1, "%s: state", when);
    CHECK(reads == b->ref.reads, "%s: %d reads in the store, reference %d", when, reads,
          b->ref.reads);
    CHECK(lba == b->ref.lba, "%s: store LBA %lld, reference %lld", when, lba, b->ref.lba);
    if (b->ref.reads == 0)
        return;
    for (k = 0; k < KKP_COLS; k++) {
        CHECK(kkp_model_avg_store_col(b->m, k, data) == 1, "%s: column %d", when, k);
        unpack(data, 9, values);
        for (r = 0; r < KKP_Z; r++)
            bad += values[r] != b->ref.sum[KKP_Z * k + r];
    }
    CHECK(bad == 0, "%s: %d store sums differ", when, bad);
}

/* Reference sweep of a keep sector's streaming LLRs */
static void ref_sweep(bench_t *b, long long sector, long long lba)
{
    static int llr[KKP_CW_BITS];
    int fresh = b->ref.reads == 0 || b->ref.lba != lba;
    int n;

    CHECK(pass_llr(b->m, sector, 1, 1, llr) == 1, "sector %lld streaming LLRs", sector);
    for (n = 0; n < KKP_CW_BITS; n++)
        b->ref.sum[n] = (fresh ? 0 : b->ref.sum[n]) + llr[n];
    b->ref.lba = lba;
    b->ref.reads = fresh ? 1 : b->ref.reads + 1;
}

static void ref_empty(bench_t *b, long long lba)
{
    if (b->ref.reads > 0 && b->ref.lba == lba)
        b->ref.reads = 0;
}

/* Report a sector final after count global iterations */
static void final(bench_t *b, long long sector, int count, int forced)
{
    CHECK(kkp_model_avg_final(b->m, sector, count, forced) == 1, "final of sector %lld: %s",
          sector, kkp_model_error(b->m));
    b->count[sector] = count;
    b->forced[sector] = forced;
}

/* Load and write-out rules of every pass of a decoded sector */
static void check_passes(bench_t *b, long long sector, int passes, int shift)
{
    static int load[KKP_CW_BITS];
    static int chan[KKP_CW_BITS];
    static int ext[KKP_CW_BITS];
    static int8_t in[KKP_CW_BITS];
    static int8_t zero[KKP_CW_BITS];
    static kkp_dec_result_t dec;
    int keep;
    int avg;
    long long lba;
    int pass;
    int writeouts = 0;

    kkp_model_avg_info(b->m, sector, &keep, &avg, &lba);
    for (pass = 1; pass <= passes; pass++) {
        int bad_load = 0;
        int bad_ext = 0;
        int exact = 0;
        int n;

        CHECK(pass_llr(b->m, sector, pass, 0, load) == 1, "sector %lld pass %d loads", sector,
              pass);
        CHECK(pass_llr(b->m, sector, pass, 1, chan) == 1, "sector %lld pass %d slot LLRs",
              sector, pass);
        for (n = 0; n < KKP_CW_BITS; n++)
            bad_load += load[n] != reference_combine(shift ? b->ref.sum[n] : 0, chan[n], shift);
        CHECK(bad_load == 0, "sector %lld pass %d: %d loads differ from the combination", sector,
              pass, bad_load);

        /* the APP, from the same pass with a zero channel LLR where no clamp hides it */
        if (pass_llr(b->m, sector, pass, 2, ext) != 1)
            continue;
        writeouts++;
        for (n = 0; n < KKP_CW_BITS; n++)
            in[n] = (int8_t)load[n];
        kkp_ldpc_decode_own(&b->code, in, zero, 0, (uint32_t)lba, 4, &dec);
        for (n = 0; n < KKP_CW_BITS; n++) {
            if (dec.ext[n] >= 31 || dec.ext[n] <= -31)
                continue;
            exact++;
            bad_ext += ext[n] != clamp31(dec.ext[n] * (1 << shift) - chan[n]);
        }
        b->writeouts[shift]++;
        CHECK(exact > KKP_CW_BITS / 8 && bad_ext == 0,
              "sector %lld pass %d: %d write-outs differ from sat6((APP << %d) - L), %d checked",
              sector, pass, bad_ext, shift, exact);
    }
    CHECK(writeouts >= passes - 1, "sector %lld: %d write-outs in %d passes", sector, writeouts,
          passes);
}

/* One keep or avg sector reported as a testbench would, one at a time: kept,
 * first pass, final and store step. count -1 takes the unforced run. Returns
 * 1 when the sector converged. */
static int process(bench_t *b, long long sector, int count, int forced, int kept)
{
    long long lba;
    long long word;
    int keep = 0;
    int avg = 0;
    int used = 0;
    int reads = 0;
    int shift = 0;
    int passes = 0;
    int want_used;
    int ok;
    int aligned;
    int tuser;
    int rc;

    CHECK(kkp_model_avg_info(b->m, sector, &keep, &avg, &lba) == 1, "sector %lld info", sector);
    if (keep)
        CHECK(kkp_model_avg_kept(b->m, sector, kept) == 1, "kept %d of sector %lld: %s", kept,
              sector, kkp_model_error(b->m));
    want_used = avg && b->ref.reads > 0 && b->ref.lba == lba;
    if (avg && kkp_model_avg_sector(b->m, sector, &used, &reads, &shift) == 0)
        CHECK(kkp_model_avg_start(b->m, sector) == 1, "start of sector %lld: %s", sector,
              kkp_model_error(b->m));
    CHECK(kkp_model_avg_result(b->m, sector, 0, &word, &passes) == 1, "sector %lld result",
          sector);

    /* one fragment, so a sync failure leaves nothing aligned and no pass */
    aligned = !((word >> (48 + KKP_F_SYNCFAIL)) & 1);
    if (!aligned)
        want_used = 0;
    CHECK(kkp_model_avg_sector(b->m, sector, &used, &reads, &shift) == 1, "sector %lld averaging",
          sector);
    CHECK(used == want_used && reads == (!aligned ? 0 : want_used ? 1 + b->ref.reads : 1) &&
              shift == (want_used ? reference_shift(b->ref.reads) : 0),
          "sector %lld: used %d reads %d shift %d, store holds %d of LBA %lld", sector, used,
          reads, shift, b->ref.reads, b->ref.lba);
    check_passes(b, sector, passes, shift);

    if (count < 0)
        count = passes;
    CHECK(kkp_model_avg_result(b->m, sector, count, &word, &passes) == 1, "sector %lld result %d",
          sector, count);
    ok = (int)((word >> 59) & 1);
    final(b, sector, count, forced);

    tuser = (count == 0 ? 0 : used ? 1 + b->ref.reads : 1) | (used && count ? KKP_AVG_USED : 0);
    if (keep && ok) {
        ref_empty(b, lba);
    } else if (keep && kept && aligned) {
        rc = kkp_model_avg_sweep(b->m, lba);
        if (b->ref.reads == 8 && b->ref.lba == lba) {
            CHECK(rc == 2, "sector %lld: sweep gave %d, store full", sector, rc);
            tuser |= KKP_AVG_FULL;
        } else {
            CHECK(rc == 1, "sector %lld: sweep gave %d (%s)", sector, rc, kkp_model_error(b->m));
            ref_sweep(b, sector, lba);
            tuser |= KKP_AVG_UPDATED;
        }
    } else if (keep && !kept) {
        tuser |= KKP_AVG_BUSY;
    } else if (keep) {
        CHECK(kkp_model_avg_sweep(b->m, lba) == -1, "sweep of sector %lld with nothing aligned",
              sector);
    }
    if (keep && b->held_empty == lba) {
        ref_empty(b, lba);
        b->held_empty = -1;
    }
    check_store(b, "after a store step");
    b->tuser[sector] = tuser;
    printf("sector %lld: keep %d avg %d LBA %lld, %s after %d of %d iterations, flags 0x%03x, "
           "tuser 0x%02x, store %d reads of LBA %lld\n",
           sector, keep, avg, lba, ok ? "ok" : "failed", count, passes,
           (int)((word >> 48) & 0x3FF), tuser, b->ref.reads, b->ref.lba);
    return ok;
}

/* Status words, tuser and beats of count statuses, in order */
static void drain(bench_t *b, int count, const int *other_tuser)
{
    long long word;
    long long mask;
    int k;

    for (k = 0; k < count; k++) {
        long long id;
        long long beat;
        int budget;
        int passes;
        int user = -1;
        int want;
        int last;
        int known;
        int n;

        if (kkp_model_exp_read_info(b->m, &id, &budget, &passes) != 1) {
            CHECK(0, "status %d not known", k);
            return;
        }
        if (id >= 0 && id < MAX_SECTORS && b->count[id] >= 0)
            CHECK(kkp_model_exp_choose(b->m, b->count[id], b->forced[id]) == 1 &&
                      kkp_model_exp_choose(b->m, b->count[id], !b->forced[id]) == -1,
                  "status %d: choice against the final report", k);
        want = id >= 0 && id < MAX_SECTORS ? b->tuser[id] : other_tuser ? other_tuser[k] : 0;
        CHECK(kkp_model_exp_tuser(b->m, &user) == 1 && user == want,
              "status %d (sector %lld): tuser 0x%02x, expected 0x%02x", k, id, user, want);
        CHECK(kkp_model_exp_stat(b->m, &word, &mask) == 1, "status %d", k);
        b->last_word = word;
        if (k < 8)
            b->stat_words[k] = word;
        for (n = 0; ((unsigned long long)word >> 60) == KKP_ST_READ && n < KKP_BEATS; n++) {
            CHECK(kkp_model_exp_rdata(b->m, &beat, &last, &known) == 1, "status %d beat %d", k,
                  n);
            b->last_beats[n] = (uint64_t)beat;
        }
    }
    CHECK(kkp_model_exp_stat(b->m, &word, &mask) == 0, "status beyond the case");
}

/* ---------------------------------------------------------------------------
 * Rules
 * ------------------------------------------------------------------------- */
static void rules(void)
{
    static const int table[9] = {0, 1, 2, 2, 3, 3, 3, 3, 4};
    int reads;
    int shift;
    int sum;
    int llr;
    int bad = 0;
    int clamped = 0;

    for (reads = 0; reads <= 8; reads++)
        CHECK(it_shift(reads) == table[reads] && reference_shift(reads) == table[reads],
              "shift for %d reads: %d", reads, it_shift(reads));
    for (shift = 0; shift <= 4; shift++)
        for (sum = -256; sum <= 255; sum++)
            for (llr = -32; llr <= 31; llr++) {
                int got = it_combine(sum, llr, shift);

                bad += got != reference_combine(sum, llr, shift);
                clamped += shift > 0 && (got == 31 || got == -31);
            }
    CHECK(bad == 0, "%d combinations differ from the reference", bad);
    CHECK(clamped > 0, "no combination saturated");

    /* rounding half up, floor of negative values */
    CHECK(it_combine(-2, -1, 1) == -1 && it_combine(2, 1, 1) == 2 && it_combine(-1, 0, 1) == 0,
          "rounding at s = 1");
    CHECK(it_combine(-3, 0, 2) == -1 && it_combine(-2, 0, 2) == 0 && it_combine(2, 0, 2) == 1,
          "rounding at s = 2");
    CHECK(it_combine(248, 31, 4) == 17 && it_combine(-256, -32, 4) == -18,
          "extremes at s = 4");
    CHECK(it_combine(100, 31, 1) == 31 && it_combine(-100, -32, 1) == -31, "saturation");
    CHECK(it_combine(200, -5, 0) == -5, "no combination at s = 0");
}

/* ---------------------------------------------------------------------------
 * Cases
 * ------------------------------------------------------------------------- */
enum { R_FULL, R_SHIFT4, R_SHIFT2, R_FORCED, R_MOVED, R_AVGKEEP, R_REACHED, R_SYNC, R_CONVERGED, R_WRITEOUT, R_ABORTED };

#define STORE_SECTORS 18

/* Store steps in order: eight sweeps, full, another LBA, combinations of two,
 * eight and one read, and a forced keep sector (SA-3) */
static void case_store(const char *root, int *reached)
{
    static bench_t b;
    long long s;

    bench_start(&b, root);
    bench_case(&b, "model_avg_store.cmd");
    play(&b);
    for (s = 0; s < STORE_SECTORS; s++) {
        int reads_before = b.ref.reads;
        long long lba_before = b.ref.lba;

        process(&b, s, s == 3 ? 1 : -1, s == 3, 1);
        reached[R_SYNC] += !(b.tuser[s] & 15);
        reached[R_FULL] += (b.tuser[s] & KKP_AVG_FULL) != 0;
        reached[R_SHIFT4] += (b.tuser[s] & KKP_AVG_USED) && reads_before == 8;
        reached[R_SHIFT2] += (b.tuser[s] & KKP_AVG_USED) && reads_before == 2;
        reached[R_FORCED] += s == 3 && (b.tuser[s] & KKP_AVG_UPDATED);
        reached[R_MOVED] += reads_before > 0 && lba_before != b.ref.lba && b.ref.reads == 1;
        reached[R_AVGKEEP] += s == STORE_SECTORS - 1 && (b.tuser[s] & KKP_AVG_USED) &&
                              (b.tuser[s] & KKP_AVG_UPDATED);
    }

    /* SA-2: write-outs of sectors combining one, two or three, and eight reads */
    printf("write-outs checked by shift: %d %d %d %d %d\n", b.writeouts[0], b.writeouts[1],
           b.writeouts[2], b.writeouts[3], b.writeouts[4]);
    reached[R_WRITEOUT] += b.writeouts[1] > 0 && b.writeouts[2] > 0 && b.writeouts[4] > 0;

    /* SA-4: every step above was made before any status word was taken */
    stat_read(&b);
    CHECK(b.words[0] == b.ref.reads && b.words[1] == b.ref.lba,
          "AVG_STAT 0x%llx AVG_LBA %lld against %d reads of LBA %lld", b.words[0], b.words[1],
          b.ref.reads, b.ref.lba);
    drain(&b, STORE_SECTORS, NULL);
    bench_stop(&b);
}

/* A converged keep sector empties the store, and a rewrite empties it after
 * the keep step ahead of it (SA-1) */
static void case_write(const char *root, int *reached)
{
    static bench_t b;
    uint64_t beats[KKP_BEATS];
    long long s;
    int n;
    int bad = 0;

    bench_start(&b, root);
    bench_case(&b, "model_avg_write.cmd");
    play(&b);
    for (s = 0; s < 4; s++)
        process(&b, s, -1, 0, 1);
    reached[R_CONVERGED] += (b.tuser[0] & KKP_AVG_UPDATED) && b.tuser[1] == 1;

    /* the averaged read must wait for the keep step and the write behind it */
    CHECK(kkp_model_avg_start(b.m, 5) == -1, "avg start passed an older keep step");
    b.held_empty = 600;
    process(&b, 4, -1, 0, 1);
    CHECK(b.ref.reads == 0, "the rewrite left %d reads", b.ref.reads);
    reached[R_REACHED] += (b.tuser[4] & KKP_AVG_UPDATED) != 0;
    process(&b, 5, -1, 0, 1);
    drain(&b, 7, NULL);
    CHECK(b.tuser[5] == 1, "rewritten sector combined the store: tuser 0x%02x", b.tuser[5]);

    /* the last status is the averaged read's, which returns the new data */
    kkp_user_data(77, 600, beats);
    for (n = 0; n < KKP_BEATS; n++)
        bad += b.last_beats[n] != beats[n];
    CHECK(((b.last_word >> 59) & 1) && bad == 0, "rewritten sector: ok %d, %d beats differ",
          (int)((b.last_word >> 59) & 1), bad);
    bench_stop(&b);
}

/* Firmware clears held by a combining sector and merged, and a clear ahead of
 * a sweep (SA-5) */
static void case_clear(const char *root, int *reached)
{
    static bench_t b;
    long long word;
    int passes;

    bench_start(&b, root);
    bench_case(&b, "model_avg_clear.cmd");
    play(&b);
    process(&b, 0, -1, 0, 1);
    CHECK(b.ref.reads == 1, "the first kept read did not reach the store");

    /* a clear while sector 1 combines the store is held */
    CHECK(kkp_model_avg_start(b.m, -1) == 1, "start of the oldest avg sector: %s",
          kkp_model_error(b.m));
    feed(&b, "avg clear");
    actions(&b, NULL, NULL);
    CHECK(kkp_model_avg_clear(b.m, 1) == -1, "clear applied while sector 1 combines");
    stat_read(&b);
    CHECK(b.words[0] == (1 | 1 << 8) && b.words[1] == 700, "AVG_STAT 0x%llx AVG_LBA %lld held",
          b.words[0], b.words[1]);
    CHECK(kkp_model_avg_result(b.m, 1, 0, &word, &passes) == 1, "sector 1 result");
    final(&b, 1, passes, 0);
    b.tuser[1] = 2 | KKP_AVG_USED;
    CHECK(kkp_model_avg_clear(b.m, 1) == 1, "clear after sector 1 ended: %s",
          kkp_model_error(b.m));
    b.ref.reads = 0;
    stat_read(&b);
    CHECK(b.words[0] == 0 && b.words[1] == 700, "AVG_STAT 0x%llx AVG_LBA %lld after the clear",
          b.words[0], b.words[1]);
    CHECK(kkp_model_avg_clear(b.m, 1) == -1, "one clear applied twice");

    /* a kept read of another LBA, then two writes that merge into one clear */
    process(&b, 2, -1, 0, 1);
    reached[R_REACHED] += b.ref.reads == 1 && b.ref.lba == 701;
    feed(&b, "avg clear");
    feed(&b, "avg clear");
    actions(&b, NULL, NULL);
    CHECK(kkp_model_avg_clear(b.m, 4) == -1, "clear of a write not handed out");
    CHECK(kkp_model_avg_clear(b.m, 3) == 1, "merged clear: %s", kkp_model_error(b.m));
    b.ref.reads = 0;
    stat_read(&b);
    CHECK(b.words[0] == 0 && b.words[1] == 701, "AVG_STAT 0x%llx AVG_LBA %lld after a sweep and "
          "a clear", b.words[0], b.words[1]);
    drain(&b, 3, NULL);
    bench_stop(&b);
}

/* Staging region held by the older of two keep sectors, errors the model
 * finds in reports, and illegal keep and avg reads */
static void case_busy(const char *root, int *reached)
{
    static bench_t b;
    static const int illegal[6] = {0, 0, 0, 0, 0, 0};
    int kind;
    long long a;
    long long v;
    int words = 0;
    int bits = 0;

    bench_start(&b, root);
    bench_case(&b, "model_avg_busy.cmd");
    while (kkp_model_next(b.m, &kind, &a, &v)) {
        if (kind == KKP_ACT_CMD && ((unsigned long long)a >> 60) == 1) {
            b.commands++;
            words++;
            bits |= (int)(((unsigned long long)a >> 21) & 3) << (2 * (words - 1));
        }
    }
    CHECK(words == 4 && bits == (2 | 2 << 2 | 2 << 4 | 1 << 6),
          "keep and avg bits of the command words: %d words, 0x%x", words, bits);
    CHECK(kkp_model_line(b.m, "write zone=14 count=1 lba=800 keep") == -1,
          "a write took keep");
    CHECK(kkp_model_line(b.m, "read zone=14 count=1 lba=800 again") == -1,
          "a read took an unknown word");
    play(&b);

    CHECK(kkp_model_avg_kept(b.m, 0, 0) == -1, "busy with no older owner");
    CHECK(kkp_model_avg_kept(b.m, 0, 1) == 1, "owner: %s", kkp_model_error(b.m));
    CHECK(kkp_model_avg_kept(b.m, 1, 1) == -1, "staging taken while its owner is not final");
    CHECK(kkp_model_avg_sweep(b.m, 800) == -1, "sweep before the keep sector is final");
    CHECK(kkp_model_avg_start(b.m, 0) == -1, "start of a keep sector");
    CHECK(kkp_model_avg_final(b.m, 0, 9, 0) == -1, "final beyond the budget");
    CHECK(kkp_model_avg_sweep(b.m, 801) == -1, "sweep of another LBA");
    process(&b, 1, -1, 0, 0);
    CHECK(b.tuser[1] == (1 | KKP_AVG_BUSY), "second keep sector tuser 0x%02x", b.tuser[1]);
    CHECK(kkp_model_avg_final(b.m, 1, b.count[1] ? b.count[1] - 1 : 1, 0) == -1,
          "a second final report that differs");

    /* sector 0 was reported kept above, so process reports it again */
    process(&b, 0, -1, 0, 1);
    CHECK(kkp_model_avg_sweep(b.m, 800) == -1, "sweep of a busy keep sector");
    reached[R_REACHED] += b.ref.reads == 1 && (b.tuser[0] & KKP_AVG_UPDATED);
    drain(&b, 6, illegal);
    bench_stop(&b);
}

/* Keep, avg and plain reads of one sector ended by aborts before their
 * gates: the store keeps its one read and the later avg read combines it */
static void case_abort(const char *root, int *reached)
{
    static bench_t b;
    static const int none[6] = {0, 0, 0, 0, 0, 0};
    long long lba;
    int keep;
    int avg;
    int k;

    bench_start(&b, root);
    bench_case(&b, "model_avg_abort.cmd");
    play(&b);
    process(&b, 0, -1, 0, 1);
    CHECK(b.ref.reads == 1 && (b.tuser[0] & KKP_AVG_UPDATED), "the kept read did not reach the store");
    process(&b, 1, -1, 0, 1);
    CHECK(b.tuser[1] == (2 | KKP_AVG_USED), "avg read after the aborts: tuser 0x%02x", b.tuser[1]);
    CHECK(kkp_model_avg_info(b.m, 2, &keep, &avg, &lba) != 1, "an aborted sector was captured");
    stat_read(&b);
    CHECK(b.words[0] == 1 && b.words[1] == 800, "AVG_STAT 0x%llx AVG_LBA %lld after the aborts",
          b.words[0], b.words[1]);

    /* capture sectors 0 and 1 give statuses 0 and 4 */
    drain(&b, 6, none);
    for (k = 1; k < 6; k++) {
        long long word = b.stat_words[k];
        long long want = k < 4 ? 800 : 801;

        if (k == 4)
            continue;

        CHECK((word >> 60) == KKP_ST_READ && ((word >> 48) & 0x3FF) == 1 << KKP_F_ABORTED &&
                  ((word >> 32) & 0xFFFF) == 0 && (word & 0xFFFFFFFFll) == want,
              "status %d: 0x%016llx, expected LBA %lld aborted with no iterations", k, word, want);
        reached[R_ABORTED] += ((word >> 48) & 0x3FF) == 1 << KKP_F_ABORTED;
    }
    bench_stop(&b);
}

int main(int argc, char **argv)
{
    const char *root = argc > 1 ? argv[1] : ".";
    int reached[16] = {0};

    rules();
    case_store(root, reached);
    case_write(root, reached);
    case_clear(root, reached);
    case_busy(root, reached);
    case_abort(root, reached);

    printf("reached: full %d, shift 4 %d, shift 2 %d, forced keep %d, new LBA %d, avg keep %d, "
           "order cases %d, sync failures %d, converged keep %d, write-outs %d, aborted %d\n",
           reached[R_FULL], reached[R_SHIFT4], reached[R_SHIFT2], reached[R_FORCED],
           reached[R_MOVED], reached[R_AVGKEEP], reached[R_REACHED], reached[R_SYNC],
           reached[R_CONVERGED], reached[R_WRITEOUT], reached[R_ABORTED]);
    CHECK(reached[R_FULL] >= 1 && reached[R_SHIFT4] == 1 && reached[R_SHIFT2] == 1 &&
              reached[R_FORCED] == 1 && reached[R_MOVED] == 1 && reached[R_AVGKEEP] == 1 &&
              reached[R_REACHED] == 3 && reached[R_CONVERGED] == 1 &&
              reached[R_WRITEOUT] == 1 && reached[R_ABORTED] == 4,
          "a case was not reached");
    return test_finish("model_avg");
}
