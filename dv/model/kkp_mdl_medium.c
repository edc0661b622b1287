/* ============================================================================
 * kkp_mdl_medium.c : fragments recorded from the block's NRZ
 * ============================================================================ */
#include <stdlib.h>
#include <string.h>

#include "kkp_mdl_medium.h"

typedef struct {
    int       seq;
    uint32_t  lba;
    int       frag;
    int       bits;
    int       have;
    int       broken;
    uint8_t  *nrz;
    uint8_t  *code;
} medium_frag_t;

struct kkp_medium {
    int            count;
    medium_frag_t *frag;
};

kkp_medium_t *kkp_medium_new(void)
{
    return (kkp_medium_t *)calloc(1, sizeof(kkp_medium_t));
}

void kkp_medium_free(kkp_medium_t *medium)
{
    int k;

    if (!medium)
        return;
    for (k = 0; k < medium->count; k++) {
        free(medium->frag[k].nrz);
        free(medium->frag[k].code);
    }
    free(medium->frag);
    free(medium);
}

void kkp_medium_expect(kkp_medium_t *medium, int seq, uint32_t lba, int frag, int bits)
{
    medium_frag_t *f;

    medium->frag = (medium_frag_t *)realloc(medium->frag,
                                            (size_t)(medium->count + 1) * sizeof *medium->frag);
    f = &medium->frag[medium->count++];
    memset(f, 0, sizeof *f);
    f->seq = seq;
    f->lba = lba;
    f->frag = frag;
    f->bits = bits;
    f->nrz = (uint8_t *)calloc((size_t)bits, 1);
    f->code = (uint8_t *)calloc((size_t)bits, 1);
}

/* ---------------------------------------------------------------------------
 * Recording
 * ------------------------------------------------------------------------- */
void kkp_medium_word(kkp_medium_t *medium, int seq, int data, int pcomp)
{
    medium_frag_t *f = NULL;
    int k;
    int j;

    for (k = medium->count - 1; k >= 0; k--) {
        if (medium->frag[k].seq == seq) {
            f = &medium->frag[k];
            break;
        }
    }
    if (!f)
        return;

    /* a word beyond the fragment spoils the recording */
    if (f->have + 8 > f->bits) {
        f->broken = 1;
        return;
    }
    for (j = 0; j < 8; j++) {
        f->nrz[f->have + j] = (uint8_t)((data >> j) & 1);
        f->code[f->have + j] = (uint8_t)((pcomp >> (2 * j)) & 3);
    }
    f->have += 8;
}

int kkp_medium_find(kkp_medium_t *medium, uint32_t lba, int frag, uint8_t *nrz, uint8_t *code)
{
    int k;

    for (k = medium->count - 1; k >= 0; k--) {
        medium_frag_t *f = &medium->frag[k];

        if (f->lba != lba || f->frag != frag || f->broken || f->have != f->bits)
            continue;
        memcpy(nrz, f->nrz, (size_t)f->bits);
        memcpy(code, f->code, (size_t)f->bits);
        return f->bits;
    }
    return 0;
}
