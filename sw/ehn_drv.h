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

/* Number of fault-source positions in the register vectors (bits >= FLT_N read 0) */
#define EHN_FLT_SRC_POSITIONS 16u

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

/* What the log does not hold: per-source lost flags and the logged record's snoop-filter way */
typedef struct ehn_fault_detail {
    uint32_t lost;         /* HN_FLT_OVF.LOST: bit k, an event of source k was not logged */
    unsigned way;          /* HN_FLT_LOG0.WAY (directory sources) */
    unsigned aset;         /* HN_FLT_LOG0.ASET: addr names only the snoop-filter set */
} ehn_fault_detail_t;

/* Re-arm the first-fault log (HN_FLT_OVF.CLR_LOG alone): a fault from here on is logged.
 * HN_FLT_OVF.OVF and LOST are left set, so a fault that found the log full after the caller
 * read it is still flagged; ehn_fault_log_take reports and clears them. */
int ehn_fault_log_clear(const ehn_dev_t *dev);

/* Read the log and take it: ehn_fault_log_read, then ehn_fault_log_clear; log->overflow and
 * detail->lost are the flags as read after the re-arm, so they include any fault that came
 * between the log read and the re-arm. detail may be NULL. */
int ehn_fault_log_take(const ehn_dev_t *dev, ehn_fault_log_t *log, ehn_fault_detail_t *detail);

/* Per-source event counts (HN_FLT_CNTn; count k since HN_FLT_STATUS bit k was last cleared,
 * stops at 255): counts[k] for k < EHN_FLT_SRC_POSITIONS. */
int ehn_fault_counts(const ehn_dev_t *dev, uint8_t counts[EHN_FLT_SRC_POSITIONS]);

/* Arm one error injection and poll HN_ERRINJ until the block has applied it (SEL reads NONE),
 * at most max_polls reads. sel: EHN_ERRINJ_SEL_*; port: the coherent port (CCP_PAR), memory
 * port (MEM_RESP) or I/O port (IOP_PROTO); kind: EHN_ERRINJ_KIND_* (TMO); where: the
 * HN_ERRINJ1 value (way and word for SF_SGL / SF_DBL, link for CCP_PAR, entry for TMO),
 * written before HN_ERRINJ. A selection the build lacks is never applied (EHN_ERR_TIMEOUT,
 * HN_ERRINJ left armed). */
int ehn_inject_at(const ehn_dev_t *dev, unsigned sel, unsigned port, unsigned kind,
                  uint32_t where, unsigned max_polls);

/* ehn_inject_at with kind REQ and HN_ERRINJ1 = 0 (way 0's sharer bits, the REQ link, the
 * lowest waiting entry). */
int ehn_inject(const ehn_dev_t *dev, unsigned sel, unsigned port, unsigned max_polls);

/* One injection self-test (arguments as ehn_inject_at). What each needs and raises:
 *   SF_SGL     traffic: a snoop-filter lookup of any set (a request    SF_CORR,    CORR
 *              on any port); HN_ERRINJ1 WAY and WORD (sharer bits,
 *              state bits or tag word) choose what is flipped
 *   SF_DBL     traffic: a snoop-filter lookup; the chosen way is       SF_UNCORR,  UNCORR
 *              then recovered (state word) or its set fenced (tag)
 *   CCP_PAR    traffic: on coherent port `port`, a request (LINK REQ),  CCP_PARITY, UNCORR
 *              any response (RSP), a data beat (DAT) or an answer to a
 *              snoop (SNP); the message is dropped, and its transaction
 *              is then ended by the snoop timeout (SNP), the ingress's
 *              pairing bound (DAT) or not at all (a COMP_ACK on RSP)
 *   TMO        traffic: an entry waiting on a timer of kind `kind`     REQ_TMO, SNP_TMO or
 *              (a request in flight; a snoop or memory access           MEM_TMO, UNCORR
 *              outstanding), entry ENTRY with ENTRY_SEL
 *   MEM_RESP   traffic: a read on memory port `port` (an R beat)       MEM_RESP,   UNCORR
 *   IOP_PROTO  traffic: a read burst on I/O port `port` (AR)           IOP_PROTO,  UNCORR
 *   DIR_STATE  traffic: a lookup that hits a line held in E, M, O     DIR_STATE,  UNCORR
 *              or F (a read of a line one port already holds)
 * None pulls fault_n low: the source's HN_FLT_FATAL bit (its per-source fatal mask: SF_UNCORR
 * and DIR_STATE are fatal at reset) is cleared for the test and restored after its status bit
 * is clear; its HN_FLT_EN bit is set for the test and restored. The first-fault log and
 * HN_FLT_OVF are re-armed at the start and at the end (take a logged fault first with
 * ehn_fault_log_take). A real fault of the same source during the test is logged UNCORR and
 * neither pulls fault_n nor isolates a port. Without the traffic the injection stays armed and
 * the call returns EHN_ERR_TIMEOUT after max_polls reads (HN_ERRINJ is then left armed). */
int ehn_selftest_at(const ehn_dev_t *dev, unsigned sel, unsigned port, unsigned kind,
                    uint32_t where, unsigned max_polls);

/* ehn_selftest_at with kind REQ and HN_ERRINJ1 = 0. */
int ehn_selftest(const ehn_dev_t *dev, unsigned sel, unsigned port, unsigned max_polls);

/* Injection self-test: SF_DBL, then CCP_PAR on port (ehn_selftest each; the traffic both
 * need: a lookup and a request on port). */
int ehn_inject_selftest(const ehn_dev_t *dev, unsigned port, unsigned max_polls);

/* Isolate (on = 1: a write of 1 to HN_ISO, which cannot release any port) or release (on = 0:
 * a write of 1 to HN_ISO_CLR) coherent port n. Release only after the client on port n has
 * been reset; a release while the isolation sweep runs is refused (EHN_ERR_BUS, PSLVERR). */
int ehn_isolate(const ehn_dev_t *dev, unsigned port, unsigned on);

/* Leave isolation of coherent port n, after its client has been reset: poll (at most
 * max_polls reads) until HN_ISO_SWEEP.BUSY is 0 and HN_STATUS.IDLE is 1, then write 1 to the
 * port's HN_ISO_CLR bit; a write refused because a sweep started in between is retried.
 * EHN_ERR_TIMEOUT when the sweep or the home does not finish. */
int ehn_isolate_leave(const ehn_dev_t *dev, unsigned port, unsigned max_polls);

#endif /* EHN_DRV_H */
