Integration guide
=================

What an SoC team needs to instantiate, constrain, reset, program and supervise ``ehn_top``.
Every figure is taken from the page named beside it; where two pages disagree, the section
`Open points between pages`_ says so. The register map is ``doc/registers.rst`` (map revision
2.0); the coherent-port protocol is ``doc/coherent_port.rst``.

Instantiation and sources
-------------------------

::

   ehn_top #(
     .N_CCP(8), .N_IOP(4), .N_MEM(2), .TRK_DEPTH(128), .SF_SETS(2048), .SF_WAYS(16)
   ) u_hn (
     .clk (core_clk), .rst_n (core_rst_n),
     .apb_pclk (pclk), .apb_presetn (presetn),
     ...  // every port connected by name; tables below
   );

- ``rtl/ehn_top.f`` lists every synthesizable file with ``+incdir+rtl/include``; paths are
  relative to the repository root. The shipped configurations' parameters are the ``-G`` lines
  of ``rtl/top/configs/soc-cluster.f`` and ``rtl/top/configs/edge-pair.f``.
- Simulation also reads ``rtl/common/common_sim.f``: the project's models of the ASAP7 SRAM
  macros, written from the macros' LEF pin names. Synthesis never reads that list; the macros
  are black boxes from the platform's liberty and LEF files, and ``-D EHN_ASAP7`` selects the
  ASAP7 cells in the technology wrappers (``doc/synthesis.rst``, What is run).
- Every per-port signal is a vector over ports: port ``n`` of a field of width ``W`` is
  ``[n*W +: W]``, for the coherent, I/O and memory ports alike (``doc/coherent_port.rst``).

Parameters
----------

Every parameter is checked at elaboration: an illegal value stops elaboration with an
``$error`` naming it (``rtl/top/ehn_top.v``, Parameter checks; ``doc/architecture.rst``,
Top-level parameters). Units check their own derived limits too.

===========  ======================  ================================  ===========  =========
Parameter    Legal range             Meaning                           soc-cluster  edge-pair
===========  ======================  ================================  ===========  =========
N_CCP        1 to 16                 coherent ports                    8            2
N_IOP        1 to 8                  I/O-coherent AXI4 slave ports     4            1
N_MEM        1, 2 or 4               AXI4 memory master ports          2            1
TRK_DEPTH    8 to 128, power of 2    tracker entries                   128          16
SF_SETS      16 to 4096, power of 2  snoop-filter sets                 2048         64
SF_WAYS      2 to 16, power of 2     snoop-filter ways                 16           4
IOP_DATA_W   64 or 128               I/O port data width               128          64
IOP_ID_W     1 to 8                  I/O port AXI ID width             4            4
PA_W         32 to 52                physical address width            40           40
IOP_ADDR_W   PA_W to 64              I/O port AXI address width        48           48
CCP_RC_MASK  N_CCP bits              reset value of HN_PORTCFGn.CLASS  all 0        2'b10
                                     (bit n set: port n is RC)
===========  ======================  ================================  ===========  =========

Derived limits checked by the units: the request entries (TRK_DEPTH minus the tracker's
``max(2, TRK_DEPTH/32)`` victim entries) must leave the ingress a shared pool of ``RSV_PUT + 1``
after the per-port reserves, so at least ``N_CCP + 2`` of them (``doc/units/ingress.rst``,
Configuration); the memory interface needs ``clog2(TRK_DEPTH)`` below ``MEM_ID_W`` = 8
(``doc/units/memory_interface.rst``, Configuration). Derived widths used below:
``LINE_W = PA_W - 6``, ``TRK_W = clog2(TRK_DEPTH)``, ``IOP_STRB_W = IOP_DATA_W / 8``.

The I/O bridge's own sizes are not parameters of ``ehn_top``; the bridge runs at its defaults:
32 read and 16 write bursts outstanding per port, 32 read and 16 write line slots
(``doc/units/iobridge.rst``, Configuration). The memory interface runs with ``WBB_DEPTH`` = 64
write-back buffer entries per memory port (``doc/units/memory_interface.rst``, Configuration).

Ports of ehn_top
----------------

Widths are given per port instance; the ``ehn_top`` port is that width times the number of
ports (``N_CCP``, ``N_IOP`` or ``N_MEM``). Clock: ``clk`` for every port except the APB group
(``apb_pclk``). "In reset" is what an input must hold while its domain is in reset and until
the home can take it; for outputs it is the value during reset. Valid outputs are control
state and are reset to 0 by the rule that control state is reset (``doc/architecture.rst``,
Clocks and resets; not checked port by port for this page); ready outputs are not listed one
by one, and a neighbour must not rely on a ready value before reset is released. Payload
outputs are unknown unless their valid is high.

Clocks, resets and fault outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===========  ===  =====  =====  ===============================================
Port         Dir  Width  Clock  Meaning
===========  ===  =====  =====  ===============================================
clk          in   1      --     core clock, 500 MHz
rst_n        in   1      async  core reset, active low; assertion asynchronous,
                                release synchronized inside (``ehn_rst_sync``)
apb_pclk     in   1      --     APB clock, 100 MHz, asynchronous to ``clk``
apb_presetn  in   1      async  APB reset, active low, as ``rst_n``
test_mode_i  in   1      --     scan test mode: 1 bypasses both reset
                                synchronizers, so ``rst_n`` and ``apb_presetn``
                                reach every flop's reset directly; static, tie
                                to 0 in functional use (0 in every test here)
irq_fault_o  out  1      clk    high while any HN_FLT_STATUS bit is set; 0 in
                                reset (registered, a level interrupt)
fault_n_o    out  1      clk    low while a bit set in both HN_FLT_STATUS and
                                HN_FLT_FATAL is set; 1 in reset (registered)
===========  ===  =====  =====  ===============================================

