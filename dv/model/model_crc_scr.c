/* ============================================================================
 * model_crc_scr.c : CRC, scrambler and information bits against Python
 * ============================================================================ */
#include "kkp_mdl.h"
#include "model_test.h"

static void dump_bits(FILE *file, const uint8_t *bits, int count)
{
    int k;

    for (k = 0; k < count; k += 4)
        fprintf(file, "%x", bits[k] | bits[k + 1] << 1 | bits[k + 2] << 2 | bits[k + 3] << 3);
}

int main(int argc, char **argv)
{
    static uint64_t beats[KKP_BEATS];
    static uint8_t info[KKP_INFO_BITS];
    static uint8_t scr[KKP_INFO_BITS];
    const uint32_t lbas[4] = {0x00000000u, 0x0000000Eu, 0x000E0009u, 0xFFFFFFFFu};
    const char *root = argc > 1 ? argv[1] : ".";
    FILE *dump = fopen("crc_dump.txt", "w");
    uint8_t ones[32];
    int n;
    int k;

    CHECK(dump != NULL, "cannot write the dump");
    if (!dump)
        return test_finish("model_crc_scr");

    /* all-zero data with LBA 0 */
    for (n = 0; n < 4; n++) {
        if (n == 0)
            memset(beats, 0, sizeof beats);
        else
            kkp_user_data(0x1234u + (uint64_t)n, lbas[n], beats);
        fprintf(dump, "crc %x %08x", lbas[n], kkp_crc_sector(beats, lbas[n]));
        for (k = 0; k < KKP_BEATS; k++)
            fprintf(dump, " %llx", (unsigned long long)beats[k]);
        fprintf(dump, "\ninfo %x ", lbas[n]);
        kkp_info_bits(beats, lbas[n], info);
        dump_bits(dump, info, KKP_INFO_BITS);
        fprintf(dump, "\n");
        kkp_scrambler(scr, KKP_INFO_BITS);
        for (k = KKP_USER_BITS + 32; k < KKP_INFO_BITS; k++)
            CHECK((info[k] ^ scr[k]) == 0, "pad bit %d not zero", k);
    }
    kkp_scrambler(scr, KKP_INFO_BITS);
    fprintf(dump, "scr ");
    dump_bits(dump, scr, KKP_INFO_BITS);
    fprintf(dump, "\n");
    fclose(dump);

    /* properties that need no reference */
    CHECK(scr[0] == 0 && scr[17] == 0 && scr[18] == 1, "scrambler start %d %d %d", scr[0],
          scr[17], scr[18]);
    memset(ones, 1, sizeof ones);
    CHECK(kkp_crc_bits(0, ones, 0) == 0, "empty CRC");
    CHECK(kkp_crc_bits(0, ones, 1) == KKP_CRC_POLY, "one bit into a zero register");

    run_reference(root, "crc crc_dump.txt");
    return test_finish("model_crc_scr");
}
