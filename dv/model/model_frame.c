/* ============================================================================
 * model_frame.c : fragment layout, split lengths and precompensation
 * ============================================================================ */
#include "kkp_mdl.h"
#include "model_test.h"

static uint32_t mark_at(const uint8_t *bits, int at)
{
    uint32_t mark = 0;
    int k;

    for (k = 0; k < 32; k++)
        mark = (mark << 1) | bits[at + k];
    return mark;
}

static void check_fragment(const uint8_t *frame, int bits, int data_bits, const char *name)
{
    int k;

    CHECK(bits == 128 + 32 + data_bits + 32 + 16, "%s: %d bits for %d data bits", name, bits,
          data_bits);
    for (k = 0; k < 128; k++)
        CHECK(frame[k] == (k % 4 < 2), "%s: preamble bit %d", name, k);
    CHECK(mark_at(frame, 128) == 0x80F5B4A3u, "%s: SM1 %08x", name, mark_at(frame, 128));
    CHECK(mark_at(frame, 160 + 1024) == 0x548C1BE0u, "%s: SM2 %08x", name,
          mark_at(frame, 160 + 1024));
    for (k = 0; k < 16; k++)
        CHECK(frame[bits - 16 + k] == (k % 4 < 2), "%s: postamble bit %d", name, k);
}

int main(void)
{
    static uint8_t cw[KKP_CW_BITS];
    static uint8_t frame[KKP_FRAG_MAX];
    static uint8_t back[KKP_CW_BITS];
    static uint8_t code[KKP_FRAG_MAX];
    const int splits[4] = {256, 1874, 2000, 4352};
    const int table[4] = {0, 0, 1, 2};
    uint64_t state = 5;
    int n;
    int s;
    int bits;

    for (n = 0; n < KKP_CW_BITS; n++)
        cw[n] = (uint8_t)(kkp_splitmix(&state) & 1u);

    /* unsplit */
    bits = kkp_frame(cw, 0, 0, frame);
    CHECK(bits == 37072, "unsplit fragment has %d bits", bits);
    check_fragment(frame, bits, KKP_CW_BITS, "unsplit");
    CHECK(memcmp(frame + 160, cw, 1024) == 0, "unsplit part A");
    CHECK(memcmp(frame + 1216, cw + 1024, KKP_CW_BITS - 1024) == 0, "unsplit part B");

    /* split */
    for (s = 0; s < 4; s++) {
        int first = 8 * splits[s];
        int total = 0;
        int frag;

        CHECK(kkp_frag_count(splits[s]) == 2, "split gives two fragments");
        for (frag = 0; frag < 2; frag++) {
            int data = frag == 0 ? first : KKP_CW_BITS - first;
            char name[64];

            snprintf(name, sizeof name, "split %d fragment %d", splits[s], frag);
            bits = kkp_frame(cw, splits[s], frag, frame);
            check_fragment(frame, bits, data, name);
            CHECK(bits % 8 == 0, "%s: %d bits is not whole words", name, bits);
            memcpy(back + total, frame + 160, 1024);
            memcpy(back + total + 1024, frame + 1216, (size_t)(data - 1024));
            total += data;
        }
        CHECK(total == KKP_CW_BITS && memcmp(back, cw, KKP_CW_BITS) == 0,
              "split %d does not reassemble", splits[s]);
    }

    /* precompensation on a hand-worked pattern: 0 1 1 0 1 0 0 0 1 1 */
    {
        const uint8_t nrz[10] = {0, 1, 1, 0, 1, 0, 0, 0, 1, 1};
        /* transitions at 1, 3, 4, 5, 8; previous/next transition per bit:
         * 1: -/-  3: -/4  4: 3/5  5: 4/-  8: -/- */
        const uint8_t want[10] = {0, 0, 0, 0, 2, 1, 0, 0, 0, 0};
        const uint8_t want2[10] = {0, 3, 0, 2, 1, 1, 0, 0, 3, 0};
        const int table2[4] = {3, 2, 1, 1};

        kkp_precomp(nrz, 10, table, code);
        for (n = 0; n < 10; n++)
            CHECK(code[n] == want[n], "default table bit %d code %d want %d", n, code[n],
                  want[n]);
        kkp_precomp(nrz, 10, table2, code);
        for (n = 0; n < 10; n++)
            CHECK(code[n] == want2[n], "table 3,2,1,1 bit %d code %d want %d", n, code[n],
                  want2[n]);
    }

    /* preamble starts with a transition from the erased level */
    kkp_frame(cw, 0, 0, frame);
    kkp_precomp(frame, 37072, table, code);
    CHECK(code[0] == 0 && code[2] == 0, "preamble codes %d %d", code[0], code[2]);
    return test_finish("model_frame");
}
