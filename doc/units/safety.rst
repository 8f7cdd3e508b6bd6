Safety manager
==============

The safety manager (``rtl/safety``) collects the fault events of every unit into classes, keeps
the first-error and overflow logs, drives ``irq_fault`` and ``fault_n``, times every tracker
entry's request, snoop and memory phase, and holds the error-injection and port-isolation
controls. Its registers (HN_FLT_STATUS, HN_FLT_LOG0-2, HN_FLT_OVF, HN_ERRINJ, HN_ISO) are
decoded by the register block (``doc/units/register_block.rst``) and stored here; the map is
``doc/registers.rst``. Everything runs on the core clock ``clk``.

==================  ===========================================================================
Module              Function
==================  ===========================================================================
``ehn_sm``          Parameter checks; the collector, the timeout unit and the controls.
``ehn_sm_flt``      Fault collector: HN_FLT_STATUS, counts, first-error log, overflow and
                    lost flags, ``irq_fault``, ``fault_n``, automatic isolation requests.
``ehn_sm_tmo``      Timeout unit: three time bases, per-entry age bits, the registered pick and
                    the timeout report.
``ehn_sm_ctl``      HN_ERRINJ one-shot control and HN_ISO (set and release).
``ehn_sm_inj``      Injection on the inbound links in ``ehn_top``: RSP and DAT parity of a
                    coherent port, RRESP of a memory port, ARLOCK of an I/O port.
``ehn_sm_src``      Record stage in ``ehn_top``: per source the first record (port, entry,
                    way, line), the number of events and the ports named, registered.
==================  ===========================================================================

Signal prefixes: ``sm_`` (``ehn_sm``), ``fc_`` (collector), ``to_`` (timeout unit), ``ct_``
(controls); ``_q`` / ``_d`` a register and its next value, ``_s1`` / ``_s2`` the timeout pick
stages.

Configuration
-------------

``N_CCP`` (1 to 16), ``TRK_DEPTH`` (power of 2, 8 to 128) and ``PA_W`` (32 to 52), as in
``doc/architecture.rst``, checked at elaboration by ``ehn_sm``. ``TRK_W`` = log2(TRK_DEPTH),
``LINE_W`` = PA_W - 6.

Run-time configuration, from the register block: HN_FLT_EN, HN_FLT_FATAL, HN_CTRL.ISO_AUTO,
HN_TMO_REQ, HN_TMO_SNP, HN_TMO_MEM.

Fault sources and classes
-------------------------

Every fault event names one source (the bit positions of HN_FLT_EN, HN_FLT_STATUS,
HN_FLT_FATAL, HN_FLT_OVF.LOST and the counts of HN_FLT_CNTn; ``FLT_N`` = 12 sources, the
register vectors are 16 bits and bits 12 to 15 read 0). Each source has a base class; a source
whose HN_FLT_FATAL bit is set is of class FATAL instead (HN_FLT_FATAL can raise every source,
SF_CORR included, for a safety concept that treats any directory error as fatal). Reset value
of HN_FLT_FATAL: SF_UNCORR, DIR_STATE and DIR_TAG (0xA08).

==  ===========  ======  ==================================  ====  ===  ===  ====  =====
#   Source       Base    Raised by                           PORT  TRK  WAY  ADDR  ISO
==  ===========  ======  ==================================  ====  ===  ===  ====  =====
0   CCP_PARITY   UNCORR  REQ, DAT or RSP parity error at     yes   --   --   --    yes
                         the ingress (message dropped)
1   CCP_ILLEGAL  UNCORR  illegal opcode or ID, a COMP_ACK    yes   some --   some  yes
                         from the wrong port, a message
                         illegal for the line's state, a
                         late answer after a timeout
2   SF_CORR      CORR    snoop-filter single-bit error,      yes   yes  --   yes   --
                         corrected (a scrub report: zero
                         PORT, TRK, ADDR)
3   SF_UNCORR    UNCORR  snoop-filter double-bit error       yes   yes  --   yes   --
4   REQ_TMO      UNCORR  request timeout (below)             yes   yes  --   yes   --
5   SNP_TMO      UNCORR  snoop timeout (below)               yes   yes  --   yes   yes
6   MEM_TMO      UNCORR  memory timeout (below)              yes   yes  --   yes   --
7   MEM_RESP     UNCORR  SLVERR or DECERR on R or B, a       --    yes  --   yes   --
                         stray RID or BID, the late R or B
                         after a memory timeout
8   IOP_PROTO    UNCORR  I/O-port request the bridge cannot  yes   --   --   --    --
                         serve
9   DIR_STATE    UNCORR  a directory way whose fields        --    yes  --   yes   --
                         contradict its state (below)
10  CCP_TMO      UNCORR  a coherent-port ingress head,       yes   --   --   --    yes
                         write-data slot or credit held
                         past its bound (retired with an
                         error answer, or reclaimed)
11  DIR_TAG      UNCORR  a snoop-filter way whose tag is     --    --   yes  yes   --
                         lost (its set fenced with RSPH_ERR
                         until software scrubs it)
==  ===========  ======  ==================================  ====  ===  ===  ====  =====

PORT, TRK, WAY and ADDR say which log fields the source supplies; a field a source does not
supply is logged as zero. PORT is the requester (SRC_W = 5 bits: bit 4 clear for coherent port
[3:0], set for I/O port [2:0]); for SNP_TMO it is the silent snoop target, for CCP_TMO the port
whose head, slot or credit was held, for SF_UNCORR the requester of the lookup. ADDR is the
line address (bits [5:0] zero); for DIR_TAG it is the line when the snoop filter knows it, and
otherwise the set index alone in the line-address bits with HN_FLT_LOG0.ASET = 1. ISO marks
the sources whose coherent port names the faulty client (automatic isolation, Fault
collector); the others name the requester of a request that failed elsewhere.

The records are built by ``ehn_sm_src`` (in ``ehn_top``, between the units and ``ehn_sm``),
one register stage after the units' events. Per source and cycle the record stage gives the
collector:

- one record {PORT, TRK, LOC (= {ASET, WAY}), line}: the first event in the order below;
- the number of events of the cycle, ``flt_num`` (5 bits), counted as below; more than one
  means the others are not logged (they set HN_FLT_OVF.LOST, Fault collector);
- for the ISO sources, the set of coherent ports named in the cycle, ``flt_ports``
  [N_CCP], so that every port's event reaches automatic isolation.

Events and records per source:

- CCP_PARITY: the ingress's REQ and DAT and the RSP intake's per-port parity events. Record:
  PORT = the lowest port with an event. Number: the ports with an event; a port with errors on
  two or three links in one cycle counts once and also sets LOST. Ports: every port with an
  event.
- CCP_ILLEGAL, in this order: the protocol engine's illegal row (PORT = the requester, TRK,
  ADDR); the snoop unit's unexpected or late answer (PORT = the answering port, TRK = the entry
  the answer named, ADDR zero); then, lowest port first, the ingress's illegal REQ or DAT, the
  RSP intake's illegal answer, a COMP_ACK naming another port's entry (tracker) and a stray
  forwarded line (direct transfer), PORT only. Number: one for the engine's record, one for the
  snoop unit's, and one per port with any of the per-port events (more than one event of a
  port in the cycle counts 1 and sets LOST). Ports: the engine's requester when it is a
  coherent port, the snoop unit's port, and every port with a per-port event.
- SF_CORR and SF_UNCORR: the snoop filter's event, with the lookup's requester, entry and line
  when it comes with a lookup result; zero fields for a background-scrub report. Number 1. The
  protocol engine's ``act_uncorr`` is the same lookup one cycle later and is not counted again.
