/* ============================================================================
 * kkp_mdl_ldpc.c : bit-true layered normalized min-sum decoder
 * ============================================================================ */
#include <stdlib.h>
#include <string.h>

#include "kkp_mdl.h"

#define APP_MAX 127
#define MAG_MAX 31
#define EXT_MAX 31
#define MAX_DEG 32

/* ---------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */
static int clamp_sym(int value, int limit)
{
    return value > limit ? limit : (value < -limit ? -limit : value);
}

static int normalize(int x)
{
    return (3 * x + 2) / 4;
}

/* ---------------------------------------------------------------------------
 * One pass
 * ------------------------------------------------------------------------- */
void kkp_ldpc_decode(const kkp_code_t *code, const int8_t *llr, uint32_t lba, int iters,
                     kkp_dec_result_t *res)
{
    kkp_ldpc_decode_own(code, llr, llr, 0, lba, iters, res);
}

void kkp_ldpc_decode_own(const kkp_code_t *code, const int8_t *llr, const int8_t *own,
                         int shift, uint32_t lba, int iters, kkp_dec_result_t *res)
{
    static int app[KKP_CW_BITS];
    static uint8_t n1[KKP_ROWS][KKP_Z];
    static uint8_t n2[KKP_ROWS][KKP_Z];
    static uint8_t idx[KKP_ROWS][KKP_Z];
    static uint8_t sign[KKP_CIRCS][KKP_Z];
    static uint8_t hard[KKP_CW_BITS];
    static uint8_t scr[KKP_INFO_BITS];
    int stored[KKP_ROWS];
    int max_iters = iters <= 0 ? 1 : iters;
    int clean_run = 0;
    int converged = 0;
    int used = max_iters;
    int it;
    int layer;
    int n;
    uint32_t crc;
    uint32_t received = 0;

    for (n = 0; n < KKP_CW_BITS; n++)
        app[n] = llr[n];
    memset(stored, 0, sizeof stored);

    for (it = 0; it < max_iters && !converged; it++) {
        for (layer = 0; layer < KKP_ROWS && !converged; layer++) {
            int first = code->layer_start[layer];
            int degree = code->layer_start[layer + 1] - first;
            int s_flag = 0;
            int c_flag = 0;
            int m;

            for (m = 0; m < KKP_Z; m++) {
                int v[MAX_DEG];
                int h[MAX_DEG];
                int q[MAX_DEG];
                int addr[MAX_DEG];
                int min1 = MAG_MAX;
                int min2 = MAG_MAX;
                int at = 0;
                int parity_q = 0;
                int parity_h = 0;
                int e;

                for (e = 0; e < degree; e++) {
                    int col = code->edge_col[first + e];
                    int shift = code->edge_shift[first + e];
                    int a;
                    int r = 0;
                    int mag;

                    addr[e] = col * KKP_Z + (m + shift) % KKP_Z;
                    a = app[addr[e]];
                    if (stored[layer]) {
                        r = e == idx[layer][m] ? n2[layer][m] : n1[layer][m];
                        if (sign[first + e][m])
                            r = -r;
                    }
                    v[e] = clamp_sym(a - r, APP_MAX);
                    mag = abs(v[e]) < MAG_MAX ? abs(v[e]) : MAG_MAX;
                    q[e] = v[e] >= 0;
                    h[e] = a >= 0;
                    parity_q ^= q[e];
                    parity_h ^= h[e];
                    if (mag < min1) {
                        min2 = min1;
                        min1 = mag;
                        at = e;
                    } else if (mag < min2) {
                        min2 = mag;
                    }
                }
                s_flag |= parity_h;

                for (e = 0; e < degree; e++) {
                    int magnitude = normalize(e == at ? min2 : min1);
                    int positive = parity_q ^ q[e];
                    int message = positive ? magnitude : -magnitude;
                    int updated = clamp_sym(v[e] + message, APP_MAX);

                    c_flag |= (updated >= 0) != h[e];
                    app[addr[e]] = updated;
                    sign[first + e][m] = (uint8_t)!positive;
                }
                n1[layer][m] = (uint8_t)normalize(min1);
                n2[layer][m] = (uint8_t)normalize(min2);
                idx[layer][m] = (uint8_t)at;
            }
            stored[layer] = 1;

            clean_run = (!s_flag && !c_flag) ? clean_run + 1 : 0;
            if (clean_run == KKP_ROWS) {
                converged = 1;
                used = it + 1;
            }
        }
    }

    /* results */
    for (n = 0; n < KKP_CW_BITS; n++)
        hard[n] = app[n] >= 0;
    kkp_scrambler(scr, KKP_INFO_BITS);
    for (n = 0; n < KKP_INFO_BITS; n++)
        res->info[n] = hard[n] ^ scr[n];
    crc = kkp_crc_bits(~lba, res->info, KKP_USER_BITS);
    for (n = 0; n < 32; n++)
        received |= (uint32_t)res->info[KKP_USER_BITS + n] << (31 - n);
    res->unsat = converged ? 0 : kkp_code_unsat(code, hard);
    /* a pass not stopped early has converged when its final decisions satisfy every check */
    res->ok = converged || res->unsat == 0;
    res->crc_ok = crc == received;
    res->iters = used;
    res->stopped = converged;

    /* the scaled APP is wide enough for a shift of 4, so only the result saturates */
    for (n = 0; n < KKP_CW_BITS; n++)
        res->ext[n] = (int8_t)clamp_sym(app[n] * (1 << shift) - own[n], EXT_MAX);
}
