Registers
=========

The register block is an APB4 slave on ``apb_pclk`` (100 MHz). Registers are 32 bits at
word-aligned byte addresses in a 4 KiB window (PADDR[11:0]); PSTRB is honoured per byte on
writes. Every access crosses to the core clock domain and back through a handshake, so PREADY
is low for a few cycles of both clocks on every access.

Source of the map
-----------------

The register map is described once, in SystemRDL: ``rtl/regs/ehn_regmap.rdl``. From it
``rtl/regs/gen_regmap.py`` (``make regs``) writes, each file saying so in its first line:

- ``sw/ehn_regs.h``: the C register structure and field masks (PeakRDL-cheader), with
  ``EHN_REGMAP__<REGISTER>__<FIELD>_bm`` / ``_bp`` / ``_bw`` / ``_reset`` names;
- ``sw/ehn_regs_enc.h``: register offsets (``EHN_REGMAP__<REGISTER>_OFFSET``) and field
  encodings (``EHN_PROTO_*``, ``EHN_CLASS_*``, ``EHN_FLT_SRC_*``, ``EHN_FLT_CLASS_*``,
  ``EHN_ERRINJ_SEL_*``);
- ``doc/regs/ehn_regmap.xml``: IP-XACT (PeakRDL-ipxact), component vendor ``Ermine-HN``,
  library ``ermine_hn``, name ``ehn_regmap``, version 2.0;
- ``doc/regs/ehn_regmap_tables.rst``: the tables below.

``make lint`` runs the generator with ``--check``: it fails when a derived file differs from
what the description gives, or when the hand-written RTL include ``rtl/include/ehn_regmap.vh``
(used by ``rtl/regs``) gives a register another offset or reset value than the description.

Errors
------

These accesses complete with PSLVERR = 1 and change nothing:

- an address not in the map, an HN_PORTCFGn with n >= N_CCP, a write to a read-only register;
- a write of HN_MODE.PROTO = 3 (reserved);
- a write of HN_ERRINJ.SEL with a value not in the map (5 to 7 and 11 to 15), or of SEL = CCP_PAR with
  PORT >= N_CCP (the other selections are not refused: one that names a memory port, I/O
  port, way or entry the build lacks, or a reserved KIND or WORD, is never applied and SEL
  reads back until software writes NONE; HN_ERRINJ1 takes every value);
- a write that would change HN_MODE.PROTO or an HN_PORTCFGn.CLASS while HN_CTRL.EN is 1 or
  HN_STATUS.IDLE is 0. A write that leaves them unchanged (for example an HN_PORTCFGn.WEIGHT
  update) is taken. The hardware checks EN and the units' occupancy; that no client still holds
  a line when the mode changes is software's part (``doc/protocol.rst``);
- a write of HN_ISO_CLR while HN_ISO_SWEEP.BUSY is 1 (the isolation sweep is running);
- a write of HN_SF_CLR whose SET is at least SF_SETS or whose WAY is at least SF_WAYS;
- an access in flight while the core clock domain is reset, or started while it is in reset
  (``doc/units/register_block.rst``, The crossing).

Built registers
---------------

All registers of the map are built. HN_FLT_STATUS, HN_FLT_LOG0-2, HN_FLT_OVF, HN_FLT_CNTn,
HN_ERRINJ and HN_ISO are kept by the safety manager and read and written through the register
block. What is not built yet behind them (``doc/units/safety.rst``):

- HN_STATUS: the tracker and the ingress have occupancy outputs (TRK_IDLE, ING_IDLE: no head,
  write-data slot, credit or retried request held in any port); SNP_IDLE, DTX_IDLE,
  MEM_IDLE, IOB_IDLE and ATOM_IDLE read the tracker's idle until each unit's own occupancy
  output is built. SWEEP_BUSY and HN_ISO_SWEEP come from the snoop filter's isolation sweep;
  HN_CRD_STATUS from the ingress's credit accounting.
- CCP_TMO is raised by the ingress (a head or write-data line retired past its pairing bound,
  a credit reclaimed; ``doc/units/ingress.rst``, Recovery) and DIR_TAG by the snoop filter (a
  way whose tag word does not decode; its set and way in the record, ``doc/units/snoop_filter.rst``,
  Set fence and software clear).
- HN_TMO_ING sets the ingress's time base (a wait is retired after 2 to 3 periods), HN_PORTRST
  clears one port's ingress state, HN_SF_CLR writes one snoop-filter way empty (a write with a
  set or way the filter lacks answers PSLVERR; BUSY reads the filter's pending clear).
