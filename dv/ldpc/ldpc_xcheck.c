/* ============================================================================
 * ldpc_xcheck.c : testbench encoder against the reference model's writer
 * ============================================================================ */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "kkp_mdl.h"

int ldpc_case(int seed, int snr_centi_db, int erase_start, int erase_len, int lba);
int ldpc_tx_word(int col, int w);
int ldpc_tx_cw_bit(int n);

int main(void)
{
    static kkp_code_t code;
    static uint64_t beats[KKP_BEATS];
    static uint8_t info[KKP_INFO_BITS];
    static uint8_t cw[KKP_CW_BITS];
    char err[256];
    int bad = 0;
    int t;
    int n;

    if (kkp_code_load(&code, err, sizeof err) != 0) {
        printf("ldpc_xcheck: FAIL: %s\n", err);
        return 1;
    }
    for (t = 0; t < 8; t++) {
        uint32_t lba = 0x1000u + 77u * (uint32_t)t;

        if (ldpc_case(100 + t, 1500, 0, 0, (int)lba) != 0) {
            printf("ldpc_xcheck: FAIL: testbench encoder gave a non-codeword\n");
            return 1;
        }
        memset(beats, 0, sizeof beats);
        for (n = 0; n < KKP_USER_BITS; n++) {
            uint32_t word = (uint32_t)ldpc_tx_word(n / KKP_Z, (n % KKP_Z) / 32);

            beats[n / 64] |= (uint64_t)((word >> (n % 32)) & 1u) << (n % 64);
        }
        kkp_info_bits(beats, lba, info);
        kkp_code_encode(&code, info, cw);
        for (n = 0; n < KKP_CW_BITS; n++)
            if (cw[n] != ldpc_tx_cw_bit(n))
                break;
        if (n != KKP_CW_BITS) {
            printf("ldpc_xcheck: sector %d differs first at codeword bit %d\n", t, n);
            bad++;
        }
    }
    printf("ldpc_xcheck: %d of 8 sectors differ\n", bad);
    if (bad == 0)
        printf("TEST PASSED\n");
    return bad != 0;
}