``irq_fault_o`` and ``fault_n_o`` are core-domain registers (``doc/units/safety.rst``, Fault
collector); synchronize them where they enter another clock domain.

Coherent ports (N_CCP of each)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Field meanings, parity coverage and encodings: ``doc/coherent_port.rst``, Links. Inputs in
reset: every ``*_valid_i`` low. The client always takes ``ccp_snp``, ``ccp_hrsp`` and
``ccp_hdat`` within a bounded time (``doc/coherent_port.rst``, Ordering rules 2 and 3).

==================  ===  =====  ========================================================
Port                Dir  Width  Meaning
==================  ===  =====  ========================================================
ccp_req_valid_i     in   1      REQ, client to home
ccp_req_ready_o     out  1      low while the port's request queue is full or HN_CTRL.EN
                                is 0 (0 after reset: EN resets to 0)
ccp_req_opcode_i    in   4      REQ_GETS .. REQ_ATOMIC
ccp_req_txnid_i     in   6      requester's transaction ID
ccp_req_addr_i      in   PA_W   byte address
ccp_req_aop_i       in   4      far-atomic operation (ATOMIC only)
ccp_req_asize_i     in   1      ASIZE_32 / ASIZE_64 (ATOMIC only)
ccp_req_crd_i       in   1      resend with a credit
ccp_req_par_i       in   1      even parity over {opcode, txnid, addr, aop, asize, crd}
ccp_snp_valid_o     out  1      SNP, home to client; 0 in reset
ccp_snp_ready_i     in   1
ccp_snp_opcode_o    out  2      Fwd-GetS, Fwd-GetM, Inv
ccp_snp_hid_o       out  7      home ID (tracker entry)
ccp_snp_addr_o      out  PA_W   line address, bits [5:0] zero
ccp_snp_par_o       out  1      parity over {opcode, hid, addr}
ccp_hrsp_valid_o    out  1      RSP, home to client; 0 in reset
ccp_hrsp_ready_i    in   1
ccp_hrsp_opcode_o   out  3      RSPH_PUT_ACK .. RSPH_ERR
ccp_hrsp_txnid_o    out  6
ccp_hrsp_hid_o      out  7
ccp_hrsp_grant_o    out  3      GRANT: state; RETRY/CREDIT: credit class
ccp_hrsp_ack_cnt_o  out  5
ccp_hrsp_par_o      out  1      parity over {opcode, txnid, hid, grant, ack_cnt}
ccp_crsp_valid_i    in   1      RSP, client to home
ccp_crsp_ready_o    out  1      meant to stay high once risen after reset (a
                                property ``doc/units/ingress.rst``, Assertions, lists
                                as not yet checked)
ccp_crsp_opcode_i   in   3      INV_ACK, SNP_ACK, COMP_ACK
ccp_crsp_hid_i      in   7
ccp_crsp_par_i      in   1      parity over {opcode, hid}
ccp_hdat_valid_o    out  1      DAT, home to client; 0 in reset
ccp_hdat_ready_i    in   1
ccp_hdat_opcode_o   out  2      DATH_DATA
ccp_hdat_txnid_o    out  6
ccp_hdat_hid_o      out  7
ccp_hdat_grant_o    out  3
ccp_hdat_ack_cnt_o  out  5
ccp_hdat_beat_o     out  1      beat 0 (bytes 0-31) first, beats contiguous
ccp_hdat_data_o     out  256
ccp_hdat_poison_o   out  1      the beat's data is corrupt
ccp_hdat_err_o      out  1      always 0 (a failed request is answered RSPH_ERR)
ccp_hdat_dpar_o     out  4      bit i covers data[64i+63:64i]
ccp_hdat_cpar_o     out  1      parity over the control fields
ccp_cdat_valid_i    in   1      DAT, client to home
ccp_cdat_ready_o    out  1
ccp_cdat_opcode_i   in   2      WR_DATA, SNP_CLEAN, SNP_DIRTY
ccp_cdat_id_i       in   7      WR_DATA: {0, txnid}; SNP_*: the snoop's hid
ccp_cdat_beat_i     in   1
ccp_cdat_data_i     in   256
ccp_cdat_be_i       in   32     byte enables (PutV, ATOMIC; all ones otherwise)
ccp_cdat_poison_i   in   1
ccp_cdat_dpar_i     in   4
ccp_cdat_cpar_i     in   1      parity over {opcode, id, beat, be, poison}
==================  ===  =====  ========================================================

I/O ports (N_IOP of each): AXI4 slaves
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs in reset: ``iop_awvalid_i``, ``iop_wvalid_i``, ``iop_arvalid_i`` low. Limits and answers:
`I/O ports`_.

========================================  ===  ===========  ====================================
Port                                      Dir  Width        Meaning
========================================  ===  ===========  ====================================
iop_awid_i, iop_arid_i                    in   IOP_ID_W
iop_awaddr_i, iop_araddr_i                in   IOP_ADDR_W   at or above 2^PA_W: DECERR
iop_awlen_i, iop_arlen_i                  in   8
iop_awsize_i, iop_arsize_i                in   3            at most log2(IOP_DATA_W/8)
iop_awburst_i, iop_arburst_i              in   2            INCR, WRAP; FIXED only with length 1
iop_awlock_i, iop_arlock_i                in   1            exclusive: served as a normal access
iop_awcache_i, iop_arcache_i              in   4            accepted, not used
iop_awprot_i, iop_arprot_i                in   3            accepted, not used
iop_awqos_i, iop_arqos_i                  in   4            accepted, not used
iop_awvalid_i / iop_awready_o             in   1 / 1
iop_wdata_i                               in   IOP_DATA_W
iop_wstrb_i                               in   IOP_STRB_W
iop_wlast_i, iop_wvalid_i / iop_wready_o  in   1, 1 / 1     W may lead its AW
iop_bid_o, iop_bresp_o                    out  IOP_ID_W, 2  OKAY, SLVERR, DECERR (never EXOKAY)
iop_bvalid_o / iop_bready_i               out  1 / 1        0 in reset
iop_arvalid_i / iop_arready_o             in   1 / 1
iop_rid_o, iop_rresp_o                    out  IOP_ID_W, 2
iop_rdata_o                               out  IOP_DATA_W
iop_rlast_o, iop_rvalid_o / iop_rready_i  out  1, 1 / 1     valid 0 in reset
========================================  ===  ===========  ====================================

