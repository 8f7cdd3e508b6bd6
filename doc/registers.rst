Registers
=========

The register block is an APB4 slave on ``apb_pclk`` (100 MHz). Registers are 32 bits at
word-aligned byte addresses in a 4 KiB window (PADDR[11:0]); PSTRB is honoured per byte on
writes. An access to an address not listed, or a write to a read-only register, completes with
PSLVERR = 1 and changes nothing. Every access crosses to the core clock domain and back
through a handshake, so PREADY is low for a few cycles of both clocks on every access.
Encodings and addresses are in ``rtl/include/ehn_regmap.vh``; ``sw/ehn_regs.h`` has the same
map for software.

Access types: RO read-only, RW read-write, W1C write one to clear.

=============  =====  =========  =================================================  ======
Register       Addr   Access     Fields                                             Built
=============  =====  =========  =================================================  ======
HN_ID          0x000  RO         [31:0] 0x45480100: "EH", map revision 1.0           yes
HN_CFG_INFO0   0x004  RO         [4:0] N_CCP, [11:8] N_IOP, [18:16] N_MEM,           yes
                                 [27:24] log2(TRK_DEPTH)
HN_CFG_INFO1   0x008  RO         [3:0] log2(SF_SETS), [12:8] SF_WAYS,                yes
                                 [23:16] IOP_DATA_W/8, [29:24] PA_W
HN_CTRL        0x010  RW         [0] EN: 1 admits requests (reset 0)                 yes
HN_MODE        0x014  RW         [1:0] PROTO: 0 MESI, 1 MOESI, 2 MESIF (reset 0)     yes
HN_STATUS      0x018  RO         [0] IDLE: no tracker entry in use                   yes
HN_TMO_SNP     0x020  RW         [31:0] snoop timeout, cycles; 0 off (reset 4096)    stored
HN_TMO_REQ     0x024  RW         [31:0] request timeout (reset 65536)                stored
HN_TMO_MEM     0x028  RW         [31:0] memory timeout (reset 4096)                  stored
HN_FLT_EN      0x030  RW         [9:0] one bit per fault source (reset 0)            yes
HN_FLT_STATUS  0x034  W1C        [9:0] sticky: the source has reported a fault       yes
HN_FLT_FATAL   0x038  RW         [9:0] sources that drive fault_n (reset 0x208)      yes
HN_FLT_LOG0    0x040  RO         first fault: [1:0] class, [7:4] source, [11:8]     no
                                 port, [18:12] tracker entry, [31] valid
HN_FLT_LOG1    0x044  RO         first fault address [31:0]                          no
HN_FLT_LOG2    0x048  RO         first fault address [PA_W-1:32]                     no
HN_FLT_OVF     0x04C  W1C        [0] a fault arrived while LOG0 was valid            no
HN_ERRINJ      0x050  RW         [3:0] SEL: 0 none, 1 SF_SGL, 2 SF_DBL, 3 CCP_PAR    no
HN_ISO         0x060  RW         [15:0] coherent ports isolated                      no
HN_PORTCFGn    0x100  RW         [0] CLASS: 0 MESI-class, 1 RC (reset CCP_RC_MASK    yes
               +4n               bit n); [7:4] WEIGHT: arbitration weight, 0 acts
                                 as 1 (reset 1). n < N_CCP.
=============  =====  =========  =================================================  ======

Fault sources (bit positions of HN_FLT_EN, HN_FLT_STATUS, HN_FLT_FATAL): 0 CCP_PARITY,
1 CCP_ILLEGAL, 2 SF_CORR, 3 SF_UNCORR, 4 REQ_TMO, 5 SNP_TMO, 6 MEM_TMO, 7 MEM_RESP,
8 IOP_PROTO, 9 DIR_STATE. The safety manager (not yet implemented) adds the classes and logs;
until then a fault event from a unit sets its HN_FLT_STATUS bit when enabled in HN_FLT_EN.
``irq_fault`` is high while any HN_FLT_STATUS bit is set; ``fault_n`` is low while any bit that
is also set in HN_FLT_FATAL is set.

"stored": the value is kept and read back; the timers that use it are not yet implemented.