- MEM_RESP: the memory interface's per-port events, lowest memory port first, an R event before
  a B event: an R beat with SLVERR or DECERR gives TRK = its RID (the tracker entry) and ADDR =
  that entry's line (``ent_line_i`` of ``ehn_sm_src``, the tracker's entry records); a stray RID
  gives zero fields; a B event gives ADDR = the write's line (zero for a stray BID) and TRK zero
  (the AWID is a write-back buffer index, not an entry). Last, the tracker's late-completion
  event (``trk_late_mem_i`` [TRK_DEPTH] of ``ehn_sm_src``: a read or write done of an entry
  whose memory timeout was reported): the lowest such entry, TRK = the entry, ADDR = its line.
  Number: one per memory port with an R event, one per memory port with a B event, and one
  for the late completions, two when there are two or more in the cycle (the count then
  undercounts; LOST is set).
- IOP_PROTO: ``iop_proto_i`` [N_IOP] of ``ehn_sm_src``, the I/O bridge's per-port fault events
  (a burst the bridge cannot serve, an exclusive access); PORT = the lowest I/O port with an
  event, {1, port} (SRC_IO_B set); the bridge gives no address with its event, so ADDR is zero.
  Number: the I/O ports with an event.
- DIR_STATE: the snoop filter's registered lookup result (``dir_*_i`` of ``ehn_sm_src``, with
  the sharer vector ``dir_sharers_i``): a hit without an uncorrectable error in a stable state
  with an owner (DIR_EM, DIR_O, DIR_F) whose owner is not among its sharers (the sharer vector
  holds every holder, the owner included, ``doc/units/snoop_filter.rst``; an owner field that
  names no coherent port is never among them, so the check fires at N_CCP = 16 too), or in a
  busy state with an owner (DIR_BE, code 7) whose owner field names no coherent port (owner >=
  N_CCP: a recovery way, DIR_BE whose owner is not among its sharers, is legal there). TRK =
  the lookup's entry, ADDR = its line. And
  the protocol engine's recovery of a way whose state code the directory mode lacks (DIR_O
  outside MOESI, DIR_F outside MESIF; ``doc/protocol.rst``, Directory errors): ``dir_code_*_i``
  of ``ehn_sm_src``, the action's entry and the way's own line, taken first when both come in
  one cycle. Number 1.
- CCP_TMO: ``ing_tmo_i`` [N_CCP] of ``ehn_sm_src``, the ingress's per-port pulse
  (``ing_flt_tmo_o``); PORT = the lowest port. Number: the ports with a pulse. Ports: every
  port with a pulse.
- DIR_TAG: the snoop filter's directory-fault record ``dir_tag_*_i`` of ``ehn_sm_src``: valid,
  way (WAY, 4 bits), the line and whether the line is known (``dir_tag_line_ok_i``; when not,
  the line input carries the set index in its low bits and ASET is logged 1). Number 1.
- REQ_TMO, SNP_TMO, MEM_TMO: the timeout unit, one record per cycle with all fields, number 1;
  for SNP_TMO the silent target's port is also its port set.

In ``ehn_top`` the CCP_TMO input is the ingress's ``ing_flt_tmo_o`` and the DIR_TAG record the
snoop filter's ``flt_dir_tag_o`` with its set and way (the line is not known).

Ports
-----

``ehn_sm``

===========================  ======  =============================================================
Signal                       Dir     Meaning
===========================  ======  =============================================================
``clk``, ``rst_n``           in      core clock and reset
**Fault events**
``flt_valid_i``              in      [FLT_N] one pulse per source and cycle (registered in
                                     the record stage)
``flt_port_i``               in      [FLT_N x SRC_W] port of each source's record
``flt_trk_i``                in      [FLT_N x TRK_W] tracker entry of each source's record
``flt_loc_i``                in      [FLT_N x FLT_LOC_W] {ASET, WAY} of each source's record
``flt_line_i``               in      [FLT_N x LINE_W] line address of each source's record
``flt_num_i``                in      [FLT_N x FLT_NUM_W] events of the source in the cycle (5
                                     bits, at least 1 with its valid)
``flt_ports_i``              in      [FLT_N x N_CCP] coherent ports named as faulty clients by
                                     the source's events of the cycle (ISO sources)
**Configuration** (from the register block)
``cfg_flt_en_i``             in      HN_FLT_EN
``cfg_flt_fatal_i``          in      HN_FLT_FATAL
``cfg_iso_auto_i``           in      HN_CTRL.ISO_AUTO
``cfg_tmo_req_i`` .. mem     in      HN_TMO_REQ, HN_TMO_SNP, HN_TMO_MEM (32 bits each)
**Register writes** (from the register block; one-cycle pulses, values already byte-masked)
``rg_status_clr_i``          in      [FLT_N] HN_FLT_STATUS bits to clear (write of 1); also
                                     clears the source's count
``rg_ovf_clr_i``             in      HN_FLT_OVF.OVF written with 1
``rg_lost_clr_i``            in      [FLT_N] HN_FLT_OVF.LOST bits written with 1
``rg_log_clr_i``             in      HN_FLT_OVF.CLR_LOG written with 1
``rg_errinj_wr_i``           in      HN_ERRINJ written; new SEL and PORT in ``rg_errinj_sel_i``
                                     (4) and ``rg_errinj_port_i`` (4)
``cfg_errinj_kind_i``        in      HN_ERRINJ.KIND (2), kept in the register block
``cfg_errinj1_i``            in      HN_ERRINJ1 (32), kept in the register block
``rg_iso_set_i``             in      [N_CCP] HN_ISO bits written with 1
``rg_iso_clr_i``             in      [N_CCP] HN_ISO_CLR bits written with 1 (the register block
                                     has already refused a write during the sweep)