Memory ports (N_MEM of each): AXI4 masters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs in reset: ``mem_awready_i``, ``mem_wready_i``, ``mem_arready_i`` may take any value;
``mem_bvalid_i`` and ``mem_rvalid_i`` low. Values of the constant fields: `Memory ports`_.

========================================  ===  ========  ====================================
Port                                      Dir  Width     Meaning
========================================  ===  ========  ====================================
mem_awid_o, mem_arid_o                    out  8         AWID: the low eight bits of the line
                                                         address (line[7:0]); ARID: tracker
                                                         entry
mem_awaddr_o, mem_araddr_o                out  PA_W      line aligned, the full address
mem_awlen_o, mem_arlen_o                  out  8         1 (two beats)
mem_awsize_o, mem_arsize_o                out  3         5 (32 bytes)
mem_awburst_o, mem_arburst_o              out  2         INCR
mem_awlock_o, mem_arlock_o                out  1         0
mem_awcache_o, mem_arcache_o              out  4         4'b0011
mem_awprot_o, mem_arprot_o                out  3         0
mem_awqos_o, mem_arqos_o                  out  4         0
mem_awuser_o                              out  1         bit 0: the written line is poisoned
mem_awvalid_o / mem_awready_i             out  1 / 1     valid 0 in reset
mem_wdata_o                               out  256
mem_wstrb_o                               out  32        the line's byte enables of the beat
mem_wlast_o, mem_wvalid_o / mem_wready_i  out  1, 1 / 1  valid 0 in reset
mem_bid_i, mem_bresp_i                    in   8, 2
mem_bvalid_i / mem_bready_o               in   1 / 1     BREADY is constant 1
mem_arvalid_o / mem_arready_i             out  1 / 1     valid 0 in reset
mem_rid_i, mem_rresp_i                    in   8, 2
mem_rdata_i                               in   256
mem_rlast_i, mem_rvalid_i / mem_rready_o  in   1, 1 / 1  RREADY falls only when the port's
                                                         return queue is full
========================================  ===  ========  ====================================

APB4 register port (apb_pclk)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  ===  =====  ==============================================================
Port           Dir  Width  Meaning
=============  ===  =====  ==============================================================
apb_psel_i     in   1      low in reset
apb_penable_i  in   1      low in reset
apb_pwrite_i   in   1
apb_paddr_i    in   12     byte address in the 4 KiB window; PADDR[1:0] not zero: PSLVERR
apb_pwdata_i   in   32
apb_pstrb_i    in   4      honoured per byte on writes
apb_pprot_i    in   3      not decoded
apb_prdata_o   out  32     0 for a write and for a read answered PSLVERR
apb_pready_o   out  1      low until the access is back from the core domain (about 7 APB
                           cycles per access)
apb_pslverr_o  out  1      refused access (``doc/registers.rst``, Errors)
=============  ===  =====  ==============================================================

Accesses are one at a time; PSEL must stay high until PREADY (``doc/units/register_block.rst``,
Known weaknesses).

Clocks and timing constraints
-----------------------------

``syn/constraints.sdc`` is the one SDC for every stage and every top; times in ps, loads in fF
(``doc/synthesis.rst``, Constraints). The periods are the requirements' figures and are never
relaxed: a failing path is fixed in the RTL.

==================  ===========================================================================
Item                Value
==================  ===========================================================================
clk                 2,000 ps (500 MHz) on port ``clk``
apb_pclk            10,000 ps (100 MHz) on port ``apb_pclk``; asynchronous to ``clk``.
                    ``clk`` must be more than about twice ``apb_pclk`` (500/100 MHz is five
                    times); at a slower core clock the register block's return after a core
                    reset can take long, transfers being answered PSLVERR meanwhile
                    (``doc/units/register_block.rst``, Known weaknesses). The SDC times
                    100 MHz.
Clock groups        none set: any path between the clocks other than the crossing's stays timed
Input/output delay  30 % of the port's clock period as the maximum (600 ps on ``clk``, 3,000 ps
                    on ``apb_pclk``), 0 as the minimum; ``apb_*`` ports on ``apb_pclk``, every
                    other port on ``clk``. The neighbour registers its end of each link and
                    gets 30 % of the cycle; the home keeps 70 % for its logic to its first or
                    last register.
Drive and load      inputs driven by ``BUFx2_ASAP7_75t_R``; every output loaded with 3.898 fF
                    (four X2 buffer inputs)
==================  ===========================================================================

Exceptions, each with its reason (``syn/constraints.sdc``, comments; ``doc/synthesis.rst``,
Constraints):

==========================  ====================================================================
Exception                   Reason
==========================  ====================================================================
False path from the other   Crossing exception 1. The register block's crossing ``ehn_cdc_rr``
clock to the first flop     carries eight levels through two-flop synchronizers; the first flop
(``sync_meta_q``) of each   samples an asynchronous level by design; its path to the second flop
crossing synchronizer       is on one clock and stays timed.
``set_max_delay`` of one    Crossing exception 2. Each crossing word (``rr_req_word_q`` into
destination period on each  ``clk``; ``rr_dst_word_q`` into ``apb_pclk``)
crossing word               is stable for at least one destination cycle before it is read, so
                            layout must deliver it within that period whatever the clocks'
                            phase. The SDC stops with an error when a cell group is not found.
