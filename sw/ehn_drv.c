/*
 * ehn_drv.c: small driver for the Ermine-HN register block (see ehn_drv.h).
 * Every access goes through the integrator's hooks; the first failing access ends the call.
 */
#include "ehn_drv.h"

/* Short names for the generated offsets and fields used below */
#define R(name)            EHN_REGMAP__##name##_OFFSET
#define F_BM(reg, field)   EHN_REGMAP__##reg##__##field##_bm
#define F_BP(reg, field)   EHN_REGMAP__##reg##__##field##_bp
#define PORTCFG(n)         EHN_REGMAP__HN_PORTCFG_N_OFFSET(n)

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

    rc = ehn_rd(dev, R(HN_ID), &info->id);
    if (rc != EHN_OK) {
        return rc;
    }
    if (info->id != EHN_REGMAP__HN_ID__VALUE_reset) {
        return EHN_ERR_ID;
    }
    rc = ehn_rd(dev, R(HN_CFG_INFO0), &info0);
    if (rc != EHN_OK) {
        return rc;
    }
    rc = ehn_rd(dev, R(HN_CFG_INFO1), &info1);
    if (rc != EHN_OK) {
        return rc;
    }
    info->n_ccp = ehn_field(info0, F_BM(HN_CFG_INFO0, N_CCP), F_BP(HN_CFG_INFO0, N_CCP));
    info->n_iop = ehn_field(info0, F_BM(HN_CFG_INFO0, N_IOP), F_BP(HN_CFG_INFO0, N_IOP));
    info->n_mem = ehn_field(info0, F_BM(HN_CFG_INFO0, N_MEM), F_BP(HN_CFG_INFO0, N_MEM));
    info->trk_depth = 1u << ehn_field(info0, F_BM(HN_CFG_INFO0, TRK_LOG2),
                                      F_BP(HN_CFG_INFO0, TRK_LOG2));
    info->sf_sets = 1u << ehn_field(info1, F_BM(HN_CFG_INFO1, SETS_LOG2),
                                    F_BP(HN_CFG_INFO1, SETS_LOG2));
    info->sf_ways = ehn_field(info1, F_BM(HN_CFG_INFO1, WAYS), F_BP(HN_CFG_INFO1, WAYS));
    info->iop_data_w = 8u * ehn_field(info1, F_BM(HN_CFG_INFO1, IOP_BYTES),
                                      F_BP(HN_CFG_INFO1, IOP_BYTES));
    info->pa_w = ehn_field(info1, F_BM(HN_CFG_INFO1, PA_W), F_BP(HN_CFG_INFO1, PA_W));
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
    if (cfg->proto > EHN_PROTO_MESIF || (cfg->flt_en & ~EHN_FLT_ALL_MASK) != 0u) {
        return EHN_ERR_ARG;
    }
    if (info.n_ccp < 32u && (cfg->rc_ports >> info.n_ccp) != 0u) {
        return EHN_ERR_ARG;
    }
    /* HN_MODE and the classes are written while HN_CTRL.EN is still 0 (PSLVERR otherwise). */
    rc = ehn_wr(dev, R(HN_MODE), (uint32_t)cfg->proto << F_BP(HN_MODE, PROTO));
    if (rc != EHN_OK) {
        return rc;
    }
    for (n = 0u; n < info.n_ccp; n++) {
        rc = ehn_rd(dev, PORTCFG(n), &portcfg);
        if (rc != EHN_OK) {
            return rc;
        }
        portcfg &= ~F_BM(HN_PORTCFG, CLASS);
        if (((cfg->rc_ports >> n) & 1u) != 0u) {
            portcfg |= EHN_CLASS_RC << F_BP(HN_PORTCFG, CLASS);
        }
        rc = ehn_wr(dev, PORTCFG(n), portcfg);
        if (rc != EHN_OK) {
            return rc;
        }
    }
    rc = ehn_wr(dev, R(HN_TMO_SNP), cfg->tmo_snp);
    if (rc != EHN_OK) {
        return rc;
    }
    rc = ehn_wr(dev, R(HN_TMO_REQ), cfg->tmo_req);
    if (rc != EHN_OK) {
        return rc;
    }
    rc = ehn_wr(dev, R(HN_FLT_EN), cfg->flt_en);
    if (rc != EHN_OK) {
        return rc;
    }
    return ehn_wr(dev, R(HN_CTRL), F_BM(HN_CTRL, EN));
}

