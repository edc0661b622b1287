/* ============================================================================
 * kkp_mdl_iter.c : decoder and iterative detector passes of a sector
 * ============================================================================ */
#include <stdlib.h>
#include <string.h>

#include "kkp_mdl.h"
#include "kkp_mdl_iter.h"
#include "kkp_mdl_read.h"

/* ---------------------------------------------------------------------------
 * Placement
 * ------------------------------------------------------------------------- */
int it_place(const it_frag_t *f, int baud)
{
    int d = baud - f->align;

    if (d < 0)
        return -1;
    if (d < KKP_SM2_GAP)
        return f->first + d;
    if (d < KKP_SM2_GAP + KKP_MARK_BITS)
        return -1;
    if (d < f->bits + KKP_MARK_BITS)
        return f->first + d - KKP_MARK_BITS;
    return -1;
}

/* ---------------------------------------------------------------------------
 * Results
 * ------------------------------------------------------------------------- */
long long it_word(const it_sector_t *s, int k, int forced)
{
    long long word = s->res[k].word;

    if (forced)
        word |= 1ll << (48 + KKP_F_FORCED);
    return word;
}

static void keep_result(it_sector_t *s, int k, const kkp_dec_result_t *dec)
{
    it_result_t *r = &s->res[k];
    int flags = s->flags;
    int ok = 0;
    int unsat = 0;
    int b;

    memset(r->beat, 0, sizeof r->beat);
    if (k > 0) {
        ok = dec->ok && dec->crc_ok;
        unsat = dec->unsat;
        if (dec->ok && !dec->crc_ok)
            flags |= 1 << KKP_F_MISCORR;
        for (b = 0; b < KKP_BEATS; b++) {
            uint64_t beat = 0;
            int i;

            for (i = 0; i < 64; i++)
                beat |= (uint64_t)dec->info[64 * b + i] << i;
            r->beat[b] = beat;
        }
    }
    r->word = ((long long)KKP_ST_READ << 60) | ((long long)ok << 59) |
              ((long long)flags << 48) | ((long long)k << 44) | ((long long)unsat << 32) |
              (long long)s->lba;
}

/* ---------------------------------------------------------------------------
 * Iterative detector pass
 * ------------------------------------------------------------------------- */
/* Priors are the extrinsic LLRs at each baud's codeword position, and the new
 * channel LLRs replace every column, zero where no baud is placed. */
static void detector_pass(it_sector_t *s, int pass, const int8_t *ext, int8_t *channel)
{
    int f;

    memset(channel, 0, KKP_CW_BITS);
    for (f = 0; f < s->frags; f++) {
        const it_frag_t *fr = &s->frag[f];
        int *y = (int *)calloc((size_t)fr->len + 1, sizeof *y);
        int *era = (int *)calloc((size_t)fr->len + 1, sizeof *era);
        int *prior = (int *)calloc((size_t)fr->len + 1, sizeof *prior);
        int *llr = (int *)calloc((size_t)fr->len + 1, sizeof *llr);
        int b;

        for (b = 0; b < fr->len; b++) {
            int q = it_place(fr, b);

            y[b] = fr->smp[b];
            era[b] = fr->era[b];
            prior[b] = q >= 0 ? ext[q] : 0;
        }
        if (fr->len > 0)
            rd_sdet_fragment_prior(y, era, prior, fr->len, s->tgt, s->np, llr);
        s->it_llr[pass][f] = (int8_t *)malloc((size_t)fr->len + 1);
        s->it_prior[pass][f] = (int8_t *)malloc((size_t)fr->len + 1);
        for (b = 0; b < fr->len; b++) {
            int q = it_place(fr, b);

            s->it_llr[pass][f][b] = (int8_t)llr[b];
            s->it_prior[pass][f][b] = (int8_t)prior[b];
            if (q >= 0 && q < KKP_CW_BITS)
                channel[q] = (int8_t)llr[b];
        }
        free(y);
        free(era);
        free(prior);
        free(llr);
    }
}

/* ---------------------------------------------------------------------------
 * Combination
 * ------------------------------------------------------------------------- */
