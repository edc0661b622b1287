/* ============================================================================
 * ldpc_mdl.c : testbench access to the reference model's decoder
 * ============================================================================ */
#include <stdint.h>

#include "../model/kkp_mdl.h"

#ifdef __cplusplus
extern "C" {
#endif

int ldpc_load_llr(int n);
int ldpc_case_lba(void);

static kkp_code_t       mdl_code;
static int              mdl_loaded;
static kkp_dec_result_t mdl_res;

/* Runs the model on the current case's load image; -1 when its code table
 * fails to load. The model's extrinsics are taken against the loaded values
 * with no scaling, so they apply only to a pass that loads its own channel
 * LLRs with dj_shift 0. */
int ldpc_mdl_decode(int iters)
{
    static int8_t llr[KKP_CW_BITS];
    char err[256];
    int n;

    if (!mdl_loaded) {
        if (kkp_code_load(&mdl_code, err, sizeof err) != 0)
            return -1;
        mdl_loaded = 1;
    }
    for (n = 0; n < KKP_CW_BITS; n++)
        llr[n] = (int8_t)ldpc_load_llr(n);
    kkp_ldpc_decode(&mdl_code, llr, (uint32_t)ldpc_case_lba(), iters, &mdl_res);
    return 0;
}

/* 0 ok, 1 crc_ok, 2 unsat, 3 iterations used */
int ldpc_mdl_result(int which)
{
    switch (which) {
    case 0: return mdl_res.ok;
    case 1: return mdl_res.crc_ok;
    case 2: return mdl_res.unsat;
    case 3: return mdl_res.iters;
    default: return -1;
    }
}

int ldpc_mdl_dw_word(int col, int w)
{
    uint32_t word = 0;
    int b;

    for (b = 0; b < 32; b++)
        word |= (uint32_t)mdl_res.info[col * KKP_Z + w * 32 + b] << b;
    return (int)word;
}

int ldpc_mdl_dx_word(int col, int w)
{
    uint32_t word = 0;
    int b;

    for (b = 0; b < 32; b++) {
        int bit = w * 32 + b;

        word |= (uint32_t)((mdl_res.ext[col * KKP_Z + bit / 6] >> (bit % 6)) & 1) << b;
    }
    return (int)word;
}

#ifdef __cplusplus
}
#endif
