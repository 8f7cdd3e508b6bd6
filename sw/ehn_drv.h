/*
 * ehn_drv.h: small driver for the Ermine-HN register block.
 * The integrator supplies the register access hooks (one 32-bit APB access each); a hook
 * returns 0 on success and nonzero when the access completed with PSLVERR (or failed on the
 * way), so an access the block refuses is reported, not ignored.
 * Register map: ehn_regs.h and ehn_regs_enc.h (generated from rtl/regs/ehn_regmap.rdl) and
 * doc/registers.rst.
 */
#ifndef EHN_DRV_H
#define EHN_DRV_H

#include <stdint.h>

#include "ehn_regs.h"
#include "ehn_regs_enc.h"

/* Register access hooks; offset is the byte offset within the 4 KiB register window. */
typedef int (*ehn_read32_fn)(void *ctx, uint32_t offset, uint32_t *value);
typedef int (*ehn_write32_fn)(void *ctx, uint32_t offset, uint32_t value);

typedef struct ehn_dev {
    ehn_read32_fn  read32;
    ehn_write32_fn write32;
    void          *ctx;
} ehn_dev_t;

/* Return codes */
#define EHN_OK            0
#define EHN_ERR_BUS     (-1)  /* a hook reported an error (PSLVERR) */
#define EHN_ERR_ID      (-2)  /* HN_ID does not match the map this driver was written for */
#define EHN_ERR_ARG     (-3)  /* an argument is out of range for the block's build */
#define EHN_ERR_TIMEOUT (-4)  /* a polled condition did not arrive within max_polls reads */
#define EHN_ERR_DETECT  (-5)  /* an injected fault was applied but not reported as expected */

/* All fault sources of HN_FLT_EN, HN_FLT_STATUS and HN_FLT_FATAL */
#define EHN_FLT_ALL_MASK EHN_REGMAP__HN_FLT_EN__SRC_bm

/* Build configuration decoded from HN_ID, HN_CFG_INFO0 and HN_CFG_INFO1 */
typedef struct ehn_info {
    uint32_t id;
    unsigned n_ccp;
    unsigned n_iop;
    unsigned n_mem;
    unsigned trk_depth;
    unsigned sf_sets;
    unsigned sf_ways;
    unsigned iop_data_w;  /* bits */
    unsigned pa_w;
} ehn_info_t;

/* Bring-up settings (the requirements' example: MOESI, port 5 RC, 4096, 65536, all faults) */
typedef struct ehn_bringup {
    unsigned proto;        /* EHN_PROTO_MESI, EHN_PROTO_MOESI or EHN_PROTO_MESIF */
    uint32_t rc_ports;     /* bit n set: HN_PORTCFGn.CLASS = RC, clear: MESI */
    uint32_t tmo_snp;      /* HN_TMO_SNP, core cycles, 0 off */
    uint32_t tmo_req;      /* HN_TMO_REQ */
    uint32_t flt_en;       /* HN_FLT_EN, e.g. EHN_FLT_ALL_MASK */
} ehn_bringup_t;

/* First-fault log (HN_FLT_LOG0..2) and overflow (HN_FLT_OVF) */
typedef struct ehn_fault_log {
    unsigned valid;        /* HN_FLT_LOG0.VALID */
    unsigned cls;          /* EHN_FLT_CLASS_* */
    unsigned src;          /* EHN_FLT_SRC_* */
    unsigned port;         /* requester: bit 4 clear coherent port, set I/O port */
    unsigned trk;          /* tracker entry */
    uint64_t addr;         /* byte address */
    unsigned overflow;     /* HN_FLT_OVF.OVF */
} ehn_fault_log_t;

/* Read and decode the identification registers; checks HN_ID. */
int ehn_read_info(const ehn_dev_t *dev, ehn_info_t *info);

/* The requirements' bring-up order: HN_MODE.PROTO, every HN_PORTCFGn.CLASS, HN_TMO_SNP,
 * HN_TMO_REQ, HN_FLT_EN, then HN_CTRL.EN = 1. The port weights are kept. Returns
 * EHN_ERR_ARG when rc_ports names a port the build lacks or proto is not a mode. */
int ehn_bringup(const ehn_dev_t *dev, const ehn_bringup_t *cfg);

/* Read HN_FLT_STATUS (sticky, one bit per fault source). */
int ehn_fault_status(const ehn_dev_t *dev, uint32_t *status);

/* Clear the HN_FLT_STATUS bits set in mask (write one to clear). */
int ehn_fault_clear(const ehn_dev_t *dev, uint32_t mask);

/* Read and decode the first-fault log and the overflow flag. */
int ehn_fault_log_read(const ehn_dev_t *dev, ehn_fault_log_t *log);

/* Clear the overflow flag and re-arm the first-fault log. */
int ehn_fault_log_clear(const ehn_dev_t *dev);

/* Arm one error injection (EHN_ERRINJ_SEL_*; port for CCP_PAR) and poll HN_ERRINJ until the
 * block has applied it (SEL reads NONE), at most max_polls reads. */
int ehn_inject(const ehn_dev_t *dev, unsigned sel, unsigned port, unsigned max_polls);

/* Injection self-test: SF_DBL, then CCP_PAR on port; each must set its HN_FLT_STATUS bit and
 * appear in the first-fault log with its source. Needs HN_FLT_EN set for both sources and,
 * for CCP_PAR, traffic on the port. Clears what it set. */
int ehn_inject_selftest(const ehn_dev_t *dev, unsigned port, unsigned max_polls);

/* Isolate (on = 1) or release (on = 0) coherent port n (HN_ISO). Release only after the
 * client on port n has been reset. */
int ehn_isolate(const ehn_dev_t *dev, unsigned port, unsigned on);

/* Leave isolation of coherent port n, after its client has been reset: wait (at most
 * max_polls reads) until HN_STATUS.IDLE, then clear the port's HN_ISO bit. EHN_ERR_TIMEOUT
 * when the home does not become idle. */
int ehn_isolate_leave(const ehn_dev_t *dev, unsigned port, unsigned max_polls);

#endif /* EHN_DRV_H */
