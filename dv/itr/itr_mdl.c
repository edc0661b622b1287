/* ============================================================================
 * itr_mdl.c : DPI access to the bit-true read-chain model
 * ============================================================================ */
#include <string.h>

#include "../model/kkp_mdl_read.h"

#ifdef __cplusplus
extern "C" {
#endif

static rd_chain_t *chain;
static rd_cfg_t    cfg;
static int         readers;
static int         lanes;

/* regs: TA_THR, TA_GUARD, LOOP_GAIN, SKEW, FE_CFG; zone: eight words */
void mdl_init(int nreaders, int nlanes, const int *regs, const int *zone)
{
    if (chain)
        rd_free(chain);
    readers = nreaders;
    lanes = nlanes;
    chain = rd_new(readers, lanes);
    memset(&cfg, 0, sizeof cfg);
    cfg.ta_thr    = (uint32_t)regs[0];
    cfg.ta_guard  = (uint32_t)regs[1];
    cfg.loop_gain = (uint32_t)regs[2];
    cfg.skew      = (uint32_t)regs[3];
    cfg.fe_cfg    = (uint32_t)regs[4];
    for (int k = 0; k < 8; k++)
        cfg.zone[k] = (uint32_t)zone[k];
}

/* zone: eight words, in force from the next cycle on */
void mdl_zone(const int *zone)
{
    for (int k = 0; k < 8; k++)
        cfg.zone[k] = (uint32_t)zone[k];
}

void mdl_cycle(const int *adc, int gate, int cmd_first)
{
    int block[RD_READERS][RD_LANES];

    memset(block, 0, sizeof block);
    for (int r = 0; r < readers; r++)
        for (int l = 0; l < lanes; l++)
            block[r][l] = adc[r * lanes + l];
    rd_cycle(chain, &cfg, block, gate, cmd_first);
}

/* mark: vld, sof, sof_cmd, eof, sof_next */
void mdl_fe(int *smp, int *era, int *mark)
{
    const rd_fe_t *fe = rd_fe(chain);

    for (int r = 0; r < readers; r++) {
        for (int l = 0; l < lanes; l++) {
            smp[r * lanes + l] = fe->smp[r][l];
            era[r * lanes + l] = fe->era[r][l];
        }
    }
    mark[0] = fe->vld;
    mark[1] = fe->sof;
    mark[2] = fe->sof_cmd;
    mark[3] = fe->eof;
    mark[4] = fe->sof_next;
}

/* mark: cnt, sof, sof_cmd, eof */
void mdl_bd(int *smp, int *era, int *mark)
{
    const rd_bd_t *bd = rd_bd(chain);

    for (int r = 0; r < readers; r++)
        for (int l = 0; l < lanes; l++)
            smp[r * lanes + l] = bd->smp[r][l];
    for (int l = 0; l < lanes; l++)
        era[l] = bd->era[l];
    mark[0] = bd->cnt;
    mark[1] = bd->sof;
    mark[2] = bd->sof_cmd;
    mark[3] = bd->eof;
}

#ifdef __cplusplus
}
#endif