int ehn_fault_status(const ehn_dev_t *dev, uint32_t *status)
{
    return ehn_rd(dev, R(HN_FLT_STATUS), status);
}

int ehn_fault_clear(const ehn_dev_t *dev, uint32_t mask)
{
    return ehn_wr(dev, R(HN_FLT_STATUS), mask & EHN_FLT_ALL_MASK);
}

int ehn_fault_log_read(const ehn_dev_t *dev, ehn_fault_log_t *log)
{
    uint32_t log0;
    uint32_t log1;
    uint32_t log2;
    uint32_t ovf;
    int rc;

    rc = ehn_rd(dev, R(HN_FLT_LOG0), &log0);
    if (rc == EHN_OK) {
        rc = ehn_rd(dev, R(HN_FLT_LOG1), &log1);
    }
    if (rc == EHN_OK) {
        rc = ehn_rd(dev, R(HN_FLT_LOG2), &log2);
    }
    if (rc == EHN_OK) {
        rc = ehn_rd(dev, R(HN_FLT_OVF), &ovf);
    }
    if (rc != EHN_OK) {
        return rc;
    }
    log->valid = ehn_field(log0, F_BM(HN_FLT_LOG0, VALID), F_BP(HN_FLT_LOG0, VALID));
    log->cls = ehn_field(log0, F_BM(HN_FLT_LOG0, CLASS), F_BP(HN_FLT_LOG0, CLASS));
    log->src = ehn_field(log0, F_BM(HN_FLT_LOG0, SRC), F_BP(HN_FLT_LOG0, SRC));
    log->port = ehn_field(log0, F_BM(HN_FLT_LOG0, PORT), F_BP(HN_FLT_LOG0, PORT));
    log->trk = ehn_field(log0, F_BM(HN_FLT_LOG0, TRK), F_BP(HN_FLT_LOG0, TRK));
    log->addr = ((uint64_t)(log2 & F_BM(HN_FLT_LOG2, ADDR_HI)) << 32) | log1;
    log->overflow = ehn_field(ovf, F_BM(HN_FLT_OVF, OVF), F_BP(HN_FLT_OVF, OVF));
    return EHN_OK;
}

int ehn_fault_log_clear(const ehn_dev_t *dev)
{
    /* Re-arm only: a fault from here on is logged. HN_FLT_OVF is left as it is, so a fault
     * that came after the caller last read the log, and found it full, keeps its OVF and
     * LOST bits for the caller's next ehn_fault_log_take (which reports and clears them). */
    return ehn_wr(dev, R(HN_FLT_OVF), F_BM(HN_FLT_OVF, CLR_LOG));
}

/* The self-test's own re-arm: the log and the flags are the test's while it runs, so the
 * flags seen after the re-arm are cleared (write one to clear exactly those bits). */
static int ehn_selftest_log_reset(const ehn_dev_t *dev)
{
    uint32_t ovf;
    int rc;

    rc = ehn_fault_log_clear(dev);
    if (rc == EHN_OK) {
        rc = ehn_rd(dev, R(HN_FLT_OVF), &ovf);
    }
    if (rc != EHN_OK) {
        return rc;
    }
    ovf &= F_BM(HN_FLT_OVF, OVF) | F_BM(HN_FLT_OVF, LOST);
    return (ovf != 0u) ? ehn_wr(dev, R(HN_FLT_OVF), ovf) : EHN_OK;
}

