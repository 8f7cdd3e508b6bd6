// ehn_regmap.vh: Ermine-HN register map (APB4, 32-bit registers, byte addresses
// within a 4 KiB window). Included inside a module body; localparams only, no
// include guard. sw/ehn_regs.h carries the same map for software.
// Specification: doc/registers.rst.

// Every module includes the whole file and uses a few of its names, so the
// unused-parameter lint is off inside this file only (waiver listed in lint/).
/* verilator lint_off UNUSEDPARAM */

localparam REG_ADDR_W = 12;
localparam REG_DATA_W = 32;

// Identification and build configuration (read-only)
localparam [REG_ADDR_W-1:0] HN_ID         = 12'h000;
localparam [REG_ADDR_W-1:0] HN_CFG_INFO0  = 12'h004;
localparam [REG_ADDR_W-1:0] HN_CFG_INFO1  = 12'h008;
// Control and mode
localparam [REG_ADDR_W-1:0] HN_CTRL       = 12'h010;
localparam [REG_ADDR_W-1:0] HN_MODE       = 12'h014;
localparam [REG_ADDR_W-1:0] HN_STATUS     = 12'h018;
localparam [REG_ADDR_W-1:0] HN_CRD_STATUS = 12'h01C;
// Timeouts, in core clock cycles; 0 disables the timer
localparam [REG_ADDR_W-1:0] HN_TMO_SNP    = 12'h020;
localparam [REG_ADDR_W-1:0] HN_TMO_REQ    = 12'h024;
localparam [REG_ADDR_W-1:0] HN_TMO_MEM    = 12'h028;
localparam [REG_ADDR_W-1:0] HN_TMO_ING    = 12'h02C;  // ingress time base
// Faults
localparam [REG_ADDR_W-1:0] HN_FLT_EN     = 12'h030;
localparam [REG_ADDR_W-1:0] HN_FLT_STATUS = 12'h034;
localparam [REG_ADDR_W-1:0] HN_FLT_FATAL  = 12'h038;
localparam [REG_ADDR_W-1:0] HN_FLT_LOG0   = 12'h040;
localparam [REG_ADDR_W-1:0] HN_FLT_LOG1   = 12'h044;
localparam [REG_ADDR_W-1:0] HN_FLT_LOG2   = 12'h048;
localparam [REG_ADDR_W-1:0] HN_FLT_OVF    = 12'h04C;
localparam [REG_ADDR_W-1:0] HN_ERRINJ     = 12'h050;
localparam [REG_ADDR_W-1:0] HN_ERRINJ1    = 12'h054;  // way, word, link, entry of HN_ERRINJ
localparam [REG_ADDR_W-1:0] HN_SF_CLR     = 12'h058;  // software clear of a way
localparam [REG_ADDR_W-1:0] HN_ISO        = 12'h060;  // write 1 to set
localparam [REG_ADDR_W-1:0] HN_ISO_CLR    = 12'h064;  // write 1 to release
localparam [REG_ADDR_W-1:0] HN_ISO_SWEEP  = 12'h068;
localparam [REG_ADDR_W-1:0] HN_PORTRST    = 12'h06C;  // write 1: port n's ingress cleared
// Per fault-source group n (sources 4n to 4n + 3): HN_FLT_CNT0 + 4*n, n < 4
localparam [REG_ADDR_W-1:0] HN_FLT_CNT0   = 12'h070;
// Per coherent port n: HN_PORTCFG0 + 4*n, n < N_CCP
localparam [REG_ADDR_W-1:0] HN_PORTCFG0   = 12'h100;

// Identification value: "EH" and the register-map revision
localparam [REG_DATA_W-1:0] HN_ID_VALUE   = 32'h4548_0200;