int it_shift(int reads)
{
    if (reads <= 0)
        return 0;
    if (reads == 1)
        return 1;
    if (reads <= 3)
        return 2;
    if (reads <= 7)
        return 3;
    return 4;
}

int it_combine(int sum, int llr, int shift)
{
    int value = sum + llr;
    int rounded;

    if (shift == 0)
        return llr;

    /* floor division, as an arithmetic right shift */
    value += 1 << (shift - 1);
    rounded = value >= 0 ? value >> shift : -((-value + (1 << shift) - 1) >> shift);
    return rounded > 31 ? 31 : rounded < -31 ? -31 : rounded;
}

static int8_t *copy_llr(const int8_t *llr)
{
    int8_t *copy = (int8_t *)malloc(KKP_CW_BITS);

    memcpy(copy, llr, KKP_CW_BITS);
    return copy;
}

void it_none(it_sector_t *s)
{
    free(s->res);
    s->res = (it_result_t *)calloc(1, sizeof *s->res);
    s->passes = 0;
    keep_result(s, 0, NULL);
}

void it_free_columns(it_sector_t *s)
{
    int k;

    for (k = 0; k <= IT_PASSES_MAX; k++) {
        free(s->pass_chan[k]);
        free(s->pass_load[k]);
        free(s->pass_ext[k]);
        s->pass_chan[k] = NULL;
        s->pass_load[k] = NULL;
        s->pass_ext[k] = NULL;
    }
}

/* ---------------------------------------------------------------------------
 * Global-iteration loop
 * ------------------------------------------------------------------------- */
void it_run(const kkp_code_t *code, it_sector_t *s, const int8_t *llr0)
{
    static kkp_dec_result_t dec;
    int8_t *channel = (int8_t *)malloc(KKP_CW_BITS);
    int8_t *load = (int8_t *)malloc(KKP_CW_BITS);
    int budget = s->budget < 1 ? 1 : s->budget > IT_PASSES_MAX ? IT_PASSES_MAX : s->budget;
    int shift = s->store ? s->shift : 0;
    int k;
    int n;

    s->res = (it_result_t *)calloc((size_t)budget + 1, sizeof *s->res);
    keep_result(s, 0, NULL);
    memcpy(channel, llr0, KKP_CW_BITS);
    s->passes = budget;
    for (k = 1; k <= budget; k++) {
        s->pass_chan[k] = copy_llr(channel);
        if (shift > 0) {
            for (n = 0; n < KKP_CW_BITS; n++)
                load[n] = (int8_t)it_combine(s->store[n], channel[n], shift);
            s->pass_load[k] = copy_llr(load);
        } else {
            memcpy(load, channel, KKP_CW_BITS);
        }
        kkp_ldpc_decode_own(code, load, channel, shift, s->lba, s->iters, &dec);
        keep_result(s, k, &dec);
        if (k < budget && !dec.stopped)
            s->pass_ext[k] = copy_llr(dec.ext);

        /* A pass that converges on its final decisions has written its
         * extrinsics first, so the block may have begun a detector pass on
         * them. That pass is kept for the monitor and never counted. */
        if (dec.ok) {
            s->passes = k;
            if (k < budget)
                detector_pass(s, k, dec.ext, channel);
            break;
        }
        if (k == budget)
            break;
        detector_pass(s, k, dec.ext, channel);
    }
    free(channel);
    free(load);
}

void it_sector_free(it_sector_t *s)
{
    int j;
    int f;

    for (f = 0; f < 2; f++) {
        free(s->frag[f].smp);
        free(s->frag[f].era);
        s->frag[f].smp = NULL;
        s->frag[f].era = NULL;
    }
    for (j = 0; j < IT_PASSES_MAX; j++)
        for (f = 0; f < 2; f++) {
            free(s->it_llr[j][f]);
            free(s->it_prior[j][f]);
            s->it_llr[j][f] = NULL;
            s->it_prior[j][f] = NULL;
        }
    it_free_columns(s);
    free(s->res);
    s->res = NULL;
}