int ehn_fault_log_take(const ehn_dev_t *dev, ehn_fault_log_t *log, ehn_fault_detail_t *detail)
{
    uint32_t log0;
    uint32_t ovf;
    int rc;

    rc = ehn_fault_log_read(dev, log);
    if (rc == EHN_OK) {
        rc = ehn_rd(dev, R(HN_FLT_LOG0), &log0);
    }
    if (rc == EHN_OK) {
        rc = ehn_wr(dev, R(HN_FLT_OVF), F_BM(HN_FLT_OVF, CLR_LOG));
    }
    if (rc == EHN_OK) {
        rc = ehn_rd(dev, R(HN_FLT_OVF), &ovf);
    }
    if (rc != EHN_OK) {
        return rc;
    }
    log->overflow = ehn_field(ovf, F_BM(HN_FLT_OVF, OVF), F_BP(HN_FLT_OVF, OVF));
    if (detail != 0) {
        detail->lost = ehn_field(ovf, F_BM(HN_FLT_OVF, LOST), F_BP(HN_FLT_OVF, LOST));
        detail->way = ehn_field(log0, F_BM(HN_FLT_LOG0, WAY), F_BP(HN_FLT_LOG0, WAY));
        detail->aset = ehn_field(log0, F_BM(HN_FLT_LOG0, ASET), F_BP(HN_FLT_LOG0, ASET));
    }
    ovf &= F_BM(HN_FLT_OVF, OVF) | F_BM(HN_FLT_OVF, LOST);
    return (ovf != 0u) ? ehn_wr(dev, R(HN_FLT_OVF), ovf) : EHN_OK;
}

int ehn_fault_counts(const ehn_dev_t *dev, uint8_t counts[EHN_FLT_SRC_POSITIONS])
{
    uint32_t word;
    unsigned n;
    unsigned k;
    int rc;

    for (n = 0u; n < EHN_FLT_SRC_POSITIONS / 4u; n++) {
        rc = ehn_rd(dev, EHN_REGMAP__HN_FLT_CNT_N_OFFSET(n), &word);
        if (rc != EHN_OK) {
            return rc;
        }
        for (k = 0u; k < 4u; k++) {
            counts[4u * n + k] = (uint8_t)(word >> (8u * k));
        }
    }
    return EHN_OK;
}

int ehn_inject_at(const ehn_dev_t *dev, unsigned sel, unsigned port, unsigned kind,
                  uint32_t where, unsigned max_polls)
{
    uint32_t errinj;
    unsigned poll;
    int rc;

    if (sel == EHN_ERRINJ_SEL_NONE || sel > EHN_ERRINJ_SEL_DIR_STATE ||
        (sel > EHN_ERRINJ_SEL_TMO && sel < EHN_ERRINJ_SEL_MEM_RESP) ||
        port > (F_BM(HN_ERRINJ, PORT) >> F_BP(HN_ERRINJ, PORT)) ||
        kind > EHN_ERRINJ_KIND_MEM ||
        (where & ~(F_BM(HN_ERRINJ1, WAY) | F_BM(HN_ERRINJ1, WORD) | F_BM(HN_ERRINJ1, LINK) |
                   F_BM(HN_ERRINJ1, ENTRY) | F_BM(HN_ERRINJ1, ENTRY_SEL))) != 0u ||
        ehn_field(where, F_BM(HN_ERRINJ1, WORD), F_BP(HN_ERRINJ1, WORD)) > EHN_ERRINJ_WORD_TAG) {
        return EHN_ERR_ARG;
    }
    /* The selection first: the block reads HN_ERRINJ1 when it applies the injection. */
    rc = ehn_wr(dev, R(HN_ERRINJ1), where);
    errinj = ((uint32_t)sel << F_BP(HN_ERRINJ, SEL)) | ((uint32_t)port << F_BP(HN_ERRINJ, PORT)) |
             ((uint32_t)kind << F_BP(HN_ERRINJ, KIND));
    if (rc == EHN_OK) {
        rc = ehn_wr(dev, R(HN_ERRINJ), errinj);
    }
    for (poll = 0u; rc == EHN_OK && poll < max_polls; poll++) {
        rc = ehn_rd(dev, R(HN_ERRINJ), &errinj);
        if (rc == EHN_OK &&
            ehn_field(errinj, F_BM(HN_ERRINJ, SEL), F_BP(HN_ERRINJ, SEL)) ==
                EHN_ERRINJ_SEL_NONE) {
            return EHN_OK;
        }
    }
    return (rc != EHN_OK) ? rc : EHN_ERR_TIMEOUT;
}

