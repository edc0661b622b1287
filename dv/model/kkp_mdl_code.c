/* ============================================================================
 * kkp_mdl_code.c : QC-LDPC code table, checks, encoder and syndrome
 * ============================================================================ */
#include <stdio.h>
#include <string.h>

#include "kkp_mdl.h"

#if defined(__has_include)
#if __has_include("kkp_ldpc_code.h")
#include "kkp_ldpc_code.h"
#define KKP_HAVE_CODE_TABLE 1
#endif
#endif

/* ---------------------------------------------------------------------------
 * Load from the generated table
 * ------------------------------------------------------------------------- */
int kkp_code_load(kkp_code_t *code, char *err, size_t errlen)
{
    int row;
    int col;

    for (row = 0; row < KKP_ROWS; row++)
        for (col = 0; col < KKP_COLS; col++)
            code->shift[row][col] = -1;

#ifdef KKP_HAVE_CODE_TABLE
    if (kkp_code_from_table(code) != 0) {
        snprintf(err, errlen, "LDPC code table cannot be read");
        return -1;
    }
    for (row = 0; row <= KKP_ROWS; row++)
        code->layer_start[row] = kkp_ldpc_layer_start[row];
    for (col = 0; col < KKP_CIRCS; col++) {
        code->edge_col[col] = kkp_ldpc_edge_col[col];
        code->edge_shift[col] = kkp_ldpc_edge_shift[col];
    }
    return kkp_code_check(code, err, errlen);
#else
    snprintf(err, errlen, "LDPC code table kkp_ldpc_code.h is missing");
    return -1;
#endif
}

/* ---------------------------------------------------------------------------
 * Structure rules
 * ------------------------------------------------------------------------- */
int kkp_code_check(const kkp_code_t *code, char *err, size_t errlen)
{
    int row;
    int col;
    int total = 0;
    int parity_rows[3] = {0, 5, 9};

    for (row = 0; row < KKP_ROWS; row++) {
        int degree = 0;

        for (col = 0; col < KKP_COLS; col++) {
            int shift = code->shift[row][col];

            if (shift >= KKP_Z || shift < -1) {
                snprintf(err, errlen, "shift %d out of range at row %d column %d", shift, row,
                         col);
                return -1;
            }
            degree += shift >= 0;
        }
        if (degree < 27 || degree > 29) {
            snprintf(err, errlen, "row %d has degree %d", row, degree);
            return -1;
        }
        total += degree;
    }
    if (total != KKP_CIRCS) {
        snprintf(err, errlen, "%d circulants instead of %d", total, KKP_CIRCS);
        return -1;
    }

    /* edge order lists every block of each layer once */
    if (code->layer_start[0] != 0 || code->layer_start[KKP_ROWS] != KKP_CIRCS) {
        snprintf(err, errlen, "layer starts do not cover the %d edges", KKP_CIRCS);
        return -1;
    }
    for (row = 0; row < KKP_ROWS; row++) {
        int listed[KKP_COLS];
        int edge;
        int seen = 0;

        memset(listed, 0, sizeof listed);
        for (edge = code->layer_start[row]; edge < code->layer_start[row + 1]; edge++) {
            col = code->edge_col[edge];
            if (col < 0 || col >= KKP_COLS || code->shift[row][col] != code->edge_shift[edge] ||
                listed[col]) {
                snprintf(err, errlen, "edge %d does not match layer %d", edge, row);
                return -1;
            }
            listed[col] = 1;
            seen++;
        }
        for (col = 0, total = 0; col < KKP_COLS; col++)
            total += code->shift[row][col] >= 0;
        if (seen != total) {
            snprintf(err, errlen, "layer %d lists %d edges of %d", row, seen, total);
            return -1;
        }
    }

    /* information columns */
    for (col = 0; col < KKP_INFO_COLS; col++) {
        int weight = 0;

        for (row = 0; row < KKP_ROWS; row++) {
            int next = (row + 1) % KKP_ROWS;

            weight += code->shift[row][col] >= 0;
            if (code->shift[row][col] >= 0 && code->shift[next][col] >= 0) {
                snprintf(err, errlen, "column %d sits in adjacent rows %d and %d", col, row,
                         next);
                return -1;
            }
        }
        if (weight != 3) {
            snprintf(err, errlen, "information column %d has weight %d", col, weight);
            return -1;
        }
    }

    /* first parity column: shifts a, b, a in rows 0, 5 and 9 */
    for (row = 0; row < KKP_ROWS; row++) {
        int want = row == parity_rows[0] || row == parity_rows[1] || row == parity_rows[2];

        if ((code->shift[row][KKP_INFO_COLS] >= 0) != want) {
            snprintf(err, errlen, "first parity column is not in rows 0, 5 and 9");
            return -1;
        }
    }
    if (code->shift[0][KKP_INFO_COLS] != code->shift[9][KKP_INFO_COLS]) {
        snprintf(err, errlen, "first parity column shifts in rows 0 and 9 differ");
        return -1;
    }

    /* dual diagonal */
    for (col = KKP_INFO_COLS + 1; col < KKP_COLS; col++) {
        int j = col - KKP_INFO_COLS;

        for (row = 0; row < KKP_ROWS; row++) {
            int want = row == j - 1 || row == j;

            if ((code->shift[row][col] >= 0) != want) {
                snprintf(err, errlen, "parity column %d is not dual-diagonal", j);
                return -1;
            }
        }
        if (code->shift[j - 1][col] != code->shift[j][col]) {
            snprintf(err, errlen, "parity column %d has two different shifts", j);
            return -1;
        }
    }
    return 0;
}