False path from ``rst_n``   Reset exception 1. ``rst_n`` drives only the clear pins of its
to ``u_core_rst_sync``      synchronizer; the release reaches the domain two ``clk`` edges later
                            through the synchronizer's output, which stays timed. A layout probe
                            found such a check (from ``apb_presetn``) failing by 25 ps at WC.
False path from             Reset exception 2: the same on the APB clock.
``apb_presetn`` to
``u_apb_rst_sync``
False path to every         Before placement only (set by ``syn/sta.tcl``): each reset net is
asynchronous set and clear  then one unbuffered net to every flop of its domain, so its recovery
pin                         and removal figures are not the design's. The layout flow checks
                            them.
==========================  ====================================================================

No multicycle path and no other false path exists. The register block's ``ehn_cdc_rr`` is the
only crossing between the two clocks; every other port, ``irq_fault_o`` and ``fault_n_o``
included, is on ``clk``. No reset crosses between the domains: each
side of the crossing resets with its own reset and learns of the other side's reset through
the crossing's synchronized alive levels (``doc/units/register_block.rst``, The crossing).

Resets
------

Both resets are active low, asserted asynchronously and released through a two-flop
``ehn_rst_sync`` in their own domain. Hold each one low for at least 4 cycles of the slower clock
(the register block assumes at least two cycles of its own clock per assertion and an APB reset
of at least three core cycles; ``doc/units/register_block.rst``, The crossing). Inputs hold
their reset values (tables above) until the domain's reset is released.

===============  ===============================================================================
Reset            What it resets
===============  ===============================================================================
``rst_n``        The core domain's control state (datapath registers, the crossing's response
                 word among them, have no reset): all units, every tracker entry, credit and queue,
                 the snoop filter (cleared by its reset sweep, below), the safety manager
                 (HN_FLT_STATUS, logs, counts, HN_ISO, HN_ERRINJ) and every register of the map
                 (HN_CTRL.EN = 0, HN_MODE, HN_PORTCFGn, HN_TMO_*, HN_FLT_EN, HN_FLT_FATAL take
                 their reset values): the register file is in the core domain.
``apb_presetn``  The APB side of the register crossing only. The registers keep their values.
===============  ===============================================================================

Scan test: with ``test_mode_i`` high each ``ehn_rst_sync`` passes its reset input straight
through (a multiplexer on its output), so the scan flow controls every flop's asynchronous
reset from ``rst_n`` and ``apb_presetn``. ``test_mode_i`` is a static level; it is not
synchronized and must not change while either clock runs in functional mode. In functional use
tie it to 0 (the configurations' tests do), so that both releases are synchronized as above.

Either reset may be asserted alone (``doc/units/register_block.rst``, The crossing, What each
reset alone does):

- APB reset alone: nothing is executed twice or lost silently; an access in flight was either
  executed once (its response discarded) or not at all, and the first transfer after the reset
  waits until the core side has seen the APB side alive again.
- Core reset alone: an access in flight, or one started while the core domain is in reset, is
  answered PSLVERR with PRDATA 0, unless the APB side saw the core side's answer before it saw
  the reset: then with that response (the reset clears its effect). It is not executed after
  the reset; every later access completes normally (software waits about ten APB cycles after
  a core reset before its next access, or takes PSLVERR and retries).
  A core reset discards every transaction and every directory entry: reset the coherent
  clients, the I/O masters and the memory slaves' outstanding state with it (no answer to a
  request taken before the reset will come).

Sequence, from power-up:

1. Assert both resets; run both clocks.
2. Release ``rst_n`` and ``apb_presetn`` (in either order).
3. The snoop filter writes every row with the empty entry, one row per bank per cycle:
   ``SF_SETS / SF_BANKS`` cycles with one-port banks (256 in soc-cluster), ``SF_SETS`` with a
   register file (64 in edge-pair), after the synchronized release
   (``doc/units/snoop_filter.rst``, Reset sweep). While it runs the filter takes no lookup.
4. Program the block over APB (`Bring-up`_) and set HN_CTRL.EN = 1.