int ehn_inject(const ehn_dev_t *dev, unsigned sel, unsigned port, unsigned max_polls)
{
    return ehn_inject_at(dev, sel, port, EHN_ERRINJ_KIND_REQ, 0u, max_polls);
}

/* The source and class an injection raises (ehn_drv.h, ehn_selftest). */
static int ehn_selftest_expect(unsigned sel, unsigned kind, unsigned *src, unsigned *cls)
{
    *cls = EHN_FLT_CLASS_UNCORR;
    switch (sel) {
    case EHN_ERRINJ_SEL_SF_SGL:
        *src = EHN_FLT_SRC_SF_CORR;
        *cls = EHN_FLT_CLASS_CORR;
        return EHN_OK;
    case EHN_ERRINJ_SEL_SF_DBL:
        *src = EHN_FLT_SRC_SF_UNCORR;
        return EHN_OK;
    case EHN_ERRINJ_SEL_CCP_PAR:
        *src = EHN_FLT_SRC_CCP_PARITY;
        return EHN_OK;
    case EHN_ERRINJ_SEL_TMO:
        *src = (kind == EHN_ERRINJ_KIND_SNP)   ? EHN_FLT_SRC_SNP_TMO
               : (kind == EHN_ERRINJ_KIND_MEM) ? EHN_FLT_SRC_MEM_TMO
                                               : EHN_FLT_SRC_REQ_TMO;
        return EHN_OK;
    case EHN_ERRINJ_SEL_MEM_RESP:
        *src = EHN_FLT_SRC_MEM_RESP;
        return EHN_OK;
    case EHN_ERRINJ_SEL_IOP_PROTO:
        *src = EHN_FLT_SRC_IOP_PROTO;
        return EHN_OK;
    case EHN_ERRINJ_SEL_DIR_STATE:
        *src = EHN_FLT_SRC_DIR_STATE;
        return EHN_OK;
    default:
        return EHN_ERR_ARG;
    }
}

/* Inject and check: the source's status bit and the logged source and class. */
static int ehn_selftest_run(const ehn_dev_t *dev, unsigned sel, unsigned port, unsigned kind,
                            uint32_t where, unsigned src, unsigned cls, unsigned max_polls)
{
    ehn_fault_log_t log;
    uint32_t status;
    int rc;

    rc = ehn_selftest_log_reset(dev);
    if (rc == EHN_OK) {
        rc = ehn_fault_clear(dev, 1u << src);
    }
    if (rc == EHN_OK) {
        rc = ehn_inject_at(dev, sel, port, kind, where, max_polls);
    }
    if (rc == EHN_OK) {
        rc = ehn_fault_status(dev, &status);
    }
    if (rc == EHN_OK) {
        rc = ehn_fault_log_read(dev, &log);
    }
    if (rc != EHN_OK) {
        return rc;
    }
    if (((status >> src) & 1u) == 0u || log.valid == 0u || log.src != src || log.cls != cls) {
        return EHN_ERR_DETECT;
    }
    return EHN_OK;
}