- HN_ERRINJ with HN_ERRINJ1 (``doc/units/safety.rst``, Error injection): one injection at
  each detector, one-shot. SF_SGL / SF_DBL flip one or two bits of way HN_ERRINJ1.WAY on the
  next lookup's read, in its sharer bits (WORD = SHARERS), its state bits (STATE) or its tag
  word (TAG). CCP_PAR makes the next message of coherent port PORT on link HN_ERRINJ1.LINK
  arrive with a parity error: a request (REQ), any response (RSP), a data beat (DAT) or a
  response that answers a snoop (SNP). TMO makes the next pick of timer kind HN_ERRINJ.KIND
  (REQ, SNP, MEM) take a waiting entry as if it had expired: the lowest waiting one, or entry
  HN_ERRINJ1.ENTRY when ENTRY_SEL is 1. MEM_RESP answers the next R beat of memory port PORT
  with SLVERR, IOP_PROTO takes the next read burst (AR) of I/O port PORT as an exclusive
  access, DIR_STATE makes the next hit in E, M, O or F fail the directory-state check.
- HN_FLT_LOG0 PORT, TRK, WAY and ADDR are zero where a source does not supply them
  (``doc/units/safety.rst``, Fault sources and classes).

Fault sources and classes
-------------------------

Fault sources (bit positions of HN_FLT_EN, HN_FLT_STATUS, HN_FLT_FATAL, HN_FLT_OVF.LOST, the
counts of HN_FLT_CNTn, and HN_FLT_LOG0.SRC) and their base class (HN_FLT_LOG0.CLASS). The
vectors are 16 bits wide; bits 12 to 15 read 0 and ignore writes.

==  ===========  ======
#   Source       Class
==  ===========  ======
0   CCP_PARITY   UNCORR
1   CCP_ILLEGAL  UNCORR
2   SF_CORR      CORR
3   SF_UNCORR    UNCORR
4   REQ_TMO      UNCORR
5   SNP_TMO      UNCORR
6   MEM_TMO      UNCORR
7   MEM_RESP     UNCORR
8   IOP_PROTO    UNCORR
9   DIR_STATE    UNCORR
10  CCP_TMO      UNCORR
11  DIR_TAG      UNCORR
==  ===========  ======

HN_FLT_FATAL can raise every source to class FATAL (reset 0xA08: SF_UNCORR, DIR_STATE and
DIR_TAG): a fault of a source whose HN_FLT_FATAL bit is set is logged with CLASS = FATAL and
drives ``fault_n`` low while its HN_FLT_STATUS bit is set. ``irq_fault`` is high while any
HN_FLT_STATUS bit is set. Which log fields (PORT, TRK, WAY, ADDR) each source supplies, the
first-error, count and overflow rules, the timeouts, error injection and isolation:
``doc/units/safety.rst``.

- HN_FLT_STATUS bit k is set when source k raises a fault while HN_FLT_EN[k] is set; write 1 to
  clear (a set in the same cycle wins). The write also clears source k's count in HN_FLT_CNTn.
- HN_FLT_CNTn: per source, the number of its enabled fault events since its status bit was
  last cleared, one per port, memory port, I/O port or tracker entry named in a cycle (8 bits,
  stops at 255).
- HN_FLT_LOG0-2 hold the first such fault while HN_FLT_LOG0.VALID is set; when several events
  come in the same cycle the lowest-numbered source's first record is logged. Every enabled
  event that is not logged (the log was full, or another event of that cycle was logged) sets
  HN_FLT_OVF.OVF and the source's HN_FLT_OVF.LOST bit; both are write 1 to clear, and a set in
  the cycle of the clear wins. HN_FLT_OVF.CLR_LOG = 1 clears VALID. ADDR is the byte address of
  the line (HN_FLT_LOG1 bits [5:0] read zero); with ASET = 1 it holds only a snoop-filter set
  index (line-address bits, the line is not known); a field that the source does not supply
  reads as zero.
- Reading and re-arming the log without losing a fault: read HN_FLT_LOG0-2, write CLR_LOG
  alone, then read HN_FLT_OVF and write back the value read (W1C of exactly the bits seen);
  a fault after the CLR_LOG write is logged anew (``sw/ehn_drv.c``, ``ehn_fault_log_take``).
- HN_CTRL.ISO_AUTO = 1: an enabled fault of a source whose HN_FLT_FATAL bit is set and that
  names coherent port n as the faulty client (CCP_PARITY, CCP_ILLEGAL, SNP_TMO, CCP_TMO) sets
  HN_ISO bit n, for every port named in that cycle.
- HN_ISO reads the isolated ports; a write sets the bits written 1 (0 bits change nothing), so
  a software write can never release an isolation. Only a write of 1 to HN_ISO_CLR releases a
  port, and it is refused with PSLVERR while the snoop filter's isolation sweep runs
  (HN_ISO_SWEEP.BUSY). An automatic isolation and a release of the same port in one cycle:
  the isolation wins.

Register map
------------

.. include:: regs/ehn_regmap_tables.rst
