/* ============================================================================
 * sdet_model_cmp.c : reference detector against the bit-true chain model
 * ============================================================================ */

#include <stdint.h>
#include <stdlib.h>

#include "../model/kkp_mdl_read.h"

#ifdef __cplusplus
extern "C" {
#endif

int sdet_frag_len(void);
unsigned sdet_run_word(int i);
int sdet_run_tgt(void);
const int *sdet_frag_smp(void);
const int *sdet_frag_era(void);
const int *sdet_frag_prior(void);
const int *sdet_frag_llr(void);

/* Runs the chain model's soft detector on the current fragment with the table
 * and target of the last reference run. Returns the number of LLRs that differ
 * from the reference, or -1 when the fragment carries priors, which the chain
 * model's streaming detector does not take. */
int sdet_model_compare(void)
{
    int n = sdet_frag_len();
    const int *prior = sdet_frag_prior();
    const int *ref = sdet_frag_llr();
    unsigned np[9];
    int tgt[3];
    int tw = sdet_run_tgt();
    int *llr;
    int diff = 0;

    for (int i = 0; i < n; i++)
        if (prior[i] != 0)
            return -1;
    for (int i = 0; i < 9; i++)
        np[i] = sdet_run_word(i);
    tgt[0] = (signed char)(tw & 0xff);
    tgt[1] = (signed char)((tw >> 8) & 0xff);
    tgt[2] = (signed char)((tw >> 16) & 0xff);
    llr = (int *)calloc((size_t)(n > 0 ? n : 1), sizeof *llr);
    if (llr == NULL)
        return n + 1;
    rd_sdet_fragment(sdet_frag_smp(), sdet_frag_era(), n, tgt, np, llr);
    for (int i = 0; i < n; i++)
        if (llr[i] != ref[i])
            diff++;
    free(llr);
    return diff;
}

#ifdef __cplusplus
}
#endif
