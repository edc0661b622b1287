/* ============================================================================
 * kkp_mdl_wr.c : write path, CRC, scrambler, framer, precompensation
 * ============================================================================ */
#include <string.h>
#include <math.h>

#include "kkp_mdl.h"

/* ---------------------------------------------------------------------------
 * Random numbers
 * ------------------------------------------------------------------------- */
uint64_t kkp_splitmix(uint64_t *state)
{
    uint64_t z;

    *state += 0x9E3779B97F4A7C15ull;
    z = *state;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

void kkp_rng_seed(kkp_rng_t *rng, uint64_t seed)
{
    rng->state = seed;
    rng->have_spare = 0;
    rng->spare = 0.0;
}

double kkp_rng_uniform(kkp_rng_t *rng)
{
    return (double)(kkp_splitmix(&rng->state) >> 11) * (1.0 / 9007199254740992.0);
}

double kkp_rng_gauss(kkp_rng_t *rng)
{
    double u1;
    double u2;
    double radius;

    if (rng->have_spare) {
        rng->have_spare = 0;
        return rng->spare;
    }
    do {
        u1 = kkp_rng_uniform(rng);
    } while (u1 <= 0.0);
    u2 = kkp_rng_uniform(rng);
    radius = sqrt(-2.0 * log(u1));
    rng->spare = radius * sin(6.283185307179586 * u2);
    rng->have_spare = 1;
    return radius * cos(6.283185307179586 * u2);
}

/* ---------------------------------------------------------------------------
 * User data of a sector
 * ------------------------------------------------------------------------- */
void kkp_user_data(uint64_t seed, uint32_t lba, uint64_t *beats)
{
    uint64_t state = seed ^ ((uint64_t)lba * 0xD1B54A32D192ED03ull);
    int k;

    for (k = 0; k < KKP_BEATS; k++)
        beats[k] = kkp_splitmix(&state);
}

/* ---------------------------------------------------------------------------
 * CRC-32, one bit at a time, MSB-first register
 * ------------------------------------------------------------------------- */
uint32_t kkp_crc_bits(uint32_t reg, const uint8_t *bits, int count)
{
    int i;

    for (i = 0; i < count; i++) {
        reg ^= (uint32_t)(bits[i] & 1u) << 31;
        reg = (reg & 0x80000000u) ? ((reg << 1) ^ KKP_CRC_POLY) : (reg << 1);
    }
    return reg;
}

uint32_t kkp_crc_sector(const uint64_t *beats, uint32_t lba)
{
    uint8_t bits[KKP_USER_BITS];
    int i;

    for (i = 0; i < KKP_USER_BITS; i++)
        bits[i] = (uint8_t)((beats[i / 64] >> (i % 64)) & 1u);
    return kkp_crc_bits(~lba, bits, KKP_USER_BITS);
}

/* ---------------------------------------------------------------------------
 * Scrambler sequence, s[i] = s[i-18] ^ s[i-23], history all ones
 * ------------------------------------------------------------------------- */
void kkp_scrambler(uint8_t *seq, int count)
{
    uint8_t hist[KKP_SCR_LEN];
    int i;

    /* hist[k] holds s[i-1-k] */
    memset(hist, 1, sizeof hist);
    for (i = 0; i < count; i++) {
        uint8_t bit = hist[KKP_SCR_TAP - 1] ^ hist[KKP_SCR_LEN - 1];
        memmove(hist + 1, hist, KKP_SCR_LEN - 1);
        hist[0] = bit;
        seq[i] = bit;
    }
}

/* ---------------------------------------------------------------------------
 * Scrambled information bits of a sector
 * ------------------------------------------------------------------------- */
void kkp_info_bits(const uint64_t *beats, uint32_t lba, uint8_t *info)
{
    static uint8_t scr[KKP_INFO_BITS];
    static int scr_ready;
    uint32_t crc;
    int i;

    if (!scr_ready) {
        kkp_scrambler(scr, KKP_INFO_BITS);
        scr_ready = 1;
    }

    for (i = 0; i < KKP_USER_BITS; i++)
        info[i] = (uint8_t)((beats[i / 64] >> (i % 64)) & 1u);
    crc = kkp_crc_bits(~lba, info, KKP_USER_BITS);
    for (i = 0; i < 32; i++)
        info[KKP_USER_BITS + i] = (uint8_t)((crc >> (31 - i)) & 1u);
    for (i = KKP_USER_BITS + 32; i < KKP_INFO_BITS; i++)
        info[i] = 0;

    for (i = 0; i < KKP_INFO_BITS; i++)
        info[i] ^= scr[i];
}

/* ---------------------------------------------------------------------------
 * Framer
 * ------------------------------------------------------------------------- */
int kkp_frag_count(int split_bytes)
{
    return split_bytes > 0 ? 2 : 1;
}

static int put_pattern(uint8_t *out, int at, int count)
{
    int k;

    for (k = 0; k < count; k++)
        out[at + k] = (uint8_t)((k % 4) < 2);
    return at + count;
}

static int put_mark(uint8_t *out, int at, uint32_t mark)
{
    int k;

    for (k = 0; k < KKP_MARK_BITS; k++)
        out[at + k] = (uint8_t)((mark >> (KKP_MARK_BITS - 1 - k)) & 1u);
    return at + KKP_MARK_BITS;
}

/* Fragment frag of a sector split after split_bytes (0 for no split). Returns
 * the fragment's length in bits. */
int kkp_frame(const uint8_t *cw, int split_bytes, int frag, uint8_t *out)
{
    int first = 0;
    int count = KKP_CW_BITS;
    int part_a;
    int at;

    if (split_bytes > 0) {
        if (frag == 0) {
            count = 8 * split_bytes;
        } else {
            first = 8 * split_bytes;
            count = KKP_CW_BITS - first;
        }
    }
    part_a = count < KKP_SM2_GAP ? count : KKP_SM2_GAP;

    at = put_pattern(out, 0, KKP_PRE_BITS);
    at = put_mark(out, at, KKP_SM1);
    memcpy(out + at, cw + first, (size_t)part_a);
    at += part_a;
    at = put_mark(out, at, KKP_SM2);
    memcpy(out + at, cw + first + part_a, (size_t)(count - part_a));
    at += count - part_a;
    at = put_pattern(out, at, KKP_POST_BITS);
    return at;
}

/* ---------------------------------------------------------------------------
 * Precompensation
 * ------------------------------------------------------------------------- */
/* Bit n carries a transition when it differs from bit n-1. Its code is
 * table[2 * previous + next], where previous and next tell whether bits n-1
 * and n+1 carry transitions. The medium is at level 0 before and after the
 * fragment. */
void kkp_precomp(const uint8_t *nrz, int count, const int table[4], uint8_t *code)
{
    int n;

    for (n = 0; n < count; n++) {
        int here = nrz[n];
        int before = n >= 1 ? nrz[n - 1] : 0;
        int before2 = n >= 2 ? nrz[n - 2] : 0;
        int after = n + 1 < count ? nrz[n + 1] : 0;
        int previous = (n >= 1) && (before != before2);
        int next = after != here;

        if (here == before)
            code[n] = 0;
        else
            code[n] = (uint8_t)(table[2 * previous + next] & 3);
    }
}