How software sees the end of the snoop-filter clear: no register shows it; HN_STATUS.IDLE does
not include it. It needs no wait either: HN_CTRL.EN is 0 after a core reset, so REQ is not ready
until software sets it, and a request admitted while the sweep still runs waits for its lookup
(the filter's lookup ready is low during the sweep, ``doc/units/snoop_filter.rst``, Ports);
nothing is lost. By reasoning (not measured): ``ehn_bringup`` makes 11 APB accesses before its
HN_CTRL.EN write in edge-pair and 23 in soc-cluster, at about 7 APB cycles (35 core cycles) each
(``doc/units/register_block.rst``, The crossing): some 385 and 805 core cycles, longer than the
sweeps of 64 and 256 cycles.

Bring-up
--------

The requirements' example, as ``ehn_bringup`` of ``sw/ehn_drv.c`` performs it
(``sw/ehn_drv.h``):

====  ============================================================  =================
Step  Register writes                                               Driver
====  ============================================================  =================
1     read HN_ID (0x45480200, map revision 2.0), HN_CFG_INFO0 and   ``ehn_read_info``
      HN_CFG_INFO1 (soc-cluster 0x07020408 / 0x2810100B, edge-pair
      0x04010102 / 0x28080406); stop on a mismatch
2     HN_MODE.PROTO = MOESI (1), while HN_CTRL.EN is 0              ``ehn_bringup``
3     HN_PORTCFGn.CLASS of every port; port 5 RC (1); WEIGHT kept   ``ehn_bringup``
4     HN_TMO_SNP = 4096, HN_TMO_REQ = 65536                         ``ehn_bringup``
5     HN_FLT_EN = all sources (``EHN_FLT_ALL_MASK``)                ``ehn_bringup``
6     HN_CTRL.EN = 1: requests are admitted from then on            ``ehn_bringup``
====  ============================================================  =================

``ehn_bringup`` does not write HN_TMO_MEM (reset 4096), HN_FLT_FATAL (reset 0xA08: SF_UNCORR,
DIR_STATE, DIR_TAG) or HN_CTRL.ISO_AUTO (reset 0); a safety concept that wants automatic
isolation sets the fatal bits of the isolating sources and ISO_AUTO before step 6. HN_MODE and
HN_PORTCFGn.CLASS are refused with PSLVERR while EN is 1 or HN_STATUS.IDLE is 0; that no client
holds a line when the mode changes is software's part (``doc/registers.rst``, Errors).

The driver's hooks are the integrator's: one 32-bit APB access each, returning nonzero when the
access completed with PSLVERR, so a refused access is reported (``sw/ehn_drv.h``).

Interrupt and fault handling
----------------------------

Sources (``doc/registers.rst``, Fault sources and classes; ``doc/units/safety.rst``, Fault
sources and classes). ISO marks the sources whose PORT names the faulty client; only those
isolate automatically.

==  ===========  ======  ===  =================================================================
#   Source       Base    ISO  What software does (besides logging and clearing)
==  ===========  ======  ===  =================================================================
0   CCP_PARITY   UNCORR  yes  client link fault: isolate the port, reset the client, release
1   CCP_ILLEGAL  UNCORR  yes  client protocol fault: as CCP_PARITY
2   SF_CORR      CORR    --   corrected and rewritten; watch the count
3   SF_UNCORR    UNCORR  --   fatal at reset; the home recovers the way by recalling its line
                              from every MESI-class port (``doc/protocol.rst``, Directory
                              errors)
4   REQ_TMO      UNCORR  --   a request did not complete in HN_TMO_REQ cycles (report only)
5   SNP_TMO      UNCORR  yes  silent snoop target: a requester whose line it was to forward
                              got RSPH_ERR, as did a PutV that waited for its answer (a
                              missing Inv-Ack of a Get or ATOMIC is counted as given); a
                              silent owner's line was written poisoned; isolate and reset the
                              port
6   MEM_TMO      UNCORR  --   memory did not answer in HN_TMO_MEM; a requester that needed
                              that read's line or that write got RSPH_ERR
7   MEM_RESP     UNCORR  --   SLVERR/DECERR or stray ID from memory; a write lost after its
                              retry leaves memory's copy of the line unknown
8   IOP_PROTO    UNCORR  --   an I/O master's burst the bridge cannot serve (no address
                              logged)
9   DIR_STATE    UNCORR  --   fatal at reset; recovered like SF_UNCORR
10  CCP_TMO      UNCORR  yes  a port's head, line or credit held past its bound: retired or
                              reclaimed by the ingress (``doc/units/ingress.rst``, Recovery)
11  DIR_TAG      UNCORR  --   fatal at reset; the set is fenced (RSPH_ERR) until software
                              clears the way (``doc/units/snoop_filter.rst``, Set fence and
                              software clear)
==  ===========  ======  ===  =================================================================

Any source can be made FATAL by HN_FLT_FATAL; a source's fault is logged with CLASS = FATAL
and pulls ``fault_n_o`` low while its status bit is set.

Order of reading and clearing on ``irq_fault_o`` (a level: it stays high until every status
bit is cleared):

1. Read HN_FLT_STATUS (``ehn_fault_status``).
2. Take the first-fault log without losing a fault (``ehn_fault_log_take``): read
   HN_FLT_LOG0-2, write HN_FLT_OVF.CLR_LOG = 1 alone (a later fault is logged anew), read
   HN_FLT_OVF and write back exactly the OVF and LOST bits read (write 1 to clear). A fault
   between the log read and CLR_LOG has set OVF and LOST before OVF is read
   (``doc/registers.rst``, Fault sources and classes).
3. Read HN_FLT_CNT0-3 (``ehn_fault_counts``) before clearing the status: the write that
   clears a status bit also clears that source's count.
4. Act on each source (table above).
5. Write 1 to the handled HN_FLT_STATUS bits (``ehn_fault_clear``). A fault in the cycle of the
   clear wins (the bit stays set): read HN_FLT_STATUS again and repeat from step 2 while it is
   not zero. The status bit changes in the core cycle after the write's decode and the
   outputs one cycle later: ``irq_fault_o`` falls when the last bit clears, ``fault_n_o``
   rises when no fatal bit remains (``doc/units/register_block.rst``, Pipelining and Latency).

A fault event reaches HN_FLT_STATUS two cycles after the unit's event register and the outputs
a cycle later. A timer is due between HN_TMO_k + 2 and HN_TMO_k + ceil(HN_TMO_k / 8) + 8 cycles
after its start, never early; its report follows two cycles later, HN_FLT_STATUS three and the
outputs four (``doc/units/safety.rst``, Latency and Timeouts).

What to do on ``fault_n_o`` low: it is the hardware signal of a fatal fault for the SoC's safety
controller; software still reads and clears as above. With HN_CTRL.ISO_AUTO = 1 a fatal fault
of an ISO source has already isolated every port it names (in the cycle after the event). For
the directory sources (SF_UNCORR and DIR_STATE recover by themselves; DIR_TAG needs the
software clear) ``fault_n_o`` stays low until software has cleared the status bit.

Isolation and its release (``doc/units/safety.rst``, Port isolation; ``sw/ehn_drv.h``):

====  =================================================================  ==========================
Step  Action                                                             Driver
====  =================================================================  ==========================
1     isolate port n: write 1 to HN_ISO bit n (write 1 to set; a 0 bit   ``ehn_isolate(dev, n, 1)``
      changes nothing), or let ISO_AUTO do it. The port's requests are
      answered RSPH_ERR, its snoops answered at the home, its
      outstanding requests answered once, its owned lines recalled by
      the snoop filter's isolation sweep and written poisoned
