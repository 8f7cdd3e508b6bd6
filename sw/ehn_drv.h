/*
 * ehn_drv.h: small driver for the Ermine-HN register block.
 * The integrator supplies the register access hooks (one 32-bit APB access each); a hook
 * returns 0 on success and nonzero when the access completed with PSLVERR (or failed on the
 * way), so a write to a register that is not built is reported, not ignored.
 * Register map: ehn_regs.h and doc/registers.rst.
 */
#ifndef EHN_DRV_H
#define EHN_DRV_H

#include <stdint.h>

/* Register access hooks; offset is the byte offset within the 4 KiB register window. */
typedef int (*ehn_read32_fn)(void *ctx, uint32_t offset, uint32_t *value);
typedef int (*ehn_write32_fn)(void *ctx, uint32_t offset, uint32_t value);

typedef struct ehn_dev {
    ehn_read32_fn  read32;
    ehn_write32_fn write32;
    void          *ctx;
} ehn_dev_t;

/* Return codes */
#define EHN_OK        0
#define EHN_ERR_BUS  (-1)  /* a hook reported an error (PSLVERR) */
#define EHN_ERR_ID   (-2)  /* HN_ID does not match the map this driver was written for */
#define EHN_ERR_ARG  (-3)  /* an argument is out of range for the block's build */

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
    unsigned proto;        /* PROTO_MESI, PROTO_MOESI or PROTO_MESIF */
    uint32_t rc_ports;     /* bit n set: HN_PORTCFGn.CLASS = CLASS_RC, clear: CLASS_MESI */
    uint32_t tmo_snp;      /* HN_TMO_SNP, core cycles, 0 off */
    uint32_t tmo_req;      /* HN_TMO_REQ */
    uint32_t flt_en;       /* HN_FLT_EN, e.g. HN_FLT_ALL_MASK */
} ehn_bringup_t;

/* Read and decode the identification registers; checks HN_ID. */
int ehn_read_info(const ehn_dev_t *dev, ehn_info_t *info);

/* Program mode, port classes, timeouts and fault enables, then set HN_CTRL.EN. The port
 * weights are kept. Returns EHN_ERR_ARG when rc_ports names a port the build lacks. */
int ehn_bringup(const ehn_dev_t *dev, const ehn_bringup_t *cfg);

/* Read HN_FLT_STATUS (sticky, one bit per fault source). */
int ehn_fault_status(const ehn_dev_t *dev, uint32_t *status);

/* Clear the HN_FLT_STATUS bits set in mask (write one to clear). */
int ehn_fault_clear(const ehn_dev_t *dev, uint32_t mask);

#endif /* EHN_DRV_H */
