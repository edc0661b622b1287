/* ============================================================================
 * model_ldpc_dec.c : decoder model on noisy and erased codewords
 * ============================================================================ */
#include <math.h>

#include "kkp_mdl.h"
#include "model_test.h"

static kkp_dec_result_t result;

/* LLRs of a codeword through a binary-input Gaussian channel, 6-bit clamp. */
static void channel(const uint8_t *cw, int8_t *llr, double sigma, kkp_rng_t *rng, int erase_from,
                    int erase_count)
{
    int n;

    for (n = 0; n < KKP_CW_BITS; n++) {
        double y = (cw[n] ? 1.0 : -1.0) + sigma * kkp_rng_gauss(rng);
        double value = floor(8.0 * y + 0.5);

        if (value > 31)
            value = 31;
        if (value < -32)
            value = -32;
        llr[n] = (int8_t)value;
        if (n >= erase_from && n < erase_from + erase_count)
            llr[n] = 0;
    }
}

int main(void)
{
    static uint64_t beats[KKP_BEATS];
    static uint8_t info[KKP_INFO_BITS];
    static uint8_t cw[KKP_CW_BITS];
    static int8_t llr[KKP_CW_BITS];
    static uint8_t hard[KKP_CW_BITS];
    static uint8_t scr[KKP_INFO_BITS];
    kkp_code_t code;
    kkp_rng_t rng;
    char err[256];
    int sector;
    int n;

    CHECK(kkp_code_load(&code, err, sizeof err) == 0, "code: %s", err);
    if (test_errors)
        return test_finish("model_ldpc_dec");
    kkp_rng_seed(&rng, 11);
    kkp_scrambler(scr, KKP_INFO_BITS);

    /* correctable: noise and a 700-bit erasure burst */
    for (sector = 0; sector < 6; sector++) {
        uint32_t lba = 5000u + (uint32_t)sector;
        int wrong = 0;

        kkp_user_data(3u, lba, beats);
        kkp_info_bits(beats, lba, info);
        kkp_code_encode(&code, info, cw);
        channel(cw, llr, 0.42, &rng, 1000 * sector, sector ? 700 : 0);
        kkp_ldpc_decode(&code, llr, lba, 8, &result);
        for (n = 0; n < KKP_INFO_BITS; n++)
            wrong += result.info[n] != (info[n] ^ scr[n]);
        CHECK(result.ok && result.crc_ok && result.unsat == 0, "sector %d: ok %d crc %d unsat %d",
              sector, result.ok, result.crc_ok, result.unsat);
        CHECK(wrong == 0, "sector %d: %d information bits wrong", sector, wrong);
        CHECK(result.iters >= 1 && result.iters <= 8, "sector %d: %d iterations", sector,
              result.iters);
        printf("sector %d: converged in %d local iterations\n", sector, result.iters);

        /* a wrong LBA fails only the CRC */
        kkp_ldpc_decode(&code, llr, lba + 1, 8, &result);
        CHECK(result.ok && !result.crc_ok, "sector %d: wrong LBA ok %d crc %d", sector, result.ok,
              result.crc_ok);
    }

    /* clean codeword converges in the first local iteration */
    for (n = 0; n < KKP_CW_BITS; n++)
        llr[n] = cw[n] ? 20 : -20;
    kkp_ldpc_decode(&code, llr, 5005u, 4, &result);
    CHECK(result.ok && result.iters == 1, "clean: ok %d iterations %d", result.ok, result.iters);

    /* hopeless: unsat equals the syndrome weight of the final decisions */
    channel(cw, llr, 1.6, &rng, 0, 0);
    kkp_ldpc_decode(&code, llr, 5005u, 2, &result);
    CHECK(!result.ok && result.iters == 2, "noisy: ok %d iterations %d", result.ok, result.iters);
    CHECK(result.unsat > 0 && result.unsat <= 3840, "noisy: unsat %d", result.unsat);
    printf("noisy: %d unsatisfied checks\n", result.unsat);

    /* fully erased: all ones fails the odd-degree rows */
    memset(llr, 0, sizeof llr);
    kkp_ldpc_decode(&code, llr, 5005u, 0, &result);
    CHECK(!result.ok && result.iters == 1, "erased: ok %d iterations %d", result.ok, result.iters);
    memset(hard, 1, sizeof hard);
    CHECK(result.unsat == kkp_code_unsat(&code, hard), "erased: unsat %d", result.unsat);
    return test_finish("model_ldpc_dec");
}