2     reset the client on port n (its caches empty, no line held)        integrator
3     wait until HN_ISO_SWEEP.BUSY is 0 and HN_STATUS.IDLE is 1, then    ``ehn_isolate_leave``
      write 1 to HN_ISO_CLR bit n; a write refused with PSLVERR because
      a new sweep started is retried. IDLE is the whole home's: with
      other ports busy, software writes HN_CTRL.EN 0 until IDLE reads
      1, releases the port, and writes EN 1
4     the port's requests are admitted from the cycle after the write    --
====  =================================================================  ==========================

HN_ISO can never be released by a write of HN_ISO (no read-modify-write race with a hardware
isolation); only HN_ISO_CLR releases, and an automatic isolation in the cycle of a release wins.
A snoop queued for the port before the isolation is still offered on its SNP link after the
release; the reset client answers it without data.

Error injection self-tests (``ehn_selftest``, ``ehn_inject_selftest``): SF_SGL, SF_DBL, CCP_PAR
and TMO each need traffic (a lookup, a request on the chosen port, a request in flight) and
clear the source's fatal bit for the test, so ``fault_n_o`` stays high
(``doc/units/safety.rst``, Error injection).

Memory ports
------------

Address interleave (``doc/units/memory_interface.rst``, Address interleave): the memory port of
a line is an XOR fold of the whole line address ``addr[PA_W-1:6]`` in groups of
``clog2(N_MEM)`` bits; with N_MEM = 1 every line goes to port 0, with N_MEM = 2 the port is the
parity of all line bits. Every AXI address is the full line address ``{line, 6'b0}``: each memory
slave sees the block's address map unchanged (no bits removed), so each slave behind a port
must accept any address of the range, of which it receives the lines of its fold. Worked
values (PA_W 40, N_MEM 2): 0x0 port 0, 0x40 port 1, 0x80 port 1, 0xC0 port 0, 0x1000 port 1.

AXI attributes (``doc/units/memory_interface.rst``, Reads and Write channel):

===========  =================================  ==================================
Field        Reads (AR)                         Writes (AW, W)
===========  =================================  ==================================
ID           tracker entry, zero-extended to 8  the low eight bits of the line
             bits (bit TRK_W clear)             address (line[7:0]): the writes of a
                                                line, and of lines sharing those
                                                bits, are ordered by the memory
Burst        INCR, LEN 1, SIZE 5: one line in   INCR, LEN 1, SIZE 5; W beat 0 then
             two 32-byte beats                  beat 1 with WLAST
CACHE        4'b0011                            4'b0011
PROT, QOS,   0, 0, 0                            0, 0, 0
LOCK
USER         --                                 AWUSER[0] = the line is poisoned
Strobes      --                                 the line's byte enables per beat
Outstanding  up to TRK_DEPTH over all ports     up to WBB_DEPTH = 64 per port
             (one per tracker entry)            (entries awaiting B)
===========  =================================  ==================================

Requirements on the memory slave (``doc/units/memory_interface.rst``, Requirements on the
memory): RID and BID echo ARID and AWID with all 8 bits; RLAST on the second beat; beats of
different IDs may be interleaved and bursts and B responses of different IDs returned in any
order; EXOKAY is treated as OKAY. Error answers: an R beat with SLVERR or DECERR is delivered
poisoned and reported MEM_RESP; a B error is retried once, and a second error abandons the write
(MEM_RESP). Poison written on AWUSER[0] comes back to the home only as SLVERR or DECERR on a
later read (there is no RUSER): a memory that stores poison answers reads of such a line with
SLVERR. The home accepts every R beat at once unless its return queue is full and keeps BREADY
high.

I/O ports
---------

From ``doc/units/iobridge.rst`` (Configuration, Burst handling, Ordering):

======================  ====================================================================
Item                    Limit or answer
======================  ====================================================================
Outstanding bursts      32 reads and 16 writes per port
Bursts served           INCR up to 256 beats within a 4 KiB page; WRAP of 2, 4, 8 or 16
                        beats aligned to the transfer size; FIXED only with AxLEN = 0
                        (served as INCR); narrow and unaligned transfers; byte strobes
W before AW             allowed; W beats queue (8 beats) before their AW is decoded
Same ID                 R bursts and B responses in request order
Different IDs           answered in any order; read data of different IDs may interleave
                        at line-piece boundaries (a master that cannot take interleaved
                        read data must not keep reads of different IDs outstanding)
SLVERR                  reserved AxBURST, AxSIZE above the data width, FIXED with AxLEN > 0,
                        an illegal WRAP, INCR across 4 KiB, a WLAST that disagrees with
                        AWLEN (its data still written), poisoned read data, a request
                        answered RSPH_ERR by the home (all but the last two also IOP_PROTO)
DECERR                  AxADDR bits at or above PA_W not zero (IOP_ADDR_W > PA_W), IOP_PROTO
Exclusive (AxLOCK = 1)  served as a normal access, answered OKAY (the exclusive failed);
                        no EXOKAY; reported IOP_PROTO
AxCACHE, AxPROT, AxQOS  accepted and not used: every I/O access is coherent
======================  ====================================================================

An errored burst still returns all its R beats (RDATA zero) or takes all its W beats. I/O
requests are not counted by the ingress's admission (`Known limitations`_).

Memory macros per configuration
-------------------------------

The RAM wrappers ``ehn_ram_1p`` and ``ehn_ram_2p`` keep an array of at most 2,048 bits
(``MAX_FLOP_BITS``) as flops and map a larger one onto the ASAP7 platform's macros, choosing
the macro kind with the least total footprint and tiling it in width and depth
(``rtl/include/ehn_ram_macro_sel.vh``;
``doc/units/common.rst``). ``ehn_ram_2p`` (one read, one write port) uses ``fakeregfile_*``,
``ehn_ram_1p`` uses ``fakeram*``. Counts from an elaboration of each configuration's RTL (Yosys
``read_slang`` and ``hierarchy``, the macro model instances of the RAM wrappers counted by
instance name; edge-pair's 17 of the former layout agree with the README's synthesis count,
Measured results); the snoop filter's store follows ``doc/units/snoop_filter.rst`` (Storage),
whose two-word ways widen the row to 837 bits (soc-cluster) and 213 bits (edge-pair):

