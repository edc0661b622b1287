/* ============================================================================
 * kkp_mdl_medium.h : fragments recorded from the block's NRZ
 * ============================================================================ */
#ifndef KKP_MDL_MEDIUM_H
#define KKP_MDL_MEDIUM_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct kkp_medium kkp_medium_t;

kkp_medium_t *kkp_medium_new(void);
void kkp_medium_free(kkp_medium_t *medium);

/* A write fragment the block is expected to drive, in the order of the
 * write fragments of the script (sequence number seq from 0) */
void kkp_medium_expect(kkp_medium_t *medium, int seq, uint32_t lba, int frag, int bits);

/* An NRZ word the block drove in write fragment seq: 8 bits, bit 0 first,
 * with a 2-bit precompensation code per bit */
void kkp_medium_word(kkp_medium_t *medium, int seq, int data, int pcomp);

/* The newest complete recording of fragment frag of lba. Returns its bits
 * and fills nrz and code, or returns 0 when there is none. */
int kkp_medium_find(kkp_medium_t *medium, uint32_t lba, int frag, uint8_t *nrz, uint8_t *code);

#ifdef __cplusplus
}
#endif

#endif