**Register views** (to the register block's read mux)
``sm_status_o``              out     [FLT_N] HN_FLT_STATUS
``sm_log0_o`` .. ``log2_o``  out     HN_FLT_LOG0, HN_FLT_LOG1, HN_FLT_LOG2 (32 bits each, as read)
``sm_ovf_o``                 out     HN_FLT_OVF.OVF
``sm_lost_o``                out     [FLT_N] HN_FLT_OVF.LOST
``sm_cnt_o``                 out     [FLT_N x FLT_CNT_W] the counts of HN_FLT_CNTn
``sm_errinj_sel_o``,         out     HN_ERRINJ.SEL and PORT
``sm_errinj_port_o``
``sm_iso_o``                 out     [N_CCP] HN_ISO.PORTS, also the isolation output to the
                                     ingress, the snoop unit, the tracker and direct transfer
**Fault outputs**
``irq_fault_o``              out     high while any HN_FLT_STATUS bit is set (registered)
``fault_n_o``                out     low while a bit set in both HN_FLT_STATUS and HN_FLT_FATAL is
                                     set (registered, high out of reset)
**Timeout events** (from the tracker and snoop unit; not connected in this revision)
``tmo_req_start_i``,         in      [TRK_DEPTH] per entry: the entry is allocated / freed
``tmo_req_stop_i``
``tmo_snp_start_i``,         in      [TRK_DEPTH] per entry: its snoops are issued / its last
``tmo_snp_stop_i``                   snoop answer is counted
``tmo_mem_start_i``,         in      [TRK_DEPTH] per entry: its AR or write intake is issued /
``tmo_mem_stop_i``                   its write is done (the tracker's registered events)
``ent_src_i``                in      [TRK_DEPTH x SRC_W] per entry: the requester
``ent_line_i``               in      [TRK_DEPTH x LINE_W] per entry: the line address
``ent_snp_port_i``           in      [TRK_DEPTH x SRC_W] per entry: the lowest coherent port
                                     whose snoop answer the entry still waits for
``tmo_snp_now_i``            in      [TRK_DEPTH] level per entry: its armed snoop timer is due at
                                     once (the entry waits for a port that cannot answer)
``tmo_snp_rearm_i``          in      [TRK_DEPTH] event per entry: direct transfer decided a
                                     forwarded line of the entry; its running snoop timer
                                     restarts (Timeouts, the decision between a timeout and a
                                     line)
``tmo_mem_arrived_i``        in      [TRK_DEPTH] level per entry: direct transfer holds the
                                     entry's memory line complete (its read's last beat has
                                     arrived); its memory timer is held stopped (Timeouts,
                                     Timer events)
**Timeout actions** (to the tracker, the snoop unit and direct transfer)
``tmo_err_valid_o``          out     pulse: complete entry ``tmo_err_trk_o`` with error for the
                                     timeout ``tmo_err_kind_o`` (SNP or MEM); no ready, the
                                     tracker takes one per cycle
``tmo_err_kind_o``           out     2 bits: TMO_REQ 0, TMO_SNP 1, TMO_MEM 2
``tmo_err_trk_o``            out     [TRK_W] tracker entry
**Error injection** (levels, held until the unit reports the injection applied)
``inj_sf_sgl_o``,            out     flip one / two bits of the next snoop-filter lookup's read
``inj_sf_dbl_o``
``inj_sf_done_i``            in      pulse: the snoop filter applied the injection
``inj_ccp_par_o``            out     [N_CCP] one-hot: a parity error on the next REQ message
                                     received on that port (CCP_PAR with LINK = REQ)
``inj_ccp_done_i``           in      [N_CCP] pulse: the ingress applied it on that port
``inj_link_o``               out     [N_CCP] one-hot: CCP_PAR on the RSP, DAT or snoop-answer
                                     link (HN_ERRINJ1.LINK), to ``ehn_sm_inj``
``inj_mem_o``                out     [N_MEM] one-hot: MEM_RESP, to ``ehn_sm_inj``
``inj_iop_o``                out     [N_IOP] one-hot: IOP_PROTO, to ``ehn_sm_inj``
``inj_dir_o``                out     DIR_STATE, to ``ehn_sm_src``
``inj_ext_done_i``           in      pulse: ``ehn_sm_inj`` or ``ehn_sm_src`` applied one of
                                     the four above
===========================  ======  =============================================================

Connected in ``ehn_top``: the restarts from direct transfer; the snoop timer's events,
``ent_snp_port_i`` and ``tmo_snp_now_i`` from the snoop unit (``doc/units/snoop.rst``, Safety); ``inj_ccp_par_o`` / ``inj_ccp_done_i``
to and from the ingress (``doc/units/ingress.rst``); ``sm_iso_o`` to the ingress and the snoop
unit and the tracker; the request and memory timers' events and ``ent_src_i`` /
``ent_line_i`` from the tracker (``doc/units/tracker.rst``), which also takes ``tmo_err_*``
and carries out the error completion; ``ent_line_i`` also gives the record stage the line of
an R error (MEM_RESP). ``inj_sf_sgl_o`` / ``inj_sf_dbl_o`` / ``inj_sf_done_i`` are connected to the snoop
filter, with HN_ERRINJ1.WAY and WORD on its ``inj_way_i``, ``inj_tag_i`` and ``inj_st_i``;
``inj_link_o``, ``inj_mem_o`` and ``inj_iop_o`` to ``ehn_sm_inj``, which sits on the ports'
RSP and DAT parity, RRESP and ARLOCK inputs in front of the RSP intake, the ingress, the
memory interface and the I/O bridge; ``inj_dir_o`` to ``ehn_sm_src``.

Fault collector
---------------

In each cycle ``fc_hit`` = ``flt_valid_i`` AND HN_FLT_EN.

- HN_FLT_STATUS: bit k is set in the cycle after ``fc_hit[k]``; a write of 1 clears it; when a
  set and a clear meet in one cycle the set wins.
- Counts (HN_FLT_CNTn, 8 bits per source): count k adds ``flt_num[k]`` in the cycle after
  ``fc_hit[k]`` and stops at 255; the write of 1 that clears status bit k also clears count k
  (in a cycle with both, the count becomes that cycle's ``flt_num[k]``). The count is the trace
  of every event of a cycle that the log does not hold.
- First-error log: when HN_FLT_LOG0.VALID is clear (or cleared by CLR_LOG in this cycle) and
  ``fc_hit`` is not zero, the record of the lowest-numbered source of ``fc_hit`` is logged:
  CLASS (FATAL if its HN_FLT_FATAL bit is set, otherwise its base class), SRC, PORT, TRK, WAY,
  ASET, ADDR, VALID = 1. The log does not change again until software writes
  HN_FLT_OVF.CLR_LOG = 1.
- Lost events: HN_FLT_OVF.LOST bit k is set in the cycle after ``fc_hit[k]`` when any event of
  source k in that cycle is not logged: the log was full, or another source was logged, or
  ``flt_num[k]`` > 1 (the record stage kept only the first). HN_FLT_OVF.OVF is set with any
  LOST bit. Both are write 1 to clear; a set in the cycle of the clear wins.
- ``irq_fault_o`` = OR of HN_FLT_STATUS, ``fault_n_o`` = NOR of HN_FLT_STATUS AND
  HN_FLT_FATAL, both registered from the status register.
- Automatic isolation: with HN_CTRL.ISO_AUTO = 1, every coherent port in ``flt_ports[k]`` of a
  hit of an ISO source k (CCP_PARITY, CCP_ILLEGAL, SNP_TMO, CCP_TMO) whose HN_FLT_FATAL bit is
  set has its HN_ISO bit set in the next cycle. So fatal parity errors on two ports in one
  cycle isolate both, whichever the log holds. A field that is zero because a unit gave no
  port never names port 0: only the port sets count.

There is no fault queue: the log holds one record, and what is not logged is counted per
source (HN_FLT_CNTn) and flagged per source (HN_FLT_OVF.LOST). Reading and re-arming the log
without losing the trace of a fault: read HN_FLT_LOG0-2, write HN_FLT_OVF.CLR_LOG alone, then
read HN_FLT_OVF and write back the value read (``ehn_fault_log_take`` of ``sw/ehn_drv.c``): a
fault after the CLR_LOG write is logged anew, one between the log read and the CLR_LOG write
sets OVF and LOST before OVF is read, and only the bits seen are cleared.

Timeouts
--------

Each tracker entry has three timers: request (``tmo_req_start_i`` to ``tmo_req_stop_i``), snoop
and memory. A timer counts in steps of a time base shared by all entries, one per kind:

- Time base of kind k: step P_k = ceil(HN_TMO_k / 8) cycles (a shift and an add, no divide), a
  down-counter that ticks once every P_k cycles. HN_TMO_k = 0 stops the time base: no timer of
  that kind advances or fires. A change of HN_TMO_k (seen in core cycle w) restarts the time
  base: the step register takes the new P_k at the end of w, the count restarts from it at the
  end of w+1, and the next tick comes in w+1+P_k; so for a timer started after w the detection
  bound below holds with the new value. Timers already running keep their age and count the
  remaining ticks at the new step (their bound is then between the two values' bounds).
- Per entry and kind, 4 age bits (``TMO_AGE_W``): 0 idle; a start event sets 1; every tick
  advances 1 to 10; at 10 (``TMO_AGE_DUE``, nine ticks after the start) the timer is due; a due
  timer that is picked goes to 11 (``TMO_AGE_FIRED``) and stays there until its stop event. A
  stop event sets 0 in every state; a start in the same cycle as a stop wins. A restart (snoop
  kind, from direct transfer) sets 1 in states 1 to 11 and keeps 0; a stop in the same cycle
  wins over it.
- Detection bound: a timer is due (age 10 in its register) in the cycle after its ninth tick.
  Counted from the cycle of the start event, that is between HN_TMO_k + 2 and
  HN_TMO_k + P_k + 8 cycles (the first tick comes 1 to P_k cycles after the start, then eight
  steps of P_k, one cycle for the register, and HN_TMO_k <= 8 P_k <= HN_TMO_k + 7): never
  early, and late by at most one eighth of HN_TMO_k plus 9 cycles. For the requirements'
  HN_TMO_SNP = 4096: P = 512, due 4098 to 4609 cycles after the snoops were issued. A start in
  a cycle with a tick does not count that tick.
- Due at once: while ``tmo_snp_now_i[k]`` is high, an armed snoop timer of entry k (age 1 to 9)
  goes to 10 (due) in the next cycle, whatever HN_TMO_SNP holds (0 included). The snoop unit
  raises it for an entry that waits for a forward answer from an isolated port (Port
  isolation), so that the entry gets the snoop timeout's error completion without waiting.
- Report latency: a due timer is picked into the kind's one-hot register in the next cycle
  (``_s1``), and the report is registered one cycle later (``_s2``: ``tmo_err_*`` to the
  tracker and the collector's REQ_TMO / SNP_TMO / MEM_TMO event); HN_FLT_STATUS and the log
  follow one cycle later and ``irq_fault_o`` / ``fault_n_o`` one more. Due timer in cycle t:
  report in t+2, status and log in t+3, ``irq_fault_o`` and ``fault_n_o`` in t+4, when no other
  timer is waiting.
- Report order by age: each kind picks one entry per cycle; the report stage takes one kind per
  cycle, the kind whose pick register was loaded first (a 3-bit order of the three pick
  registers: a kind whose register takes a new pick becomes the youngest; picks loaded in the
  same cycle go SNP, MEM, REQ). So no kind waits behind a stream of another kind's reports: a
  pick waits at most two reports. In the worst case every entry of every kind is due at once
  and the last is reported 3 x TRK_DEPTH cycles late.
- The pick: ``ehn_first_one`` over the kind's due vector (a log-depth prefix OR) feeds only the
  one-hot register; the report stage selects the entry's record by AND-OR with that register.
  No priority chain over the entries feeds other logic in the same cycle.

What a timeout does:

- Request timeout (REQ_TMO): reported only (the entry never completed); the entry's snoop and
  memory timers act on it. Not sent to the tracker.
- Snoop timeout (SNP_TMO, PORT = the silent target): ``tmo_err`` with kind SNP. The tracker and
  snoop unit complete the entry as if the silent target had answered without data (Inv-Ack
  relayed for a missing Inv-Ack; a missing forward answer completed by direct transfer, whose
  forward done ends the entry's snoop wait, ``doc/units/snoop.rst`` Safety). A line the silent
  target was to forward is treated as lost: the requester is answered with RSPH_ERR, and when
  the silent target was the line's owner the line is written to memory poisoned. A missing
  Inv-Ack loses no line: the requester's DATA from memory or GRANT is sent as its row gives it
  (a PutV's COMP, held for the snoops, is answered RSPH_ERR). When the silent target was the
  MESIF forwarder (DIR_F: a clean copy, which memory holds) memory is left as it was.
- Memory timeout (MEM_TMO, PORT = the requester): ``tmo_err`` with kind MEM. The requester is
  answered with RSPH_ERR when its answer needs the access that timed out: a line from memory
  not yet committed, or the write a PUT_ACK or COMP waits for. Otherwise (a speculative read
  that the row does not use: a GRANT, a DATA from an owner) the answer is the row's. The AXI
  ID is the tracker entry, so the entry may not take a new memory access before the late R
  (last beat) or B has arrived and been dropped; the tracker keeps it until then.
- Relays of a request answered RSPH_ERR, by a timeout or otherwise (the isolation, the
  directory): no INV_ACK with the request's txnid reaches the client after its RSPH_ERR. An
  Inv-Ack relayed before the tracker's RSPH_ERR decision is on the RSP link before the
  RSPH_ERR; one that the snoop unit would relay later is counted and dropped
  (``doc/units/tracker.rst``, Relays after an RSPH_ERR). A SNP timeout's RSPH_ERR follows the
  entry's snoop collection, so the missing Inv-Acks counted as given are relayed before it; a
  MEM timeout's RSPH_ERR does not wait for the collection, so Inv-Acks that arrive after it
  are dropped.
- Timer events: the snoop timer starts when the snoop unit issues the entry's snoops and stops
  when it has counted the last answer (one cycle after that answer's event). The memory timer
  starts at the entry's AR or write intake (the tracker's registered ``mr_*`` / ``mw_*``
  handshake) and times memory alone. A read stops it when its last beat has arrived: direct
  transfer's ``tmo_mem_arrived_o`` to ``tmo_mem_arrived_i`` (a level, the OR of its memory
  streams' registered complete flags) is high while the entry's line is complete in a
  stream, from the cycle after its beat 1 on direct transfer's ``md_*`` input (3 cycles after
  the last R beat at the memory port when no beat waits ahead,
  ``doc/units/memory_interface.rst``) until the cycle after the line leaves, and holds the
  timer stopped (age 0, as a stop event in each of those cycles). A write stops it at the
  tracker's registered write done (``tmo_mem_stop_i``: the line in the memory interface's
  write-back buffer; the AW-to-B time is the memory interface's own write timeout, and no
  write of an entry waits after its B). A read and a tracker write never share an entry
  (Gets and ATOMIC read, Puts write). What a line waits for after its arrival (its action,
  its requester's DAT slot, which the client may stall for a bounded time,
  ``doc/coherent_port.rst``, Ordering rules, rule 3; an ATOMIC's snoops; the atomic unit) is
  not timed by the memory timer: a line held by a requester that stalls its DAT link is bounded by the entry's
  request timer (REQ_TMO naming the requester, a report) and the port's isolation (HN_ISO),
  which discards the line and answers the request (Port isolation); an ATOMIC's wait for its
  snoops by the snoop timer. Direct transfer adds one restart event of the snoop kind (the
  forwarded line decided, below).
- Decision between a timeout and a line (the requirements' corner case "a timeout firing in
  the same cycle as the late response arrives"): every line direct transfer would deliver (a
  memory line or a forwarded line, to a coherent port, an I/O port or the atomic unit) is
  decided against its entry's timeout once, in its decision cycle d: for a memory line the
  first cycle in which it is complete in its memory stream (its arrival), for a forwarded
  line its first cycle in the decided-line register of the forwarded-data lane
  (``doc/units/direct_transfer.rst``, Timeouts):

  - a report of the line's entry on ``tmo_err_valid_o`` in d, or in an earlier cycle, wins:
    the line is dropped (a memory line only for a MEM report, at its pick or in the routing
    table; a forwarded line for a SNP report, not offered in d), the tracker answers the
    requester RSPH_ERR, and the line is the late answer: a forwarded line is reported
    CCP_ILLEGAL by the snoop unit (its answer event names an entry whose wait the timeout
    ended) and, when dirty, written to memory poisoned (its data is not used); a memory line
    is reported MEM_RESP (below);
  - otherwise the report is cancelled. A memory line holds its entry's memory timer stopped
    from d on (``tmo_mem_arrived_i``, Timer events), which, like a stop event in the cycle of
    the report stage, cancels the pick (below): no MEM report of the entry is registered in d
    or later, so none meets the line, which is offered from d+1 on. A forwarded line raises
    its entry's snoop timer restart in d (``tmo_snp_rearm_o`` of ``ehn_dtx`` to
    ``tmo_snp_rearm_i``, combinational from its registers). A restart sets a running timer
    (age 1 to 7) back to 1 and leaves an idle one idle; like a start or stop in the cycle of
    the report stage it cancels the pick, so no SNP report for the entry is registered in d
    or later, and the line may be taken in d.

  A line is *committed* (``cmt_o`` of direct transfer to the tracker's ``dtx_cmt_i``,
  registered): a memory line when its destination takes it (in d+1 or any later offer; a
  line offered and not taken, its slot busy, goes back to its stream and waits, and no
  timeout drops it, whatever it waits for), a forwarded line in d itself (it is then taken by
  the requester's slot or written into the lane's park, and a parked line is never dropped
  by a timeout; the snoop unit counts the answer and stops the timer). The requester of a
  committed line gets the DATA and no error (unless its port is isolated before the DATA is
  offered on its link: Port isolation).

  So each entry has exactly one outcome, DATA or RSPH_ERR, never both and never neither; the
  line is delivered at most once. In cycles of a memory line whose beat 1 is on direct
  transfer's ``md_*`` input in cycle a (``doc/units/direct_transfer.rst``, Latency): d = a+1,
  offered from a+2 (a+2 with its record decided and its slot free), DATA beat 0 on the
  requester's link from a+3. A MEM report with ``tmo_err_valid_o`` in a+1 or earlier wins;
  one that would be registered in a+1 or later (``tmo_err_valid_o`` in a+2 or later) is
  cancelled. In cycles of a forwarded line whose beat 1 is on direct transfer's input in
  cycle t: lane register t+1, d = t+2, DATA beat 0 on the requester's link t+3, the line's
  forward done event t+3. A report with ``tmo_err_valid_o`` in t+2 or earlier wins; one
  that would be registered in t+2 or later (``tmo_err_valid_o`` in t+3 or later) is
  cancelled. A restarted snoop timer
  still times the entry's other answers (Inv-Acks); if one of them is missing the timer fires
  one period later, the missing Inv-Ack is counted as given (relayed), and the requester of a
  committed line gets no RSPH_ERR (``doc/units/tracker.rst``, Error completion); an ATOMIC's
  committed owner line (row AT3) then goes to the atomic unit once the collection is
  finished. A SNP report does not drop a memory line: an action with invalidations only still
  delivers its DATA from memory (the tracker sends no RSPH_ERR in its place,
  ``doc/units/tracker.rst``), or gives it to the atomic unit; the missing Inv-Acks are relayed
  as given.
- Cancellation in the report stage: a start, stop or restart event of the entry and kind (a
  high ``tmo_mem_arrived_i`` is a memory stop) in the cycle in which the report would be
  registered (the s2 cycle), or in an earlier cycle since the pick, cancels it (no report, no
  log). Once ``tmo_err_valid_o`` is high, the tracker carries out the error completion, and
  an answer of that entry and kind arriving in the same cycle or later is the late answer:
  dropped by the unit that receives it and reported as CCP_ILLEGAL
  (snoop answer without data) or MEM_RESP (the late R or B, by the tracker's late-completion
  event).
- An Inv-Ack (an answer without data) is counted by the snoop unit, whose stop event is
  registered one cycle after the answer: for an answer counted in cycle t a report that would
  be registered in t+1 or later is cancelled; a report registered in t (``tmo_err_valid_o`` in
  t+1) is not, and the answer of t stays counted (relayed, not reported) while the tracker
  still applies the error completion, answering the requester once, with RSPH_ERR. An answer in
  the cycle of ``tmo_err_valid_o`` or later is late. Each expected answer is counted exactly
  once, by the client's message or by the timeout, and each Inv-Ack is relayed once.
- The late R or B after a memory timeout: the tracker keeps the entry (its AXI ID) until the
  read or write done of the access; a done of an entry whose memory timeout was reported
  (``flt_late_mem_o`` of the tracker, a registered pulse per entry) is a MEM_RESP event with
  TRK = the entry and ADDR = its line, so a memory timeout is always followed by a MEM_RESP
  when the answer finally arrives (and HN_FLT_OVF is set when MEM_TMO is still logged).
- The tracker sends the stop event of a timed-out kind when it completes the error.
- Timing: the start and stop events and the per-entry records come from registers of the
  tracker and snoop unit; direct transfer's snoop restart is a compare of its registered
  entry with the registered report and a decode (about 8 gate levels), its read-arrived level
  an OR of N_MEM flops (at most 2 levels), in front of the stop and the s2 cancellation.
  The s1 pick and the s2 select each take about 15 gate levels after their inputs (a
  log-depth first-one or OR tree and one AND-OR level). Not yet timed in ASAP7.

Error injection (HN_ERRINJ)
---------------------------

A write sets SEL, PORT and KIND (a write of SEL 5 to 7 or 11 to 15, or of CCP_PAR with PORT >= N_CCP, is
refused with PSLVERR by the register block); HN_ERRINJ1 (way, word, link, entry) is read when
the injection is applied, so software writes it first. Each selection is one-shot: SEL returns
to NONE in the cycle after the injection is applied; a write in that cycle wins. A selection
that names a memory port (PORT >= N_MEM), I/O port (PORT >= N_IOP), way (WAY >= SF_WAYS) or
entry (ENTRY >= TRK_DEPTH with ENTRY_SEL) the build lacks, or a reserved code (KIND 3, WORD 3),
raises no level and is never applied: SEL reads back until software writes NONE. Every
injection changes what a unit's own detector sees, so the detector, its record and the
recovery behind it run as for a real fault:

- SF_SGL / SF_DBL: ``inj_sf_sgl_o`` / ``inj_sf_dbl_o`` high until ``inj_sf_done_i``. The snoop
  filter applies it to the next lookup it accepts (``doc/units/snoop_filter.rst``, Error
  injection): one (SF_SGL) or two (SF_DBL) data bits of way HN_ERRINJ1.WAY are flipped on that
  lookup's read, in the way's state word (WORD = SHARERS: its two lowest data bits, sharer bits
  0 and 1; WORD = STATE: the two low bits of its state field) or in its tag word (WORD = TAG).
  So SF_SGL raises SF_CORR and the lookup is served normally; SF_DBL raises SF_UNCORR and makes
  that way recoverable for that lookup (state word; ``doc/protocol.rst``, Directory errors: a
  held line is recalled from every MESI-class port) or tag-lost (tag word: DIR_TAG, the set
  fenced until software clears the way with HN_SF_CLR). The flip is in that one lookup's read
  only: a lookup of the same set one or two behind reads the stored row and is served from it,
  and no recovery follows (SF_UNCORR is still logged). ``inj_sf_done_i`` pulses in that lookup's L2 cycle
  and SEL reads NONE from the cycle after it. The reset value of HN_ERRINJ1 (way 0, WORD =
  SHARERS) selects the bits the earlier register map flipped.
- CCP_PAR, LINK = REQ: ``inj_ccp_par_o[PORT]`` high until ``inj_ccp_done_i[PORT]``. The
  ingress applies it to the next REQ message taken on that port (``doc/units/ingress.rst``,
  Safety): that request is handled as a REQ parity error (dropped, answered RSPH_ERR,
  CCP_PARITY with PORT), and ``inj_ccp_done_i[PORT]`` pulses in the cycle after its REQ
  handshake, so SEL reads NONE from the cycle after that. A request of an isolated port is
  fenced and does not take the injection.
- CCP_PAR, LINK = RSP, DAT or SNP: ``inj_link_o[PORT]`` high until the changed message's
  handshake. ``ehn_sm_inj`` inverts the parity bit of the next message the port offers on that
  link, while it is offered: the RSP parity (RSP: any message; SNP: an INV_ACK or SNP_ACK, a
  COMP_ACK passes unchanged) or the DAT control parity. The RSP intake finds the parity error
  and drops the message; the ingress keeps a DAT beat with bad control parity, marked poisoned
  (``doc/units/ingress.rst``, Parity and illegal messages); both raise CCP_PARITY with PORT.
  What then ends the transaction a dropped message belonged to: for a snoop answer the snoop
  timeout (SNP_TMO, Timeouts: a forwarded line is treated as lost, a missing Inv-Ack as
  given); a dropped COMP_ACK leaves its entry
  waiting (Known weaknesses). The done pulse is the handshake cycle.
- TMO: the pick of timer kind HN_ERRINJ.KIND (REQ, SNP or MEM) takes an armed entry (age 1 to
  9) as if its timeout had expired: the lowest armed one, or with HN_ERRINJ1.ENTRY_SEL = 1 only
  entry HN_ERRINJ1.ENTRY (the injection waits until that entry's timer of that kind runs).
  Applied in the cycle of that pick; the report that follows is the kind's own (REQ_TMO, or
  SNP_TMO / MEM_TMO with the tracker's error completion, Timeouts), with that entry's port,
  entry and address. With no such entry the injection stays armed.
- MEM_RESP: ``inj_mem_o[PORT]`` until the handshake of the next R beat of memory port PORT,
  whose RRESP ``ehn_sm_inj`` forces to SLVERR: the memory interface reports MEM_RESP (TRK = the
  RID's entry, ADDR its line) and converts the beat to poison, as for a real SLVERR.
- IOP_PROTO: ``inj_iop_o[PORT]`` until the handshake of the next AR of I/O port PORT, whose
  ARLOCK ``ehn_sm_inj`` forces to 1: the bridge takes it as an exclusive access (IOP_PROTO with
  the I/O port, ``doc/units/iobridge.rst``) and answers it as it answers one.
- DIR_STATE: ``inj_dir_o`` until the next snoop-filter hit in DIR_EM, DIR_O or DIR_F that
  reaches the DIR_STATE check of ``ehn_sm_src``; for that hit the check sees the owner's sharer
  bit clear, so it fires (DIR_STATE with the lookup's entry and line). The done pulse is that
  hit's cycle. The directory itself is not changed.

Driver self-tests (``sw/ehn_drv.c``, ``ehn_selftest_at``): each says what traffic it needs
and which class it raises, and none of them pulls ``fault_n`` low:

=============  ========================================  ===========  ======================
Self-test      Traffic it needs                          Source       Class logged
=============  ========================================  ===========  ======================
SF_SGL         any snoop-filter lookup (a request on     SF_CORR      CORR
               any port)
SF_DBL         any snoop-filter lookup                   SF_UNCORR    UNCORR (fatal bit
                                                                      cleared for the test)
CCP_PAR        on the chosen port: a request (REQ), a    CCP_PARITY   UNCORR
               response (RSP), a data beat (DAT) or a
               snoop answer (SNP)
TMO            an entry whose timer of the chosen kind   REQ_TMO,     UNCORR
               runs (a request in flight; a snoop or     SNP_TMO or
               memory access outstanding)                MEM_TMO
MEM_RESP       a read on the chosen memory port          MEM_RESP     UNCORR
IOP_PROTO      a read burst on the chosen I/O port       IOP_PROTO    UNCORR
DIR_STATE      a lookup that hits a line held in E, M,   DIR_STATE    UNCORR (fatal bit
               O or F                                                 cleared for the test)
=============  ========================================  ===========  ======================

The self-test's per-source fatal mask is HN_FLT_FATAL itself: for each one the driver saves
HN_FLT_FATAL and HN_FLT_EN, clears the source's HN_FLT_FATAL bit and sets its HN_FLT_EN bit,
clears the source's status, re-arms the log and HN_FLT_OVF, writes HN_ERRINJ1 and injects,
polls until the injection is applied, checks the status bit and the logged source and class,
clears the status bit it raised, re-arms the log and HN_FLT_OVF again and restores
HN_FLT_FATAL and HN_FLT_EN as they were (the fatal bit is restored only after the status bit is
clear, so ``fault_n`` stays high). A fault of the same source from real traffic during the test
is then logged with class UNCORR, not FATAL, and does not pull ``fault_n``; software that cannot
accept that window does not run the self-test in service. Automatic isolation does not act on
the test's fault either (its source is not fatal during the test). The recovery behind the
fault still runs (SF_DBL recalls or fences, a CCP_PAR message is dropped, a TMO of kind SNP or
MEM answers its requester RSPH_ERR where its answer needed what timed out, MEM_RESP poisons the line).

Port isolation (HN_ISO, HN_ISO_CLR)
-----------------------------------

Bit p set: coherent port p is isolated. Set by a software write of 1 to HN_ISO bit p (a write
of 0 changes nothing), or by the collector's automatic isolation (above). Released only by a
software write of 1 to HN_ISO_CLR bit p; the register block refuses that write with PSLVERR
(nothing changes) while the snoop filter's isolation sweep runs (HN_ISO_SWEEP.BUSY,
``st_sweep_busy_i`` of the register block), and an automatic isolation of the port in the
cycle of the release wins. So software can never undo a hardware isolation by writing HN_ISO,
whatever it read before. Bits p >= N_CCP read as zero and ignore writes. What isolation does
(``sm_iso_o``, a level, acted on from the cycle after the HN_ISO write or the automatic set):

- Ingress: every REQ taken on the port is answered RSPH_ERR at the queue head (its data, if
  any, discarded by txnid) and raises no fault event; requests taken before stay as they are.
- Snoop unit: no new snoop is queued for the port. An Inv to it counts as answered at once (and
  is relayed to a requester that counts Inv-Acks); every Inv-Ack an entry still expects from it
  counts as answered in the cycle after the isolation starts; its Inv-Acks are ignored (not
  counted, not reported). An entry that waits for a forward answer from it (new or already
  queued) raises ``tmo_snp_now_i``: its snoop timeout fires at once (SNP_TMO, PORT = the
  isolated port), so the line is treated as lost as for a silent owner (Timeouts). A relay to
  an isolated requester is part of the DATA or GRANT its client already has: it is sent as the
  port's other responses are while the client takes RSP (so a GetM whose DATA has left gets
  all its INV_ACKs), and dropped where they are once the port has stopped taking RSP (below,
  ``doc/units/snoop.rst``, Isolation). When the isolation answers the request RSPH_ERR
  instead, its relays are those of any request answered RSPH_ERR (Timeouts): the ones relayed
  before the decision come before the RSPH_ERR, later ones are dropped.
  Snoops already queued for the port stay queued and are still offered on its SNP link (the
  link's valid is never withdrawn).
- Tracker (``sm_iso`` input, ``doc/units/tracker.rst``, Isolation): the port's waiting entries
  completed with error, as that page says. Every request of the port outstanding when the
  isolation starts gets exactly one answer on its RSP or DAT link while the client takes them:
  a response still to send becomes RSPH_ERR; a request whose line comes from memory or an owner
  (its COMP_ACK still awaited) and whose DATA has not been offered on the port's DAT link gets
  a new RSPH_ERR in the first cycle of isolation (an ATOMIC included: its old-line return is
  discarded below), and an action that arrives later with DATA is answered RSPH_ERR instead;
  a request not yet looked up is answered RSPH_ERR at its (re-)lookup. The port's COMP_ACK
  waits end at the isolation, so its client's COMP_ACKs change nothing and raise no fault,
  also one that names an entry another port has taken since.
- Direct transfer: the port's lines are dropped where they wait (memory streams, the
  forwarded-data lane and its park, the atomic unit's old-line return), and its DAT slot
  discards at one beat per cycle a line not yet offered on the link, so no new DATA reaches
  the port once the isolation has reached direct transfer (the RSPH_ERR above is the answer),
  whether or not the line was committed (a line committed against timeouts, in the slot or
  the park, is discarded like any other). A line whose beat was already offered on the link
  completes there under the link's rules (the offered beat stays until taken, beat 1 follows
  beat 0), so the client never sees a beat withdrawn or a line cut; such a line's DATA is its
  request's one answer: direct transfer reports each line's first offer on the link to the
  tracker (``sent_o``, registered), which sends no RSPH_ERR for it (the tracker page's
  Isolation). An ATOMIC's line is not dropped (it reaches the atomic unit, which writes the
  result back); only its old-line return to the isolated port is discarded.
- Responses wait for the port only while its client takes them. An isolated port's responses
  wait for its response credits as any port's do, so a client that takes its RSP link gets
  every RSPH_ERR. A client has stopped taking RSP once its port has had fewer than two
  response credits or fewer than two relay credits and returned none of either for 256 cycles
  in a row (a returned credit ends that at once); while it is isolated and stopped, its
  entries are selectable for the response output whatever its credits, and a response selected
  is dropped instead of waiting, so a dead client holds its entries and the lines in them for
  at most that bound.
- The lines it owned, poisoned in memory, and the port taken out of every other way that names
  it (a sharer bit, a MESIF forwarder: the line stays with its other sharers, DIR_F becoming
  DIR_S, or the way is emptied; nothing is written to memory): the snoop filter's isolation
  sweep (``doc/units/snoop_filter.rst``), which reports its progress as ``sf_iso_busy_o``
  (HN_STATUS.SWEEP_BUSY, HN_ISO_SWEEP.BUSY) and ``sf_iso_left_o`` (HN_ISO_SWEEP.SETS_LEFT); its
  bound under load is that page's (at most one lookup slot in eight).
- Leaving isolation: software resets the client (its caches are empty after the reset and it
  holds no line), waits until HN_ISO_SWEEP.BUSY is 0 and HN_STATUS.IDLE is 1, then writes 1 to
  the port's HN_ISO_CLR bit (``ehn_isolate_leave``); the port's requests are admitted again
  from the cycle after the write. IDLE is the whole home's, which continuous traffic of the
  other ports never gives: with other ports busy, software writes HN_CTRL.EN 0 until IDLE reads
  1, releases the port, and writes EN 1. After the sweep no way names the port, so the reset client's
  requests meet the directory as a non-holder's. A write refused because a new sweep started
  in between is retried after the sweep. A snoop left queued for the port from before the
  isolation is still offered on its SNP link; the reset client answers it without data (an
  answer the home then ignores or reports CCP_ILLEGAL, Known weaknesses).

Latency
-------

- A fault event at ``flt_valid_i`` in cycle t: HN_FLT_STATUS, HN_FLT_LOG0-2, HN_FLT_OVF and an
  automatic HN_ISO bit in t+1; ``irq_fault_o`` and ``fault_n_o`` in t+2. A unit's event passes
  the record stage ``ehn_sm_src`` first: a unit's event register in cycle t is logged in t+2,
  ``irq_fault_o`` / ``fault_n_o`` in t+3.
- A timer due in cycle t: report and ``tmo_err_valid_o`` in t+2, status and log t+3, outputs
  t+4 (see Timeouts for the waiting case).
- A register write (pulse from the register block in its decode cycle d): the register changes
  in d+1, before the access's PREADY.

Ordering and Stalls
-------------------

- The collector never stalls: it takes every event in the cycle it arrives.
- The timeout report has no ready: the tracker takes one ``tmo_err`` per cycle.
- Error-injection outputs are levels; the receiving unit applies an injection at its own next
  lookup or message.

Storage
-------

Per configuration: 3 x 4 x TRK_DEPTH age bits (1536 in soc-cluster, 192 in edge-pair), three
30-bit time-base counters and steps, three TRK_DEPTH-bit pick registers and their 3-bit age
order, the report register, the log (about 85 bits), status, 12 x 8 count bits, 12 lost bits,
overflow, HN_ERRINJ and HN_ISO.

Known weaknesses
----------------

- MEM_RESP has one class: a BRESP error that the memory interface's retry then recovers is
  logged as UNCORR like a lost write.
- A memory timeout of a write: its late B is reported MEM_RESP with the entry's line like a
  late R; a B that never comes keeps the entry (its AXI ID) until reset.
- A snoop timeout or isolation completes an entry while its snoop may still wait in the silent
  port's queue or with the client; its late answer names the entry's index (the hid has no
  generation tag). The snoop unit counts such snoops per entry and port (up to two, then
  saturated) and, as a port answers in order, counts the port's next answers naming the entry
  off against them (dropped and reported CCP_ILLEGAL, by the snoop unit or, for a forwarded
  line, by direct transfer), so a late answer is never taken for a later transaction
  (``doc/units/snoop.rst``, Unanswered snoops). A client that never answers a snoop at all
  (against the ordering rules) leaves its count behind: that many of its later answers for
  the entry are taken as the late ones, and from a saturated count none is counted, so later
  transactions of the entry that snoop the port time out (SNP_TMO naming the port) until the
  port is isolated with an empty snoop queue, which clears its counts. A port that has timed
  out should be isolated (HN_CTRL.ISO_AUTO with SNP_TMO in HN_FLT_FATAL) and reset before it
  is trusted again.
- Counting granularity: a port with two events of one source in one cycle (errors on two of
  its links, or two kinds of illegal message) counts once; two or more late memory completions
  in one cycle count two. LOST is set in both cases, so the loss is flagged, not hidden.
- CCP_PAR on the RSP link can drop a COMP_ACK: its entry then waits until reset (the request
  timer reports REQ_TMO but does not end it); LINK = SNP stays within the recovered cases.
- A TMO self-test of kind MEM leaves a MEM_RESP fault behind: the late R of the timed-out
  read arrives after the test and is reported MEM_RESP (Timeouts), whose status bit the
  self-test does not clear (seen in the development check below); with MEM_RESP fatal that
  would pull ``fault_n``. A TMO of kind SNP or MEM, MEM_RESP and SF_DBL also end a real
  request with RSPH_ERR or poisoned data.
- DIR_STATE's injection and the new owner check act on hits in DIR_EM, DIR_O and DIR_F only;
  the busy states keep the owner-range check, which cannot fire at N_CCP = 16.
- The link injections invert the parity bit only, never a field: a link error whose corrupt
  bit is an opcode, ID or beat field is not injected.
- Only one record is kept (no fault queue): the records of events that are not logged are
  gone; what remains of them is their source's count, LOST bit and status bit.

Verification
------------

Run on the revision with the injection at every detector (HN_ERRINJ.KIND, HN_ERRINJ1,
``ehn_sm_inj``, the TMO kinds and entry, MEM_RESP, IOP_PROTO, DIR_STATE) and the DIR_STATE
check against the sharer vector:

- ``make lint-edge-pair`` (Verilator ``-Wall`` and slang), ``make elab-edge-pair``,
  ``lint-format``, ``lint-sw``, ``lint-regs`` and the pure-Python self-tests passed on the RTL
  as committed; soc-cluster was not linted, elaborated or simulated.
- Edge-pair top-level tests, before the SEL values of MEM_RESP, IOP_PROTO and DIR_STATE moved
  to 8 to 10: reg_core_reset, reg_apb_reset, reg_map, reg_access, reg_driver,
  reg_driver_selftest, fault_sf_corr, fault_sf_uncorr, fault_req_tmo, fault_inj_ccp_par,
  fault_dir_state, dir_error_mesi, share_mesif, share_moesi, random_mix and
  safety_log_clear_race passed. The whole edge-pair suite (``dv/run.py --config edge-pair
  --unit``) on the revision with SEL 8 to 10: the 103 top-level tests ran, 99 passed and the
  other four failed as their known-issue lines say; the pure-Python tests passed; of the unit
  benches 64 tests passed and three bench builds (unit_iob_soc, unit_tracker_128, unit_sf_2)
  failed in the C++ compiler on invalid precompiled headers left by an earlier, interrupted
  run in the same build folder, so their tests did not run (a failed run, not re-run here).
- A development check (not committed: the tests of the new injections are written by others
  from this page), edge-pair, reads on port 0, the driver's ``ehn_selftest_at`` for SF_SGL
  (way 1 state bits, way 2 tag word, way 3 sharer bits), TMO of kinds REQ and MEM, MEM_RESP,
  DIR_STATE and SF_DBL (way 1 state bits): every call returned EHN_OK (applied, its source's
  status bit set, the logged source and class as in the table above). Not run: CCP_PAR on the
  RSP, DAT and snoop-answer links, TMO of kind SNP, a chosen entry (ENTRY_SEL), IOP_PROTO, a
  selection the build lacks, and any injection in soc-cluster.

Run on the revision with the per-source counts and lost flags, per-port automatic isolation,
HN_ISO set and release, the time base of step HN_TMO/8 and the report order by pick age (tests
written by others from the earlier text of this page, except where said):

- ``make lint`` parts (Verilator ``-Wall`` and slang in both configurations, Verible format,
  the C check, the register description check) and ``make elab-edge-pair elab-soc-cluster``
  passed on the RTL as committed.
- Edge-pair top-level tests, fixed seeds, every bound checker (``ehn_sm_tmo_chk`` included):
  pass: fault_ccp_parity, fault_ccp_illegal, fault_inj_ccp_par, fault_req_tmo,
  fault_snp_tmo, fault_mem_tmo, fault_mem_resp, fault_sf_corr, fault_sf_uncorr (60
  injections each, detected 1.0, contained 1.0, hangs 0), safety_snp_tmo_example,
  safety_tmo_race, safety_mem_tmo_race, ingress_errors, reset_traffic, read_miss, random_mix,
  reg_map, reg_access, reg_apb_reset, reg_bringup, reg_mode_lock, reg_driver,
  reg_driver_selftest.
- Fail, both written for the earlier HN_ISO (a write of 0 released a port): safety_isolation
  (everything up to the release passes; its write of 0 to HN_ISO leaves the port isolated and
  the port's later reads get RSPH_ERR) and fault_iso_auto (listed before for its SNP_TMO
  check; the port it isolates is not released by its write of 0 either: fault_detected_frac
  0.1 and fault_contained_frac 0.0 of 60 injections, hangs 0). A copy of
  safety_isolation whose only change is that its release writes 1 to HN_ISO_CLR instead was
  run (not part of the revision) and passed (seed 4202).
- A development check (Icarus, not committed) of ``ehn_sm_flt`` alone: a fatal CCP_PARITY
  naming ports 2 and 5 in one cycle with ISO_AUTO set both ports' isolation requests, status,
  count 2, LOST and OVF with the log holding it (class FATAL); an event while the log is full
  set its source's LOST and count; a status clear and an event in one cycle left the count at
  that cycle's events; a count stopped at 255; after clearing LOST, OVF and the log a single
  event was logged with nothing lost. All passed.
- Fault campaign figures of those runs: fault_iso_auto detected 0.1 and contained 0.0 of 60
  (the release above), every other kind run 1.0 and 1.0, no hang.
- Not run: the top-level tests of the collector's new cases (two sources or two ports in one
  cycle, counts, LOST, a fault while software clears the log, HN_ISO written while hardware
  isolates), the
  new timer bound and report order, CCP_TMO and DIR_TAG (no unit raises them yet): their
  tests are written by others from this page. Soc-cluster simulations; ASAP7 timing of the
  record stage's popcounts, the collector's counts and the crossing.


Earlier revisions (its tests are written by others from this page):

- ``make lint-soc-cluster lint-edge-pair lint-format lint-sw lint-tables``, the register
  description check (``gen_regmap.py --check``) and ``make elab-edge-pair elab-soc-cluster``
  passed on the RTL as committed, and so did the edge-pair top-level tests reg_access,
  reg_bringup, read_miss and random_mix (the safety manager is built in, its timers idle).
- A development check (Verilator, not committed) of ``ehn_sm`` at 4 ports and 16 entries: a
  snoop timeout with HN_TMO_SNP = 4096 reported 5101 cycles after the start event (inside the
  4098 to 5121 bound) with kind SNP, entry and the silent target's port, logged as
  {UNCORR, SNP_TMO, port 3, trk 9, address} with ``irq_fault`` high and ``fault_n`` high; two
  sources in one cycle (lowest logged, overflow); overflow while the log is full; CLR_LOG and
  OVF clear; automatic isolation by a fatal CCP_PARITY with a valid port and none for
  non-fatal sources; ``fault_n`` low for a fatal class; the TMO injection (SEL back to NONE,
  REQ_TMO status); a stop in the due cycle cancels the report. One run, all checks passed;
  not committed (the unit's tests are written by others from this page).
- Bound checker ``dv/assertions/safety/ehn_sm_tmo_chk.sv`` on every ``ehn_sm_tmo``: each
  kind's pick register one-hot or zero and equal in OR to its valid bit, the s2 take one-hot or
  zero and only of a kind that holds a pick. It stayed quiet in the development check above
  and in those four edge-pair top-level tests. In the development check, snoop
  and memory timers due in the same cycle were reported SNP first and MEM in the next cycle;
  a planted fault applied to a copy of ``ehn_sm_tmo.v`` (a deliberate test bug: the MEM take
  no longer yields to SNP) stopped that run on the checker's ``take_onehot`` property.
- Not run (the development check above): the request and memory timers' bounds (the memory
  timer fired once, at a short HN_TMO_MEM), many due timers at once, a start in a tick cycle,
  PA_W 32 and 52.

Run on an earlier revision, edge-pair, ``dv/run.py --config edge-pair``, with every bound checker,
tests written from this page, on a tree with the tracker's, direct transfer's and the snoop
filter's parts of that revision merged:

- Pass: safety_snp_tmo_example (the requirements' example: a dead snoop target reads back
  HN_FLT_LOG0-2 = {UNCORR, SNP_TMO, port, trk, addr}, the requester gets RSPH_ERR and the
  owner's line is written poisoned), fault_ccp_parity, fault_inj_ccp_par, reg_driver_selftest,
  stalled_client (stalled_client_rate_ratio 0.979), and read_miss, random_mix, share_mesi,
  race_putm_fwd_getm, fwd_gets_latency_idle (7 cycles). Before direct transfer was merged also:
  fault_ccp_illegal, fault_sf_corr, fault_mem_resp, fault_req_tmo, ingress_errors, reg_driver,
  write_back, share_moesi, race_evict_mesi, deep_outstanding, many_lines_mesi, many_lines_moesi.
- Fail: fault_snp_tmo (a PutV of the release-consistency port whose owner is silent gets two
  or four RSPH_ERR, and the port's store then finds the line I; cause not traced);
  safety_tmo_race (when the owner's forwarded line arrives just before the report, the
  requester gets the DATA and then an RSPH_ERR: the tracker's error completion and direct
  transfer's delivery do not decide as one in that window); fault_mem_tmo (the late R after a
  memory timeout is dropped by direct transfer but not reported as MEM_RESP: no unit raises
  it); safety_isolation (an isolated port's outstanding reads get neither DATA nor RSPH_ERR,
  and the lines it owned are not poisoned: not built); fault_sf_uncorr (the test expects
  RSPH_ERR after SF_DBL; Error injection above says the lookup is served normally).
- Not run: soc-cluster, the fault campaign's remaining kinds (fault_iop_proto, dir_state),
  sby proofs, ASAP7 timing of the new logic (record stage, time-base restart compare).

Run on the revision with the timeout-versus-delivery decision, the late-completion report,
the isolation answers and the DIR_STATE owner check: ``make lint-edge-pair lint-soc-cluster
elab-edge-pair elab-soc-cluster lint-format lint-sw`` passed; top-level tests (edge-pair,
``dv/run.py --config edge-pair``, fixed seeds, every bound checker):

- Pass: safety_isolation, fault_mem_tmo (60 injections; the late R now reports MEM_RESP and
  sets HN_FLT_OVF), fault_ccp_illegal, fault_ccp_parity, fault_inj_ccp_par, fault_mem_resp,
  fault_req_tmo, fault_sf_corr, fault_sf_uncorr, fault_snp_tmo (60 injections each, detected
  1.0, contained 1.0, hangs 0), safety_snp_tmo_example, reg_access, reg_apb_reset,
  reg_bringup, reg_driver, reg_driver_selftest, reg_map, reg_mode_lock, ingress_errors,
  stalled_client (stalled_client_rate_ratio 0.99), read_miss, random_mix.
- Fail: safety_tmo_race as written for the superseded text of Timeouts, on its sweep check
  only (no trial's forward done fell in the report's cycle: with the decision in the line's
  first cycle of offer a report can no longer meet that cycle); no trial had two answers or
  none. A revision of that test written from the decision rule above was run from a copy
  (not part of this revision) and passed, with one trial's report in the decision cycle.
- Not run: soc-cluster simulations, the fault campaign's IOP_PROTO and DIR_STATE kinds,
  ASAP7 timing of the new paths (direct transfer's restart into the report stage, the
  record stage's late-completion and DIR_STATE logic).
- Reset exceptions of ``syn/constraints.sdc``: the register block synthesized alone (EHN_TOP
  = ehn_regs at edge-pair parameters, ``syn/run_synth.sh``) and a scratch OpenSTA run on its
  netlist at the slow corner with the SDC and without the pre-placement cut of asynchronous
  pins: into ``u_xing_rst``'s clear pins only the core reset's paths remain timed (recovery
  +1015.8 ps, removal +311.3 ps, ideal clocks, no wires); the APB reset's path has no timed
  path. The same run with reset exception 3 left out showed that path checked against clk
  (recovery -1049.7 ps, violated). The ehn_top exceptions 1 and 2 were not run: ehn_top was
  not synthesized on this revision.
