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
- ``doc/regs/ehn_regmap.xml``: IP-XACT (PeakRDL-ipxact);
- ``doc/regs/ehn_regmap_tables.rst``: the tables below.

``make lint`` runs the generator with ``--check``: it fails when a derived file differs from
what the description gives, or when the hand-written RTL include ``rtl/include/ehn_regmap.vh``
(used by ``rtl/regs``) gives a register another offset or reset value than the description.

Errors
------

These accesses complete with PSLVERR = 1 and change nothing:

- an address not in the map, an HN_PORTCFGn with n >= N_CCP, a write to a read-only register;
- a write of HN_MODE.PROTO = 3 (reserved);
- a write of HN_ERRINJ.SEL with a value not in the map (5 to 15), or of SEL = CCP_PAR with
  PORT >= N_CCP;
- a write that would change HN_MODE.PROTO or an HN_PORTCFGn.CLASS while HN_CTRL.EN is 1 or
  HN_STATUS.IDLE is 0. A write that leaves them unchanged (for example an HN_PORTCFGn.WEIGHT
  update) is taken. The hardware checks EN and the tracker; that no client still holds a line
  when the mode changes is software's part (``doc/protocol.rst``).

Built registers
---------------

All registers of the map are built. HN_FLT_STATUS, HN_FLT_LOG0-2, HN_FLT_OVF, HN_ERRINJ and
HN_ISO are kept by the safety manager and read and written through the register block. What is
not built yet behind them (``doc/units/safety.rst``):

- HN_TMO_SNP, HN_TMO_REQ and HN_TMO_MEM drive the snoop timers (events from the snoop unit)
  and the request and memory timers (events from the tracker); a snoop or memory timeout is
  completed with RSPH_ERR by the tracker (``doc/units/tracker.rst``).
- HN_ERRINJ: CCP_PAR (the next request of the chosen port is taken as a parity error), SF_SGL
  and SF_DBL (one or two bits of the next lookup's PLRU code word flipped: SF_CORR, SF_UNCORR)
  work; TMO forces the request timer of the next allocated entry.
- HN_ISO: the ingress fences the port's requests (RSPH_ERR), the snoop unit answers its
  snoops for it (a forward to it ends in a snoop timeout at once) and the tracker completes
  its waiting entries with error; the poisoning of the port's lines is not built.
- HN_FLT_LOG0 PORT, TRK and ADDR are zero where a source does not supply them
  (``doc/units/safety.rst``, Fault sources and classes).

Fault sources and classes
-------------------------

Fault sources (bit positions of HN_FLT_EN, HN_FLT_STATUS, HN_FLT_FATAL, and HN_FLT_LOG0.SRC)
and their base class (HN_FLT_LOG0.CLASS):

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
==  ===========  ======

HN_FLT_FATAL can raise every source to class FATAL (reset: SF_UNCORR and DIR_STATE): a fault of
a source whose HN_FLT_FATAL bit is set is logged with CLASS = FATAL and drives ``fault_n`` low
while its HN_FLT_STATUS bit is set. ``irq_fault`` is high while any HN_FLT_STATUS bit is set.
Which log fields (PORT, TRK, ADDR) each source supplies, the first-error and overflow rules, the
timeouts, error injection and isolation: ``doc/units/safety.rst``.

- HN_FLT_STATUS bit k is set when source k raises a fault while HN_FLT_EN[k] is set; write 1 to
  clear (a set in the same cycle wins).
- HN_FLT_LOG0-2 hold the first such fault while HN_FLT_LOG0.VALID is set; when several sources
  raise one in the same cycle the lowest-numbered is logged. HN_FLT_OVF.OVF is set by any
  further fault (including the others of that cycle); HN_FLT_OVF.CLR_LOG = 1 clears VALID.
  ADDR is the byte address of the line (HN_FLT_LOG1 bits [5:0] read zero); a field that the
  source does not supply reads as zero.
- HN_CTRL.ISO_AUTO = 1: an enabled fault of a source whose HN_FLT_FATAL bit is set and that
  names coherent port n sets HN_ISO bit n.

Register map
------------

.. include:: regs/ehn_regmap_tables.rst