/* ---------------------------------------------------------------------------
 * Circulant product
 * ------------------------------------------------------------------------- */
/* Row m of a circulant with shift s connects to bit (m + s) mod Z of its
 * column, so the product adds x[(m + s) mod Z] into row m. */
static void add_rotated(uint8_t *acc, const uint8_t *x, int shift)
{
    int m;

    for (m = 0; m < KKP_Z; m++)
        acc[m] ^= x[(m + shift) % KKP_Z];
}

/* Solve P^shift y = t for y. */
static void unrotate(uint8_t *y, const uint8_t *t, int shift)
{
    int n;

    for (n = 0; n < KKP_Z; n++)
        y[n] = t[(n - shift + KKP_Z) % KKP_Z];
}

/* ---------------------------------------------------------------------------
 * Encoder
 * ------------------------------------------------------------------------- */
void kkp_code_encode(const kkp_code_t *code, const uint8_t *info, uint8_t *cw)
{
    uint8_t lambda[KKP_ROWS][KKP_Z];
    uint8_t sum[KKP_Z];
    uint8_t temp[KKP_Z];
    const int p0 = KKP_INFO_COLS;
    int row;
    int col;
    int m;

    memcpy(cw, info, KKP_INFO_BITS);
    memset(lambda, 0, sizeof lambda);
    for (row = 0; row < KKP_ROWS; row++)
        for (col = 0; col < KKP_INFO_COLS; col++)
            if (code->shift[row][col] >= 0)
                add_rotated(lambda[row], info + col * KKP_Z, code->shift[row][col]);

    /* first parity column from the sum of all rows */
    memset(sum, 0, sizeof sum);
    for (row = 0; row < KKP_ROWS; row++)
        for (m = 0; m < KKP_Z; m++)
            sum[m] ^= lambda[row][m];
    unrotate(cw + p0 * KKP_Z, sum, code->shift[5][p0]);

    /* dual-diagonal recursion over rows 0 to 8 */
    for (row = 0; row < KKP_ROWS - 1; row++) {
        int next = p0 + row + 1;

        memcpy(temp, lambda[row], KKP_Z);
        if (code->shift[row][p0] >= 0)
            add_rotated(temp, cw + p0 * KKP_Z, code->shift[row][p0]);
        if (row > 0)
            add_rotated(temp, cw + (p0 + row) * KKP_Z, code->shift[row][p0 + row]);
        unrotate(cw + next * KKP_Z, temp, code->shift[row][next]);
    }
}

/* ---------------------------------------------------------------------------
 * Syndrome weight
 * ------------------------------------------------------------------------- */
int kkp_code_unsat(const kkp_code_t *code, const uint8_t *cw)
{
    uint8_t check[KKP_Z];
    int row;
    int col;
    int m;
    int unsat = 0;

    for (row = 0; row < KKP_ROWS; row++) {
        memset(check, 0, sizeof check);
        for (col = 0; col < KKP_COLS; col++)
            if (code->shift[row][col] >= 0)
                add_rotated(check, cw + col * KKP_Z, code->shift[row][col]);
        for (m = 0; m < KKP_Z; m++)
            unsat += check[m];
    }
    return unsat;
}
