/* ============================================================================
 * kkp_mdl_iter.h : global iterations of one read sector
 * ============================================================================ */
#ifndef KKP_MDL_ITER_H
#define KKP_MDL_ITER_H

#ifdef __cplusplus
extern "C" {
#endif

#include <stdint.h>

#include "kkp_mdl.h"

#define IT_PASSES_MAX 15
#define IT_CAP_EXTRA  304 /* stored bauds beyond a fragment's data bits */

/* A fragment as the samples region and the descriptor hold it */
typedef struct {
    int      bits;   /* n, data bits                         */
    int      first;  /* p, codeword position of data bit 0   */
    int      align;  /* sm_align_idx                         */
    int      len;    /* bauds stored, at most n + 304        */
    int8_t  *smp;
    uint8_t *era;
} it_frag_t;

/* Outcome after k global iterations */
typedef struct {
    long long word;  /* status word, forced flag clear */
    uint64_t  beat[KKP_BEATS];
} it_result_t;

typedef struct {
    uint32_t     lba;
    int          budget;
    int          iters;   /* local iterations of a decoder pass          */
    int          flags;   /* capture flags (recovered, truncated)        */
    int          passes;  /* converged pass, or the budget                */
    int          frags;
    it_frag_t    frag[2];
    int          tgt[3];  /* target snapshot of the sector                */
    uint32_t     np[9];   /* soft-detector table                          */
    it_result_t *res;     /* res[k], k = 0 .. passes                      */
    int8_t      *it_llr[IT_PASSES_MAX][2]; /* detector pass j output, j = 1 .. passes - 1,
                                            * and j = passes after a converged pass */
    int8_t      *it_prior[IT_PASSES_MAX][2]; /* detector pass j priors, per baud       */

    /* soft averaging */
    const int16_t *store;  /* sums combined into every load, NULL for none */
    int          shift;    /* s of the loads and write-outs               */
    int8_t      *pass_chan[IT_PASSES_MAX + 1]; /* slot LLRs of decoder pass k        */
    int8_t      *pass_load[IT_PASSES_MAX + 1]; /* loads of pass k, NULL when chan     */
    int8_t      *pass_ext[IT_PASSES_MAX + 1];  /* write-out of pass k, NULL when none */
} it_sector_t;

/* Shift s of the loads with c reads in the store (0 when c is 0) */
int it_shift(int reads);

/* Load of one position: store sum plus slot LLR, rounded, shifted, clamped */
int it_combine(int sum, int llr, int shift);

/* Codeword position of baud b of a fragment, or -1 when it is not placed */
int it_place(const it_frag_t *f, int baud);

/* Run the global-iteration loop from the streaming pass's channel LLRs.
 * Every result for k = 0 .. passes and every detector pass is kept. */
void it_run(const kkp_code_t *code, it_sector_t *s, const int8_t *llr0);

/* Result 0 alone, for a sector that ends without a decoder pass */
void it_none(it_sector_t *s);

/* Drop the per-pass columns kept for the testbench */
void it_free_columns(it_sector_t *s);

/* Status word of result k with the forced flag as given */
long long it_word(const it_sector_t *s, int k, int forced);

void it_sector_free(it_sector_t *s);

#ifdef __cplusplus
}
#endif

#endif