=============================================  =========================  ====================
RAM                                            soc-cluster                edge-pair
=============================================  =========================  ====================
Snoop-filter store                             32 fakeram7_256x256        4 fakeregfile_64x64
                                               (8 banks x 4)
Memory interface write-back buffer data        20 fakeregfile_64x64       10 fakeregfile_64x64
                                               (2 ports x 10)
Memory interface read queue                    2 fakeregfile_128x64       flops
I/O bridge read-line RAM                       16 fakeregfile_64x64       4 fakeregfile_64x64
                                               (4 ports x 4)
Direct transfer: memory-stream and lane parks  24 fakeregfile_128x64      flops
Direct transfer: line RAMs of the table        2 fakeregfile_128x64       flops
Snoop queues                                   8 fakeregfile_128x64       flops
                                               (one per port)
Atomic unit operand records                    3 fakeregfile_128x64       flops
Total                                          107: 32 fakeram7_256x256,  18 fakeregfile_64x64
                                               36 fakeregfile_64x64, 39
                                               fakeregfile_128x64
=============================================  =========================  ====================

With the former one-word ways the snoop-filter store was 24 ``fakeram7_256x256`` (soc-cluster)
and 3 ``fakeregfile_64x64`` (edge-pair); the other rows are as elaborated. Synthesis lists the
macros' LEF and liberty files in ``syn/config.mk`` (``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``,
``MACRO_PLACE_HALO`` 2 2). The macro liberty files have one (typical) corner
(``doc/synthesis.rst``, Known limits).

Known limitations
-----------------

From the README's Known issues (Missed targets, Features not yet built, Weaknesses), its Measured
results and the unit pages, those an integrator meets:

- Full-rate eviction is not built: each evicting miss takes three lookups and waits for its
  victim's Inv round trip, and the victim entries (TRK_VIC_RES, 4 in soc-cluster) are shared
  by every port. Read-miss streams on a footprint far beyond the filter's ways run at 0.173
  lines per cycle in soc-cluster against 0.9; one client that holds its snoop answers holds
  every port's victim entries until its snoop timeout (stalled_client_evict 0.148 against 0.9).