int ehn_selftest_at(const ehn_dev_t *dev, unsigned sel, unsigned port, unsigned kind,
                    uint32_t where, unsigned max_polls)
{
    uint32_t fatal;
    uint32_t en;
    unsigned src;
    unsigned cls;
    int rc;
    int rc_restore;

    rc = ehn_selftest_expect(sel, kind, &src, &cls);
    if (rc != EHN_OK) {
        return rc;
    }
    rc = ehn_rd(dev, R(HN_FLT_FATAL), &fatal);
    if (rc == EHN_OK) {
        rc = ehn_rd(dev, R(HN_FLT_EN), &en);
    }
    if (rc != EHN_OK) {
        return rc;
    }
    /* Not fatal during the test, so fault_n stays high and no port is isolated. */
    rc = ehn_wr(dev, R(HN_FLT_FATAL), fatal & ~(1u << src));
    if (rc == EHN_OK) {
        rc = ehn_wr(dev, R(HN_FLT_EN), en | (1u << src));
    }
    if (rc == EHN_OK) {
        rc = ehn_selftest_run(dev, sel, port, kind, where, src, cls, max_polls);
    }
    /* Clear what the test raised before the fatal bit returns, then re-arm the log. */
    rc_restore = ehn_fault_clear(dev, 1u << src);
    if (rc_restore == EHN_OK) {
        rc_restore = ehn_selftest_log_reset(dev);
    }
    if (rc_restore == EHN_OK) {
        rc_restore = ehn_wr(dev, R(HN_FLT_FATAL), fatal);
    }
    if (rc_restore == EHN_OK) {
        rc_restore = ehn_wr(dev, R(HN_FLT_EN), en);
    }
    return (rc != EHN_OK) ? rc : rc_restore;
}

int ehn_selftest(const ehn_dev_t *dev, unsigned sel, unsigned port, unsigned max_polls)
{
    return ehn_selftest_at(dev, sel, port, EHN_ERRINJ_KIND_REQ, 0u, max_polls);
}

int ehn_inject_selftest(const ehn_dev_t *dev, unsigned port, unsigned max_polls)
{
    int rc;

    rc = ehn_selftest(dev, EHN_ERRINJ_SEL_SF_DBL, 0u, max_polls);
    if (rc != EHN_OK) {
        return rc;
    }
    return ehn_selftest(dev, EHN_ERRINJ_SEL_CCP_PAR, port, max_polls);
}

int ehn_isolate(const ehn_dev_t *dev, unsigned port, unsigned on)
{
    if (port >= EHN_REGMAP__HN_ISO__PORTS_bw) {
        return EHN_ERR_ARG;
    }
    /* HN_ISO is write-one-to-set and HN_ISO_CLR write-one-to-release: no read-modify-write,
     * so no isolation set by the hardware meanwhile can be undone. */
    return on != 0u ? ehn_wr(dev, R(HN_ISO), 1u << port) : ehn_wr(dev, R(HN_ISO_CLR), 1u << port);
}

int ehn_isolate_leave(const ehn_dev_t *dev, unsigned port, unsigned max_polls)
{
    uint32_t sweep;
    uint32_t status;
    unsigned poll;
    int rc;

    if (port >= EHN_REGMAP__HN_ISO__PORTS_bw) {
        return EHN_ERR_ARG;
    }
    /* The client on the port has been reset by the caller; the sweep must have poisoned the
     * port's lines and the home finished its error completions before the port is admitted
     * again. A release refused (PSLVERR) because a sweep started after the poll is retried. */
    for (poll = 0u; poll < max_polls; poll++) {
        rc = ehn_rd(dev, R(HN_ISO_SWEEP), &sweep);
        if (rc == EHN_OK) {
            rc = ehn_rd(dev, R(HN_STATUS), &status);
        }
        if (rc != EHN_OK) {
            return rc;
        }
        if (ehn_field(sweep, F_BM(HN_ISO_SWEEP, BUSY), F_BP(HN_ISO_SWEEP, BUSY)) == 0u &&
            ehn_field(status, F_BM(HN_STATUS, IDLE), F_BP(HN_STATUS, IDLE)) != 0u &&
            ehn_isolate(dev, port, 0u) == EHN_OK) {
            return EHN_OK;
        }
    }
    return EHN_ERR_TIMEOUT;
}
