/* ============================================================================
 * ldpc_ref.c : LDPC testbench source, encoder and reference decoder
 * ============================================================================ */
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../model/kkp_ldpc_code.h"

/* The simulators may build this file as C++; the DPI names stay unmangled */
#ifdef __cplusplus
extern "C" {
#endif

#define Z        KKP_LDPC_Z
#define ROWS     KKP_LDPC_ROWS
#define COLS     KKP_LDPC_COLS
#define ICOLS    KKP_LDPC_INFO_COLS
#define CIRCS    KKP_LDPC_CIRCS
#define CW_BITS  (COLS * Z)
#define IN_BITS  (ICOLS * Z)
#define USER     32768
#define APP_MAX  127
#define MAG_MAX  31
#define EXT_MAX  31

/* ---------------------------------------------------------------------------
 * Case state
 * ------------------------------------------------------------------------- */
static uint8_t  tx_info[IN_BITS];   /* descrambled information bits */
static uint8_t  tx_cw[CW_BITS];     /* transmitted codeword         */
static int      chan[CW_BITS];      /* channel LLRs, -32 to 31      */
static int      load[CW_BITS];      /* what the loads return        */
static uint32_t case_lba;

static int      app[CW_BITS];
static uint8_t  sign_store[CIRCS][Z];
static int      n1_store[ROWS][Z];
static int      n2_store[ROWS][Z];
static int      idx_store[ROWS][Z];
static uint8_t  dec_info[IN_BITS];
static int      ext[CW_BITS];
static int      res_ok;
static int      res_stopped;
static int      res_crc_ok;
static int      res_unsat;
static int      res_used;
static int      res_sat;            /* bits whose scaled APP saturates */
static int      res_clamp;          /* extrinsics at the clamp         */

/* ---------------------------------------------------------------------------
 * Random numbers
 * ------------------------------------------------------------------------- */
static uint64_t rng_state;

static uint64_t rng_next(void)
{
    uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

static double rng_uniform(void)
{
    return ((double)(rng_next() >> 11) + 0.5) / 9007199254740992.0;
}

static double rng_gauss(void)
{
    double u1 = rng_uniform();
    double u2 = rng_uniform();

    return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* ---------------------------------------------------------------------------
 * Scrambler and CRC
 * ------------------------------------------------------------------------- */
static void scrambler(uint8_t *seq, int count)
{
    uint8_t hist[23];
    int i;

    memset(hist, 1, sizeof hist);   /* hist[j] = s[i-1-j] */
    for (i = 0; i < count; i++) {
        uint8_t bit = hist[17] ^ hist[22];

        memmove(hist + 1, hist, 22);
        hist[0] = bit;
        seq[i] = bit;
    }
}

static uint32_t crc_user(const uint8_t *bits, uint32_t lba)
{
    uint32_t reg = ~lba;
    int i;

    for (i = 0; i < USER; i++) {
        uint32_t top = (reg >> 31) ^ bits[i];

        reg <<= 1;
        if (top)
            reg ^= 0x04C11DB7u;
    }
    return reg;
}

/* ---------------------------------------------------------------------------
 * Encoder (element m of P^s x is x[(m + s) mod Z])
 * ------------------------------------------------------------------------- */
static void add_rot(uint8_t *acc, const uint8_t *x, int s)
{
    int m;

    for (m = 0; m < Z; m++)
        acc[m] ^= x[(m + s) % Z];
}

static void encode(const uint8_t *info, uint8_t *cw)
{
    static uint8_t lam[ROWS][Z];
    uint8_t *p = cw + IN_BITS;
    int r;
    int c;
    int j;
    int m;

    memcpy(cw, info, IN_BITS);
    memset(lam, 0, sizeof lam);
    for (r = 0; r < ROWS; r++)
        for (c = 0; c < ICOLS; c++)
            if (kkp_ldpc_base[r][c] >= 0)
                add_rot(lam[r], info + c * Z, kkp_ldpc_base[r][c]);
    memset(p, 0, Z);
    for (r = 0; r < ROWS; r++)
        for (m = 0; m < Z; m++)
            p[m] ^= lam[r][m];
    memcpy(p + Z, lam[0], Z);
    add_rot(p + Z, p, KKP_LDPC_SHIFT_A);
    for (j = 1; j <= 8; j++) {
        memcpy(p + (j + 1) * Z, lam[j], Z);
        add_rot(p + (j + 1) * Z, p + j * Z, 0);
        if (j == 5)
            add_rot(p + (j + 1) * Z, p, 0);
    }
}

/* Syndrome weight by the full H product, independent of the layer order */
static int syndrome_weight(const uint8_t *bits)
{
    uint8_t chk[Z];
    int r;
    int c;
    int m;
    int w = 0;

    for (r = 0; r < ROWS; r++) {
        memset(chk, 0, sizeof chk);
        for (c = 0; c < COLS; c++)
            if (kkp_ldpc_base[r][c] >= 0)
                add_rot(chk, bits + c * Z, kkp_ldpc_base[r][c]);
        for (m = 0; m < Z; m++)
            w += chk[m];
    }
    return w;
}

/* ---------------------------------------------------------------------------
 * Case generation: BPSK (bit 1 sent as +1), Gaussian noise, 6-bit LLRs
 * ------------------------------------------------------------------------- */
int ldpc_case(int seed, int snr_centi_db, int erase_start, int erase_len, int lba)
{
    static uint8_t scr[IN_BITS];
    static uint8_t info[IN_BITS];
    double ebn0 = snr_centi_db / 100.0;
    double rate = (double)IN_BITS / CW_BITS;
    double sigma = sqrt(1.0 / (2.0 * rate * pow(10.0, ebn0 / 10.0)));
    uint32_t crc;
    int i;

    rng_state = 0x5EED000000000000ull ^ (uint64_t)(uint32_t)seed;
    case_lba = (uint32_t)lba;
    for (i = 0; i < USER; i++)
        tx_info[i] = (uint8_t)(rng_next() & 1);
    crc = crc_user(tx_info, case_lba);
    for (i = 0; i < 32; i++)
        tx_info[USER + i] = (uint8_t)((crc >> (31 - i)) & 1);
    for (i = USER + 32; i < IN_BITS; i++)
        tx_info[i] = 0;
    scrambler(scr, IN_BITS);
    for (i = 0; i < IN_BITS; i++)
        info[i] = tx_info[i] ^ scr[i];
    encode(info, tx_cw);
    if (syndrome_weight(tx_cw) != 0)
        return -1;

    for (i = 0; i < CW_BITS; i++) {
        double y = (tx_cw[i] ? 1.0 : -1.0) + sigma * rng_gauss();
        double llr = 2.0 * y / (sigma * sigma);
        long q = lround(llr * 2.0);

        if (q > 31)
            q = 31;
        if (q < -32)
            q = -32;
        chan[i] = (int)q;
    }
    for (i = erase_start; i < erase_start + erase_len && i < CW_BITS; i++)
        if (i >= 0)
            chan[i] = 0;
    memcpy(load, chan, sizeof load);
    return 0;
}

/* ---------------------------------------------------------------------------
 * Load image of a combining pass. Mode 1 gives any 6-bit word, mode 2 moves
 * each channel LLR by up to plus or minus spread and wraps it into 6 bits,
 * and mode 0 returns the channel LLRs themselves.
 * ------------------------------------------------------------------------- */
void ldpc_load_words(int seed, int mode, int spread)
{
    int i;

    rng_state = 0x10AD000000000000ull ^ (uint64_t)(uint32_t)seed;
    for (i = 0; i < CW_BITS; i++) {
        int v = chan[i];

        if (mode == 1)
            v = (int)(rng_next() & 63) - 32;
        else if (mode == 2 && spread > 0)
            v = ((v + (int)(rng_next() % (uint64_t)(2 * spread + 1)) - spread + 32) & 63) - 32;
        load[i] = v;
    }
}

/* 1 when every load returns the slot's own channel LLR */
int ldpc_load_plain(void)
{
    return memcmp(load, chan, sizeof load) == 0;
}

/* Word w (32 bits) of channel column col as the port carries it */
int ldpc_llr_word(int col, int w)
{
    uint32_t word = 0;
    int b;

    for (b = 0; b < 32; b++) {
        int bit = w * 32 + b;
        int row = bit / 6;
        int sub = bit % 6;

        word |= (uint32_t)((chan[col * Z + row] >> sub) & 1) << b;
    }
    return (int)word;
}

int ldpc_load_word(int col, int w)
{
    uint32_t word = 0;
    int b;

    for (b = 0; b < 32; b++) {
        int bit = w * 32 + b;

        word |= (uint32_t)((load[col * Z + bit / 6] >> (bit % 6)) & 1) << b;
    }
    return (int)word;
}

int ldpc_load_llr(int n)
{
    return load[n];
}

int ldpc_case_lba(void)
{
    return (int)case_lba;
}

/* The LBA the decoder is told, which may differ from the one written */
void ldpc_set_lba(int lba)
{
    case_lba = (uint32_t)lba;
}

int ldpc_tx_cw_bit(int n)
{
    return tx_cw[n];
}

int ldpc_tx_word(int col, int w)
{
    uint32_t word = 0;
    int b;

    for (b = 0; b < 32; b++)
        word |= (uint32_t)tx_info[col * Z + w * 32 + b] << b;
    return (int)word;
}

/* ---------------------------------------------------------------------------
 * Reference decoder, strictly sequential layers
 * ------------------------------------------------------------------------- */
static int clampi(int x, int lim)
{
    return x > lim ? lim : (x < -lim ? -lim : x);
}

static int norm(int x)
{
    return (3 * x + 2) >> 2;
}

/* The pass loads the load image; its extrinsics are taken against the
 * slot's own channel LLRs, ext = clamp((APP << shift) - chan). */
int ldpc_ref_decode(int iters, int final_pass, int shift)
{
    static uint8_t scr[IN_BITS];
    static uint8_t hard[CW_BITS];
    int v[32];
    int q[32];
    int h[32];
    int it;
    int clean = 0;
    int i;

    if (iters <= 0)
        iters = 1;
    for (i = 0; i < CW_BITS; i++)
        app[i] = load[i];
    res_stopped = 0;
    res_used = iters;

    for (it = 0; it < iters && !res_stopped; it++) {
        int l;

        for (l = 0; l < ROWS && !res_stopped; l++) {
            int first = kkp_ldpc_layer_start[l];
            int d = kkp_ldpc_layer_start[l + 1] - first;
            int s_flag = 0;
            int c_flag = 0;
            int m;

            for (m = 0; m < Z; m++) {
                int min1 = MAG_MAX;
                int min2 = MAG_MAX;
                int idx = 0;
                int par = 0;
                int syn = 0;
                int e;

                for (e = 0; e < d; e++) {
                    int col = kkp_ldpc_edge_col[first + e];
                    int bit = col * Z + (m + kkp_ldpc_edge_shift[first + e]) % Z;
                    int a = app[bit];
                    int old = 0;
                    int mag;

                    if (it > 0) {
                        old = (e == idx_store[l][m]) ? n2_store[l][m] : n1_store[l][m];
                        if (sign_store[first + e][m])
                            old = -old;
                    }
                    v[e] = clampi(a - old, APP_MAX);
                    mag = v[e] < 0 ? -v[e] : v[e];
                    if (mag > MAG_MAX)
                        mag = MAG_MAX;
                    q[e] = v[e] >= 0;
                    h[e] = a >= 0;
                    if (mag < min1) {
                        min2 = min1;
                        min1 = mag;
                        idx = e;
                    } else if (mag < min2) {
                        min2 = mag;
                    }
                    par ^= q[e];
                    syn ^= h[e];
                }
                s_flag |= syn;
                for (e = 0; e < d; e++) {
                    int col = kkp_ldpc_edge_col[first + e];
                    int bit = col * Z + (m + kkp_ldpc_edge_shift[first + e]) % Z;
                    int mag = (e == idx) ? norm(min2) : norm(min1);
                    int pos = par ^ q[e];
                    int nw = clampi(v[e] + (pos ? mag : -mag), APP_MAX);

                    c_flag |= (nw >= 0) != h[e];
                    app[bit] = nw;
                    sign_store[first + e][m] = (uint8_t)!pos;
                }
                n1_store[l][m] = norm(min1);
                n2_store[l][m] = norm(min2);
                idx_store[l][m] = idx;
            }
            clean = (s_flag || c_flag) ? 0 : clean + 1;
            if (clean == ROWS) {
                res_stopped = 1;
                res_used = it + 1;
            }
        }
    }

    for (i = 0; i < CW_BITS; i++)
        hard[i] = app[i] >= 0;
    scrambler(scr, IN_BITS);
    for (i = 0; i < IN_BITS; i++)
        dec_info[i] = hard[i] ^ scr[i];
    {
        uint32_t crc = crc_user(dec_info, case_lba);
        uint32_t rx = 0;

        for (i = 0; i < 32; i++)
            rx |= (uint32_t)dec_info[USER + i] << (31 - i);
        res_crc_ok = crc == rx;
    }
    /* A pass that runs out of iterations on a codeword has converged too */
    res_unsat = res_stopped ? 0 : syndrome_weight(hard);
    res_ok = res_unsat == 0;
    res_sat = 0;
    res_clamp = 0;
    for (i = 0; i < CW_BITS; i++) {
        long scaled = (long)app[i] * (1L << shift);

        ext[i] = clampi((int)(scaled - chan[i]), EXT_MAX);
        res_sat += scaled > 63 || scaled < -64;
        res_clamp += ext[i] == EXT_MAX || ext[i] == -EXT_MAX;
    }
    (void)final_pass;
    return res_ok;
}

/* 0 ok, 1 crc_ok, 2 unsat, 3 iterations used, 4 decoded equals sent,
 * 5 syndrome weight of the final hard decisions by the full H product,
 * 6 stopped by the clean-layer rule, 7 bits whose scaled APP lies outside
 * -64 to 63, 8 extrinsics at plus or minus 31 */
int ldpc_ref_result(int which)
{
    static uint8_t hard[CW_BITS];
    int i;

    switch (which) {
    case 0: return res_ok;
    case 1: return res_crc_ok;
    case 2: return res_unsat;
    case 3: return res_used;
    case 4: return memcmp(dec_info, tx_info, IN_BITS) == 0;
    case 5:
        for (i = 0; i < CW_BITS; i++)
            hard[i] = app[i] >= 0;
        return syndrome_weight(hard);
    case 6: return res_stopped;
    case 7: return res_sat;
    case 8: return res_clamp;
    default: return -1;
    }
}

int ldpc_ref_dw_word(int col, int w)
{
    uint32_t word = 0;
    int b;

    for (b = 0; b < 32; b++)
        word |= (uint32_t)dec_info[col * Z + w * 32 + b] << b;
    return (int)word;
}

int ldpc_ref_dx_word(int col, int w)
{
    uint32_t word = 0;
    int b;

    for (b = 0; b < 32; b++) {
        int bit = w * 32 + b;

        word |= (uint32_t)((ext[col * Z + bit / 6] >> (bit % 6)) & 1) << b;
    }
    return (int)word;
}

/* ---------------------------------------------------------------------------
 * Stand-ins for the reference model's entry points, which ldpc_mdl.c replaces
 * when it is linked; a test that asks for the model then fails here.
 * ------------------------------------------------------------------------- */
__attribute__((weak)) int ldpc_mdl_decode(int iters)
{
    (void)iters;
    return -1;
}

__attribute__((weak)) int ldpc_mdl_result(int which)
{
    (void)which;
    return -1;
}

__attribute__((weak)) int ldpc_mdl_dw_word(int col, int w)
{
    (void)col;
    (void)w;
    return 0;
}

__attribute__((weak)) int ldpc_mdl_dx_word(int col, int w)
{
    (void)col;
    (void)w;
    return 0;
}

#ifdef __cplusplus
}
#endif
