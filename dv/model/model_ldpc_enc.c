/* ============================================================================
 * model_ldpc_enc.c : encoder output against every parity check
 * ============================================================================ */
#include "kkp_mdl.h"
#include "model_test.h"

#define SECTORS 40

int main(int argc, char **argv)
{
    static uint64_t beats[KKP_BEATS];
    static uint8_t info[KKP_INFO_BITS];
    static uint8_t cw[KKP_CW_BITS];
    const char *root = argc > 1 ? argv[1] : ".";
    char args[1024];
    char err[256];
    kkp_code_t code;
    FILE *dump;
    int sector;
    int k;

    CHECK(kkp_code_load(&code, err, sizeof err) == 0, "code table: %s", err);
    if (test_errors)
        return test_finish("model_ldpc_enc");

    dump = fopen("ldpc_dump.txt", "w");
    CHECK(dump != NULL, "cannot write the dump");
    if (!dump)
        return test_finish("model_ldpc_enc");

    for (sector = 0; sector < SECTORS; sector++) {
        int unsat;

        kkp_user_data(77u, (uint32_t)sector, beats);
        if (sector == 0)
            memset(beats, 0, sizeof beats);
        kkp_info_bits(beats, (uint32_t)sector, info);
        kkp_code_encode(&code, info, cw);
        CHECK(memcmp(cw, info, KKP_INFO_BITS) == 0, "sector %d: information not systematic",
              sector);
        unsat = kkp_code_unsat(&code, cw);
        CHECK(unsat == 0, "sector %d: %d of 3840 checks unsatisfied", sector, unsat);

        /* one flipped bit per column must show */
        cw[(sector * 997) % KKP_CW_BITS] ^= 1;
        CHECK(kkp_code_unsat(&code, cw) > 0, "sector %d: flipped bit not seen", sector);
        cw[(sector * 997) % KKP_CW_BITS] ^= 1;

        if (sector < 3) {
            fprintf(dump, "cw ");
            for (k = 0; k < KKP_CW_BITS; k += 4)
                fprintf(dump, "%x", cw[k] | cw[k + 1] << 1 | cw[k + 2] << 2 | cw[k + 3] << 3);
            fprintf(dump, "\n");
        }
    }
    fclose(dump);

    snprintf(args, sizeof args, "ldpc ldpc_dump.txt %s/dv/model/kkp_ldpc_code.h", root);
    run_reference(root, args);
    return test_finish("model_ldpc_enc");
}