// HN_CTRL fields
localparam HN_CTRL_EN_B       = 0;
localparam HN_CTRL_ISO_AUTO_B = 1;   // a fatal fault of coherent port n sets HN_ISO bit n
// HN_MODE fields
localparam HN_MODE_PROTO_LSB = 0;   // [1:0] PROTO_MESI, PROTO_MOESI, PROTO_MESIF
// HN_STATUS fields
localparam HN_STATUS_IDLE_B       = 0;  // every unit idle and no isolation sweep running
localparam HN_STATUS_UNITS_LSB    = 1;  // [7:1] TRK, ING, SNP, DTX, MEM, IOB, ATOM idle
localparam HN_STATUS_UNITS_W      = 7;
localparam HN_STATUS_SWEEP_BUSY_B = 8;
// HN_CRD_STATUS / HN_ISO / HN_ISO_CLR / HN_FLT_EN, STATUS, FATAL: one bit per port or source
localparam REG_VEC_W              = 16;
// HN_PORTCFGn fields
localparam HN_PORTCFG_CLASS_B     = 0;   // CLASS_MESI or CLASS_RC
localparam HN_PORTCFG_WEIGHT_LSB  = 4;   // [7:4] arbitration weight, 0 behaves as 1
localparam PORT_WEIGHT_W          = 4;
// HN_FLT_LOG0 fields
localparam FLT_CLASS_W           = 2;
localparam [FLT_CLASS_W-1:0] FLT_CLASS_CORR   = 2'd0;  // corrected, nothing lost
localparam [FLT_CLASS_W-1:0] FLT_CLASS_UNCORR = 2'd1;  // a request failed or a line was lost
localparam [FLT_CLASS_W-1:0] FLT_CLASS_FATAL  = 2'd2;  // the source's HN_FLT_FATAL bit is set
localparam FLT_SRC_W             = 4;
localparam HN_FLT_LOG0_CLASS_LSB = 0;
localparam HN_FLT_LOG0_SRC_LSB   = 4;
localparam HN_FLT_LOG0_PORT_LSB  = 8;    // [12:8] requester, SRC_W bits
localparam HN_FLT_LOG0_TRK_LSB   = 16;   // [22:16] tracker entry
localparam HN_FLT_LOG0_WAY_LSB   = 24;   // [27:24] snoop-filter way
localparam FLT_WAY_W             = 4;
localparam HN_FLT_LOG0_ASET_B    = 30;   // ADDR names only the set
localparam HN_FLT_LOG0_VALID_B   = 31;
// Locator of a record beside port, entry and line: {ASET, WAY}
localparam FLT_LOC_W             = FLT_WAY_W + 1;
localparam HN_FLT_LOG2_ADDR_W    = 20;   // address bits [51:32]
// HN_FLT_OVF fields
localparam HN_FLT_OVF_OVF_B      = 0;
localparam HN_FLT_OVF_CLR_LOG_B  = 1;
localparam HN_FLT_OVF_LOST_LSB   = 16;   // [31:16] per source: a fault not logged
// HN_FLT_CNTn: four 8-bit counts per register
localparam FLT_CNT_W             = 8;
localparam FLT_CNT_REGS          = 4;
// HN_ERRINJ fields
localparam HN_ERRINJ_SEL_LSB     = 0;
localparam HN_ERRINJ_PORT_LSB    = 8;
localparam ERRINJ_PORT_W         = 4;
localparam HN_ERRINJ_KIND_LSB    = 16;  // [17:16] timer kind of TMO
localparam ERRINJ_KIND_W         = 2;
// HN_ERRINJ.SEL values
localparam ERRINJ_SEL_W      = 4;
localparam [ERRINJ_SEL_W-1:0] ERRINJ_NONE      = 4'd0;
localparam [ERRINJ_SEL_W-1:0] ERRINJ_SF_SGL    = 4'd1;
localparam [ERRINJ_SEL_W-1:0] ERRINJ_SF_DBL    = 4'd2;
localparam [ERRINJ_SEL_W-1:0] ERRINJ_CCP_PAR   = 4'd3;
localparam [ERRINJ_SEL_W-1:0] ERRINJ_TMO       = 4'd4;
// 5 to 7 are not in the map (refused, as in the earlier map)
localparam [ERRINJ_SEL_W-1:0] ERRINJ_MEM_RESP  = 4'd8;
localparam [ERRINJ_SEL_W-1:0] ERRINJ_IOP_PROTO = 4'd9;
localparam [ERRINJ_SEL_W-1:0] ERRINJ_DIR_STATE = 4'd10;  // 11 to 15 are not in the map
// HN_ERRINJ.KIND values (TMO): the timer kinds of the safety manager
localparam [ERRINJ_KIND_W-1:0] ERRINJ_KIND_REQ = 2'd0;
localparam [ERRINJ_KIND_W-1:0] ERRINJ_KIND_SNP = 2'd1;
localparam [ERRINJ_KIND_W-1:0] ERRINJ_KIND_MEM = 2'd2;
// HN_ERRINJ1 fields: way and word (SF_SGL, SF_DBL), link (CCP_PAR), entry (TMO)
localparam HN_ERRINJ1_WAY_LSB    = 0;
localparam ERRINJ_WAY_W          = 4;
localparam HN_ERRINJ1_WORD_LSB   = 4;
localparam ERRINJ_WORD_W         = 2;
localparam HN_ERRINJ1_LINK_LSB   = 8;
localparam ERRINJ_LINK_W         = 2;
localparam HN_ERRINJ1_ENTRY_LSB  = 16;
localparam ERRINJ_ENTRY_W        = 7;
localparam HN_ERRINJ1_ENTRY_SEL_B = 23;
localparam [REG_DATA_W-1:0] HN_ERRINJ1_MASK = 32'h00FF_033F;  // the register's bits
// HN_ERRINJ1.WORD values
localparam [ERRINJ_WORD_W-1:0] ERRINJ_WORD_STATE   = 2'd0;
localparam [ERRINJ_WORD_W-1:0] ERRINJ_WORD_SHARERS = 2'd1;
localparam [ERRINJ_WORD_W-1:0] ERRINJ_WORD_TAG     = 2'd2;
// HN_ERRINJ1.LINK values
localparam [ERRINJ_LINK_W-1:0] ERRINJ_LINK_REQ = 2'd0;
localparam [ERRINJ_LINK_W-1:0] ERRINJ_LINK_RSP = 2'd1;
localparam [ERRINJ_LINK_W-1:0] ERRINJ_LINK_DAT = 2'd2;
localparam [ERRINJ_LINK_W-1:0] ERRINJ_LINK_SNP = 2'd3;
// HN_ISO fields
localparam HN_ISO_PORTS_W    = 16;
// HN_ISO_SWEEP fields
localparam HN_ISO_SWEEP_BUSY_B    = 0;
localparam HN_ISO_SWEEP_LEFT_LSB  = 16;  // [28:16] sets left to sweep
localparam SWEEP_LEFT_W           = 13;
// HN_TMO_ING fields
localparam TMO_ING_W              = 16;   // [15:0] PERIOD
// HN_SF_CLR fields
localparam HN_SF_CLR_SET_LSB      = 0;    // [15:0] SET
localparam SF_CLR_SET_W           = 16;
localparam HN_SF_CLR_WAY_LSB      = 16;   // [20:16] WAY
localparam SF_CLR_WAY_W           = 5;
localparam HN_SF_CLR_BUSY_B       = 31;

// Reset values
localparam [REG_DATA_W-1:0] HN_TMO_SNP_RST = 32'd4096;
localparam [REG_DATA_W-1:0] HN_TMO_REQ_RST = 32'd65536;
localparam [REG_DATA_W-1:0] HN_TMO_MEM_RST = 32'd4096;
localparam [TMO_ING_W-1:0] HN_TMO_ING_RST = 16'd1024;
localparam [PORT_WEIGHT_W-1:0] PORT_WEIGHT_RST = 4'd1;
// HN_FLT_FATAL: SF_UNCORR, DIR_STATE and DIR_TAG
localparam [REG_VEC_W-1:0] HN_FLT_FATAL_RST = 16'h0A08;

/* verilator lint_on UNUSEDPARAM */
