/*
 * ehn_drv.c: small driver for the Ermine-HN register block (see ehn_drv.h).
 * Every access goes through the integrator's hooks; the first failing access ends the call.
 */
#include "ehn_drv.h"
#include "ehn_regs.h"

static int ehn_rd(const ehn_dev_t *dev, uint32_t offset, uint32_t *value)
{
    return (dev->read32(dev->ctx, offset, value) == 0) ? EHN_OK : EHN_ERR_BUS;
}

static int ehn_wr(const ehn_dev_t *dev, uint32_t offset, uint32_t value)
{
    return (dev->write32(dev->ctx, offset, value) == 0) ? EHN_OK : EHN_ERR_BUS;
}

static unsigned ehn_field(uint32_t value, uint32_t mask, unsigned lsb)
{
    return (unsigned)((value & mask) >> lsb);
}

int ehn_read_info(const ehn_dev_t *dev, ehn_info_t *info)
{
    uint32_t info0;
    uint32_t info1;
    int rc;

    rc = ehn_rd(dev, HN_ID, &info->id);
    if (rc != EHN_OK) {
        return rc;
    }
    if (info->id != HN_ID_VALUE) {
        return EHN_ERR_ID;
    }
    rc = ehn_rd(dev, HN_CFG_INFO0, &info0);
    if (rc != EHN_OK) {
        return rc;
    }
    rc = ehn_rd(dev, HN_CFG_INFO1, &info1);
    if (rc != EHN_OK) {
        return rc;
    }
    info->n_ccp = ehn_field(info0, HN_CFG_INFO0_N_CCP_MASK, HN_CFG_INFO0_N_CCP_LSB);
    info->n_iop = ehn_field(info0, HN_CFG_INFO0_N_IOP_MASK, HN_CFG_INFO0_N_IOP_LSB);
    info->n_mem = ehn_field(info0, HN_CFG_INFO0_N_MEM_MASK, HN_CFG_INFO0_N_MEM_LSB);
    info->trk_depth = 1u << ehn_field(info0, HN_CFG_INFO0_TRK_LOG2_MASK,
                                      HN_CFG_INFO0_TRK_LOG2_LSB);
    info->sf_sets = 1u << ehn_field(info1, HN_CFG_INFO1_SETS_LOG2_MASK,
                                    HN_CFG_INFO1_SETS_LOG2_LSB);
    info->sf_ways = ehn_field(info1, HN_CFG_INFO1_WAYS_MASK, HN_CFG_INFO1_WAYS_LSB);
    info->iop_data_w = 8u * ehn_field(info1, HN_CFG_INFO1_IOP_BYTES_MASK,
                                      HN_CFG_INFO1_IOP_BYTES_LSB);
    info->pa_w = ehn_field(info1, HN_CFG_INFO1_PA_W_MASK, HN_CFG_INFO1_PA_W_LSB);
    return EHN_OK;
}

int ehn_bringup(const ehn_dev_t *dev, const ehn_bringup_t *cfg)
{
    ehn_info_t info;
    uint32_t portcfg;
    unsigned n;
    int rc;

    rc = ehn_read_info(dev, &info);
    if (rc != EHN_OK) {
        return rc;
    }
    if (cfg->proto > PROTO_MESIF || (cfg->flt_en & ~HN_FLT_ALL_MASK) != 0u) {
        return EHN_ERR_ARG;
    }
    if (info.n_ccp < 32u && (cfg->rc_ports >> info.n_ccp) != 0u) {
        return EHN_ERR_ARG;
    }
    /* Requests are admitted only after HN_CTRL.EN is set, so the order below is free. */
    rc = ehn_wr(dev, HN_MODE, (uint32_t)cfg->proto << HN_MODE_PROTO_LSB);
    if (rc != EHN_OK) {
        return rc;
    }
    for (n = 0u; n < info.n_ccp; n++) {
        rc = ehn_rd(dev, HN_PORTCFG(n), &portcfg);
        if (rc != EHN_OK) {
            return rc;
        }
        portcfg &= ~HN_PORTCFG_CLASS_MASK;
        if (((cfg->rc_ports >> n) & 1u) != 0u) {
            portcfg |= CLASS_RC << HN_PORTCFG_CLASS_B;
        }
        rc = ehn_wr(dev, HN_PORTCFG(n), portcfg);
        if (rc != EHN_OK) {
            return rc;
        }
    }
    rc = ehn_wr(dev, HN_TMO_SNP, cfg->tmo_snp);
    if (rc != EHN_OK) {
        return rc;
    }
    rc = ehn_wr(dev, HN_TMO_REQ, cfg->tmo_req);
    if (rc != EHN_OK) {
        return rc;
    }
    rc = ehn_wr(dev, HN_FLT_EN, cfg->flt_en);
    if (rc != EHN_OK) {
        return rc;
    }
    return ehn_wr(dev, HN_CTRL, HN_CTRL_EN_MASK);
}

int ehn_fault_status(const ehn_dev_t *dev, uint32_t *status)
{
    return ehn_rd(dev, HN_FLT_STATUS, status);
}

int ehn_fault_clear(const ehn_dev_t *dev, uint32_t mask)
{
    return ehn_wr(dev, HN_FLT_STATUS, mask & HN_FLT_ALL_MASK);
}