- I/O requests are not counted by the ingress's admission, and there is no per-port cap on the
  shared pool: many outstanding I/O bursts can fill the request entries and hold off coherent
  admissions until they free (nothing is lost; deep_outstanding_io misses its weighted shares
  and a read's bound).
- A stalled client slows the others: the atomic unit's return buffer is shared, so a requester
  that stops taking DAT with returns in flight stops every port's atomics
  (stalled_client_kinds: 0.0 against 0.9); a client that resets without the home keeps its
  unused credits counted as taken for 2 to 3 periods of HN_TMO_ING (edge-pair: the other
  port's rate 0.818 of its baseline meanwhile).
- The isolation sweep visits sets in idle lookup slots and at most one lookup slot in 8 (under
  full load at most 8 x SF_SETS cycles, 16,384 in soc-cluster, plus any wait for a free victim
  entry, which that bound does not cover); each swept line logs its own SNP_TMO (HN_FLT_OVF set
  with several). Leaving isolation waits for HN_STATUS.IDLE, which needs the whole home idle, not
  only the isolated port.
- Isolation: a line whose beat was offered on the isolated port's DAT link completes there and
  is its request's one answer; it waits for the client without a bound, holding that port's
  DAT slot. An isolated client that stops taking RSP holds its entries until it has had fewer
  than two response credits and returned none for 256 cycles; then their responses are
  dropped (Safety manager, Port isolation).
- After a snoop timeout or isolation a snoop may still be queued at the silent port (its hid
  has no generation). The snoop unit counts such snoops per entry and port (two, then
  saturated) and counts off the port's next answers for the entry, relying on in-order
  answers: a client that never answers a snoop leaves its count, so its later answers are
  taken as the late ones, and from a saturated count none is counted (the entry's later snoops
  of the port time out), until the port is isolated with an empty snoop queue. By reasoning,
  an INV_ACK or SNP_ACK a cycle or two after a late forwarded line of the same port can be
  counted off in its place (SNP_TMO then names a port that answered). Isolate (ISO_AUTO with
  SNP_TMO fatal) and reset a port that timed out.
- A timeout answers RSPH_ERR only a request whose answer needed what timed out: a GetM
  answered GRANT or DATA while a sharer's Inv-Ack timed out completes, and the silent sharer's
  copy stays stale until the port is isolated and reset (Safety manager, Timeouts).
- A read's memory timer stops when its line has arrived at the home: a requester that never
  takes DAT again holds its lines and entries (and other ports' requests of those lines wait
  behind them) until its request timeout reports REQ_TMO and software isolates the port.
- Every read goes to memory, also for a line wholly in the write-back buffer. A write lost
  (an error to its retry, or no B within the write timeout) leaves memory's copy unknown
  (MEM_RESP) and the line's later reads poisoned until it is written again; past
  16 + WBB_DEPTH - 4 such lines not yet written again, every read of the port is poisoned until
  a core reset, reported only as that line's MEM_RESP. A B that never comes makes the later
  writes of its AWID end lost by the write timeout (Memory interface, Known weaknesses).
- CCP_PAR injection inverts a parity bit only, never a field. On the RSP link it can drop a
  COMP_ACK, whose entry then waits until reset (REQ_TMO reports it; inj_link_rsp fails).
- Fault records: one record is kept (no queue), and two events of one source on one port in a
  cycle count once in HN_FLT_CNTn (HN_FLT_OVF.LOST set). The SF_UNCORR record names no set or
  way (a scrub's has port, entry and address zero), IOP_PROTO's no address, and MEM_RESP has
  one class: a BRESP error that the retry recovers is logged UNCORR like a lost write.
- Directory errors: a request of a recoverable or recovering way's line is answered RSPH_ERR
  (with no victim entry free the way stays recoverable until a later lookup of the set); the
  recovery recalls the MESI-class ports one round trip at a time; in a set with a tag-lost way
  every miss is answered RSPH_ERR, a Put's data written poisoned, until software clears the
  way (Protocol, Directory errors).
- No wait bound: a request that waits on a full set under same-set traffic (WAIT_NOW), and a
  high-index chain head while lower heads keep freeing; within an age class selection is
  round robin. In soc-cluster reads of ports 2, 3 and 6 exceed deep_outstanding's starvation
  bounds (689 to 703 cycles against 548 to 667).
- A REQ with bad parity is answered RSPH_ERR with its received txnid, so a corrupt txnid
  answers another transaction of the client; a corrupt opcode field leaves the port waiting
  for write data, or a line without a request, until the pairing bound (2 to 3 periods of
  HN_TMO_ING, CCP_TMO). A line retired by its bound after its request was retired by the head
  bound gives that txnid a second RSPH_ERR.
- No test issues HN_PORTRST or checks the port clear by isolation; the ingress's pairing
  bounds and credit window were run only at HN_TMO_ING's reset value (1024).
- Missed figures (README, Measured results): iop_ar_latency_idle 9 cycles against 6 in both
  configurations (a coherent GetS takes 5); in soc-cluster read_miss_throughput_random 0.873
  lines per cycle against 0.9 and the project's atomic aim 0.2467 against 0.2549 atomics per
  cycle; iop_read_throughput_single_id 0.6964 (soc-cluster) and 0.1054 (edge-pair) against the
  I/O bridge page's 0.9 and 0.1125; in edge-pair sf_lookup_rate_top 0.378 against 1.0 lookups
  per cycle. Area aims missed by unit syntheses: direct transfer (118,942 cells at soc-cluster
  parameters against 73,745), the tracker (107,926 at TRK_DEPTH 128 against half its earlier
  162,373) and the memory interface (about 72,000 a port in edge-pair against 30,000).
- PPROT is not decoded; an APB master that drops PSEL before PREADY leaves the block in its done
  state (Register block, Known weaknesses).
- The register block needs ``clk`` more than about twice ``apb_pclk``: at a slower core clock its
  return after a core reset can take long (Clocks and timing constraints). An access in flight
  at a core reset may be answered with its response from before the reset, whose effect the
  reset clears (Resets).
- Timing: neither shipped configuration was synthesized whole on this revision (edge-pair's
  run of the previous revision missed hold before placement by 2.0 ps at BC, flops into the
  register-file macros' write pins); the logic added in the last revisions has not been timed
  in ASAP7 at the top level, nor have three long single-cycle paths found by reading (README,
  Weaknesses) or the I/O bridge's R grant (about 25 gate levels by count). make pnr has laid
  out one of edge-pair's units (those over 50,000 cells are not laid out), so the layout
  sign-off has not passed (Synthesis and timing before placement, Layout). The SDC's crossing
  exceptions for ``ehn_cdc_rr`` and its reset-input exceptions have not been through synthesis
  or timing; the SDC has no case analysis for ``test_mode_i`` and the scan flow is not run.

Open points between pages
-------------------------

Where the pages this guide follows do not yet agree, or name a hardware connection that the top
level does not make yet:

- HN_TMO_ING (the ingress time base, 0x02C, reset 1024), HN_PORTRST (per-port soft reset,
  0x06C) and HN_SF_CLR (software clear of a snoop-filter way, 0x058: SET, WAY, BUSY) are in the
  map and drive the ingress and the snoop filter. HN_ERRINJ1 names the way and word that
  SF_SGL and SF_DBL flip in the next lookup's set.
- HN_STATUS occupancy: the tracker (TRK_IDLE) and the ingress (ING_IDLE) drive their own;
  SNP_IDLE to ATOM_IDLE follow the tracker's idle until those units' outputs are built.
  SWEEP_BUSY and HN_ISO_SWEEP come from the snoop filter's isolation sweep, HN_CRD_STATUS from
  the ingress.
- CCP_TMO is raised by the ingress and DIR_TAG by the snoop filter (its set and way in the
  record; the line is unknown).
- Snoop-filter injection: ``doc/units/safety.rst`` (Error injection) says SF_SGL and SF_DBL flip
  bits of the next lookup's PLRU code word and the lookup is served normally, and its driver
  self-test table expects SF_UNCORR alone for SF_DBL; ``doc/units/snoop_filter.rst`` (Error
  injection) flips a word of a way instead, so SF_DBL on a state word starts the directory-error
  recovery (a recall of the way's line from every MESI-class port) and on a tag word raises
  DIR_TAG. Which one holds decides whether the SF_DBL self-test disturbs traffic in service.
- DIR_STATE: raised by the safety manager's owner check of a hit and by the protocol engine's
  recovery of a state code the mode lacks (``doc/protocol.rst``, Directory errors).

What was run for this page
--------------------------

The figures are taken from the pages and files named. The macro table's counts come from a
Yosys ``read_slang`` elaboration of each shipped configuration's RTL, apart from the snoop-filter
store, which follows its page. No simulation, synthesis or timing run was made for this page;
the bring-up and fault-handling sequences are those of ``sw/ehn_drv.c``, whose bring-up and
injection self-test are run against the RTL by the reg_driver and reg_driver_selftest tests
(``doc/test_plan.rst``).
