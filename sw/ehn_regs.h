/*
 * ehn_regs.h: Ermine-HN register map for software.
 * Same names and values as rtl/include/ehn_regmap.vh (addresses, fields, reset values) and
 * the fault-source, protocol and client-class encodings of rtl/include/ehn_defs.vh.
 * Registers are 32 bits at byte offsets within a 4 KiB APB window. Specification:
 * doc/registers.rst. Registers marked "not built" there answer every access with PSLVERR;
 * their offsets are listed here for completeness only.
 */
#ifndef EHN_REGS_H
#define EHN_REGS_H

/* Register offsets (bytes) */
#define HN_ID          0x000u  /* RO  identification */
#define HN_CFG_INFO0   0x004u  /* RO  ports and tracker size */
#define HN_CFG_INFO1   0x008u  /* RO  snoop filter, I/O width, address width */
#define HN_CTRL        0x010u  /* RW  control */
#define HN_MODE        0x014u  /* RW  directory protocol */
#define HN_STATUS      0x018u  /* RO  status */
#define HN_TMO_SNP     0x020u  /* RW  snoop timeout, core cycles, 0 off (stored only) */
#define HN_TMO_REQ     0x024u  /* RW  request timeout (stored only) */
#define HN_TMO_MEM     0x028u  /* RW  memory timeout (stored only) */
#define HN_FLT_EN      0x030u  /* RW  fault source enables */
#define HN_FLT_STATUS  0x034u  /* W1C sticky fault status */
#define HN_FLT_FATAL   0x038u  /* RW  sources that drive fault_n */
#define HN_FLT_LOG0    0x040u  /* not built */
#define HN_FLT_LOG1    0x044u  /* not built */
#define HN_FLT_LOG2    0x048u  /* not built */
#define HN_FLT_OVF     0x04Cu  /* not built */
#define HN_ERRINJ      0x050u  /* not built */
#define HN_ISO         0x060u  /* not built */
#define HN_PORTCFG0    0x100u  /* RW  per coherent port n: HN_PORTCFG0 + 4*n, n < N_CCP */
#define HN_PORTCFG(n)  (HN_PORTCFG0 + 4u * (unsigned)(n))

/* HN_ID */
#define HN_ID_VALUE             0x45480100u  /* "EH", register-map revision 1.0 */

/* HN_CFG_INFO0 fields */
#define HN_CFG_INFO0_N_CCP_LSB      0
#define HN_CFG_INFO0_N_CCP_MASK     0x0000001Fu
#define HN_CFG_INFO0_N_IOP_LSB      8
#define HN_CFG_INFO0_N_IOP_MASK     0x00000F00u
#define HN_CFG_INFO0_N_MEM_LSB      16
#define HN_CFG_INFO0_N_MEM_MASK     0x00070000u
#define HN_CFG_INFO0_TRK_LOG2_LSB   24
#define HN_CFG_INFO0_TRK_LOG2_MASK  0x0F000000u

/* HN_CFG_INFO1 fields */
#define HN_CFG_INFO1_SETS_LOG2_LSB  0
#define HN_CFG_INFO1_SETS_LOG2_MASK 0x0000000Fu
#define HN_CFG_INFO1_WAYS_LSB       8
#define HN_CFG_INFO1_WAYS_MASK      0x00001F00u
#define HN_CFG_INFO1_IOP_BYTES_LSB  16
#define HN_CFG_INFO1_IOP_BYTES_MASK 0x00FF0000u
#define HN_CFG_INFO1_PA_W_LSB       24
#define HN_CFG_INFO1_PA_W_MASK      0x3F000000u

/* HN_CTRL fields */
#define HN_CTRL_EN_B            0
#define HN_CTRL_EN_MASK         0x00000001u

/* HN_MODE fields */
#define HN_MODE_PROTO_LSB       0
#define HN_MODE_PROTO_MASK      0x00000003u
#define PROTO_MESI              0u
#define PROTO_MOESI             1u
#define PROTO_MESIF             2u

/* HN_STATUS fields */
#define HN_STATUS_IDLE_B        0
#define HN_STATUS_IDLE_MASK     0x00000001u

/* HN_PORTCFGn fields */
#define HN_PORTCFG_CLASS_B      0
#define HN_PORTCFG_CLASS_MASK   0x00000001u
#define HN_PORTCFG_WEIGHT_LSB   4
#define HN_PORTCFG_WEIGHT_MASK  0x000000F0u
#define PORT_WEIGHT_W           4
#define CLASS_MESI              0u
#define CLASS_RC                1u

/* HN_ERRINJ.SEL values (register not built) */
#define ERRINJ_SEL_W            4
#define ERRINJ_NONE             0u
#define ERRINJ_SF_SGL           1u
#define ERRINJ_SF_DBL           2u
#define ERRINJ_CCP_PAR          3u

/* Fault sources: bit positions of HN_FLT_EN, HN_FLT_STATUS and HN_FLT_FATAL */
#define FLT_N                   10
#define FLT_CCP_PARITY          0
#define FLT_CCP_ILLEGAL         1
#define FLT_SF_CORR             2
#define FLT_SF_UNCORR           3
#define FLT_REQ_TMO             4
#define FLT_SNP_TMO             5
#define FLT_MEM_TMO             6
#define FLT_MEM_RESP            7
#define FLT_IOP_PROTO           8
#define FLT_DIR_STATE           9
#define HN_FLT_ALL_MASK         0x000003FFu

/* Reset values */
#define HN_CTRL_RST             0x00000000u
#define HN_MODE_RST             0x00000000u
#define HN_TMO_SNP_RST          4096u
#define HN_TMO_REQ_RST          65536u
#define HN_TMO_MEM_RST          4096u
#define HN_FLT_EN_RST           0x00000000u
#define HN_FLT_FATAL_RST        0x00000208u  /* SF_UNCORR and DIR_STATE */
#define PORT_WEIGHT_RST         1u           /* CLASS resets to the build's CCP_RC_MASK bit n */

#endif /* EHN_REGS_H */
