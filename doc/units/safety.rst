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
``ehn_sm_flt``      Fault collector: HN_FLT_STATUS, first-error log, overflow, ``irq_fault``,
                    ``fault_n``, automatic isolation requests.
``ehn_sm_tmo``      Timeout unit: three time bases, per-entry age bits, the registered pick and
                    the timeout report.
``ehn_sm_ctl``      HN_ERRINJ one-shot control and HN_ISO.
``ehn_sm_src``      Record stage in ``ehn_top``: the units' fault events reduced to one record
                    per source (port, entry, line), registered.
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

Every fault event names one source (the bit positions of HN_FLT_EN, HN_FLT_STATUS and
HN_FLT_FATAL). Each source has a base class; a source whose HN_FLT_FATAL bit is set is of class
FATAL instead (HN_FLT_FATAL can raise every source, SF_CORR included, for a safety concept that
treats any directory error as fatal). Reset value of HN_FLT_FATAL: SF_UNCORR and DIR_STATE.

==  ===========  ======  ==================================  ======  =====  =======
#   Source       Base    Raised by                           PORT    TRK    ADDR
==  ===========  ======  ==================================  ======  =====  =======
0   CCP_PARITY   UNCORR  REQ, DAT or RSP parity error at      yes     --     --
                         the ingress (message dropped)
1   CCP_ILLEGAL  UNCORR  illegal opcode or ID, a COMP_ACK     yes     some   some
                         from the wrong port, a message
                         illegal for the line's state, a
                         late answer after a timeout
2   SF_CORR      CORR    snoop-filter single-bit error,       --      --     --
                         corrected
3   SF_UNCORR    UNCORR  snoop-filter double-bit error        yes     yes    yes
4   REQ_TMO      UNCORR  request timeout (below)              yes     yes    yes
5   SNP_TMO      UNCORR  snoop timeout (below)                yes     yes    yes
6   MEM_TMO      UNCORR  memory timeout (below)               yes     yes    yes
7   MEM_RESP     UNCORR  SLVERR or DECERR on R or B, a        --      yes    yes
                         stray RID or BID, the late R or B
                         after a memory timeout
8   IOP_PROTO    UNCORR  I/O-port request the bridge cannot   yes     --     --
                         serve
9   DIR_STATE    UNCORR  a directory way whose fields         --      yes    yes
                         contradict its state (below)
==  ===========  ======  ==================================  ======  =====  =======

PORT, TRK and ADDR say which log fields the source supplies; a field a source does not supply
is logged as zero. PORT is the requester (SRC_W = 5 bits: bit 4 clear for coherent port [3:0],
set for I/O port [2:0]); for SNP_TMO it is the silent snoop target, for SF_UNCORR the
requester of the lookup. ADDR is the line address (bits [5:0] zero).

The records are built by ``ehn_sm_src`` (in ``ehn_top``, between the units and ``ehn_sm``),
one register stage after the units' events; of several events of one source in one cycle the
first of the order below is logged and the others only keep the status bit set (no HN_FLT_OVF
for them, see Fault collector):

- CCP_PARITY: the ingress's REQ and DAT and the RSP intake's per-port parity events; PORT = the
  lowest port with an event in that cycle.
- CCP_ILLEGAL, in this order: the protocol engine's illegal row (PORT = the requester, TRK,
  ADDR); the snoop unit's unexpected or late answer (PORT = the answering port, TRK = the entry
  the answer named, ADDR zero); then, lowest port first, the ingress's illegal REQ or DAT, the
  RSP intake's illegal answer, a COMP_ACK naming another port's entry (tracker) and a stray
  forwarded line (direct transfer), PORT only.
- SF_CORR and SF_UNCORR: the snoop filter's event, with the lookup's requester, entry and line
  when it comes with a lookup result; zero fields for a background-scrub report. The protocol
  engine's ``act_uncorr`` is the same lookup one cycle later and is not counted again.
- MEM_RESP: the memory interface's per-port events, lowest memory port first, an R event before
  a B event: an R beat with SLVERR or DECERR gives TRK = its RID (the tracker entry) and ADDR =
  that entry's line (``ent_line_i`` of ``ehn_sm_src``, the tracker's entry records); a stray RID
  gives zero fields; a B event gives ADDR = the write's line (zero for a stray BID) and TRK zero
  (the AWID is a write-back buffer index, not an entry). Last, the tracker's late-completion
  event (``trk_late_mem_i`` [TRK_DEPTH] of ``ehn_sm_src``: a read or write done of an entry
  whose memory timeout was reported): the lowest such entry, TRK = the entry, ADDR = its line.
- IOP_PROTO: ``iop_proto_i`` [N_IOP] of ``ehn_sm_src``, the I/O bridge's per-port fault events
  (a burst the bridge cannot serve, an exclusive access); PORT = the lowest I/O port with an
  event, {1, port} (SRC_IO_B set); the bridge gives no address with its event, so ADDR is zero.
- DIR_STATE: the snoop filter's registered lookup result (``dir_*_i`` of ``ehn_sm_src``): a hit
  without an uncorrectable error whose state has an owner (DIR_EM, DIR_O, DIR_F, DIR_BE and
  code 7) and whose owner field names no coherent port (owner >= N_CCP; with N_CCP = 16 every
  value names one, and the source cannot fire). Every code is a state of some mode
  (``doc/protocol.rst``, Directory states) and a flipped bit of a way is caught by its code word
  first (SF_CORR, SF_UNCORR), so the owner field is what a way that decodes can still get
  wrong. TRK = the lookup's entry, ADDR = its line. A state the mode has none of (DIR_O
  outside MOESI, DIR_F outside MESIF) is not checked (Known weaknesses).
- REQ_TMO, SNP_TMO, MEM_TMO: the timeout unit, with all fields.
- ``FLT_PORT_OK`` (parameter of ``ehn_sm``): the sources whose records carry a valid port. In
  ``ehn_top``: CCP_PARITY and CCP_ILLEGAL (the timeout sources always do).

Ports
-----

``ehn_sm``

===========================  ======  =============================================================
Signal                       Dir     Meaning
===========================  ======  =============================================================
``clk``, ``rst_n``           in      core clock and reset
**Fault events**
``flt_valid_i``              in      [10] one pulse per source and cycle (registered in the unit
                                     that raises it)
``flt_port_i``               in      [10 x SRC_W] port of each source's event
``flt_trk_i``                in      [10 x TRK_W] tracker entry of each source's event
``flt_line_i``               in      [10 x LINE_W] line address of each source's event
**Configuration** (from the register block)
``cfg_flt_en_i``             in      HN_FLT_EN
``cfg_flt_fatal_i``          in      HN_FLT_FATAL
``cfg_iso_auto_i``           in      HN_CTRL.ISO_AUTO
``cfg_tmo_req_i`` .. mem     in      HN_TMO_REQ, HN_TMO_SNP, HN_TMO_MEM (32 bits each)
**Register writes** (from the register block; one-cycle pulses, values already byte-masked)
``rg_status_clr_i``          in      [10] HN_FLT_STATUS bits to clear (write of 1)
``rg_ovf_clr_i``             in      HN_FLT_OVF.OVF written with 1
``rg_log_clr_i``             in      HN_FLT_OVF.CLR_LOG written with 1
``rg_errinj_wr_i``           in      HN_ERRINJ written; new SEL and PORT in ``rg_errinj_sel_i``
                                     (4) and ``rg_errinj_port_i`` (4)
``rg_iso_wr_i``              in      HN_ISO written; new value in ``rg_iso_data_i`` [N_CCP]
**Register views** (to the register block's read mux)
``sm_status_o``              out     [10] HN_FLT_STATUS
``sm_log0_o`` .. ``log2_o``  out     HN_FLT_LOG0, HN_FLT_LOG1, HN_FLT_LOG2 (32 bits each, as read)
``sm_ovf_o``                 out     HN_FLT_OVF.OVF
``sm_errinj_sel_o``,         out     HN_ERRINJ.SEL and PORT
``sm_errinj_port_o``
``sm_iso_o``                 out     [N_CCP] HN_ISO.PORTS, also the isolation output to the
                                     ingress and snoop unit (not connected this round)
**Fault outputs**
``irq_fault_o``              out     high while any HN_FLT_STATUS bit is set (registered)
``fault_n_o``                out     low while a bit set in both HN_FLT_STATUS and HN_FLT_FATAL is
                                     set (registered, high out of reset)
**Timeout events** (from the tracker and snoop unit; not connected this round)
``tmo_req_start_i``,         in      [TRK_DEPTH] per entry: the entry is allocated / freed
``tmo_req_stop_i``
``tmo_snp_start_i``,         in      [TRK_DEPTH] per entry: its snoops are issued / its last
``tmo_snp_stop_i``                   snoop answer is counted
``tmo_mem_start_i``,         in      [TRK_DEPTH] per entry: its AR or AW is issued / its last R
``tmo_mem_stop_i``                   beat or B is received
``ent_src_i``                in      [TRK_DEPTH x SRC_W] per entry: the requester
``ent_line_i``               in      [TRK_DEPTH x LINE_W] per entry: the line address
``ent_snp_port_i``           in      [TRK_DEPTH x SRC_W] per entry: the lowest coherent port
                                     whose snoop answer the entry still waits for
``tmo_snp_now_i``            in      [TRK_DEPTH] level per entry: its armed snoop timer is due at
                                     once (the entry waits for a port that cannot answer)
``tmo_snp_rearm_i``,         in      [TRK_DEPTH] event per entry: direct transfer committed a
``tmo_mem_rearm_i``                  line of the entry; its running snoop / memory timer restarts
                                     (Timeouts, the decision between a timeout and a line)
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
``inj_ccp_par_o``            out     [N_CCP] one-hot: a parity error on the next message
                                     received on that port
``inj_ccp_done_i``           in      [N_CCP] pulse: the ingress applied it on that port
===========================  ======  =============================================================

Connected in ``ehn_top``: the restarts from direct transfer; the snoop timer's events,
``ent_snp_port_i`` and ``tmo_snp_now_i`` from the snoop unit (``doc/units/snoop.rst``, Safety); ``inj_ccp_par_o`` / ``inj_ccp_done_i``
to and from the ingress (``doc/units/ingress.rst``); ``sm_iso_o`` to the ingress and the snoop
unit and the tracker; the request and memory timers' events and ``ent_src_i`` /
``ent_line_i`` from the tracker (``doc/units/tracker.rst``), which also takes ``tmo_err_*``
and carries out the error completion; ``ent_line_i`` also gives the record stage the line of
an R error (MEM_RESP). ``inj_sf_sgl_o`` / ``inj_sf_dbl_o`` / ``inj_sf_done_i`` are connected to the snoop
filter.

Fault collector
---------------

In each cycle ``fc_hit`` = ``flt_valid_i`` AND HN_FLT_EN.

- HN_FLT_STATUS: bit k is set in the cycle after ``fc_hit[k]``; a write of 1 clears it; when a
  set and a clear meet in one cycle the set wins.
- First-error log: when HN_FLT_LOG0.VALID is clear (or cleared by CLR_LOG in this cycle) and
  ``fc_hit`` is not zero, the lowest-numbered source of ``fc_hit`` is logged: CLASS (FATAL if
  its HN_FLT_FATAL bit is set, otherwise its base class), SRC, PORT, TRK, ADDR, VALID = 1. The
  log does not change again until software writes HN_FLT_OVF.CLR_LOG = 1.
- Overflow: HN_FLT_OVF.OVF is set by a cycle in which ``fc_hit`` is not zero while the log
  already holds a fault, or in which more than one source hits while it does not (the others
  are not logged); a write of 1 clears it, set wins.
- ``irq_fault_o`` = OR of HN_FLT_STATUS, ``fault_n_o`` = NOR of HN_FLT_STATUS AND
  HN_FLT_FATAL, both registered from the status register.
- Automatic isolation: with HN_CTRL.ISO_AUTO = 1, a hit of CCP_PARITY, CCP_ILLEGAL or SNP_TMO
  (the sources whose port names the faulty client; the others name the requester of a request
  that failed elsewhere) whose HN_FLT_FATAL bit is set and whose PORT is a coherent port p
  (bit 4 clear) sets HN_ISO bit p in the next cycle, provided that source's records carry a
  valid port (``FLT_PORT_OK``), so that a zero field never isolates port 0.

A single source may carry one event per cycle; a unit that can raise several in one cycle (for
example the per-port vectors of the ingress) is reduced to one record (lowest port) before the
collector, and the HN_FLT_OVF bit is not set for those merged events.

Timeouts
--------

Each tracker entry has three timers: request (``tmo_req_start_i`` to ``tmo_req_stop_i``), snoop
and memory. A timer counts in steps of a time base shared by all entries, one per kind:

- Time base of kind k: step P_k = ceil(HN_TMO_k / 4) cycles (a shift and an add, no divide), a
  down-counter that ticks once every P_k cycles. HN_TMO_k = 0 stops the time base: no timer of
  that kind advances or fires. A change of HN_TMO_k (seen in core cycle w) restarts the time
  base: the step register takes the new P_k at the end of w, the count restarts from it at the
  end of w+1, and the next tick comes in w+1+P_k; so for a timer started after w the detection
  bound below holds with the new value. Timers already running keep their age and count the
  remaining ticks at the new step (their bound is then between the two values' bounds).
- Per entry and kind, 3 age bits: 0 idle; a start event sets 1; every tick advances 1 to 6; at
  6 the timer is due; a due timer that is picked goes to 7 (fired) and stays there until its
  stop event. A stop event sets 0 in every state; a start in the same cycle as a stop wins.
  A restart (snoop and memory kinds, from direct transfer) sets 1 in states 1 to 7 and keeps
  0; a stop in the same cycle wins over it.
- Detection bound: a timer is due (age 6 in its register) in the cycle after its fifth tick.
  Counted from the cycle of the start event, that is between HN_TMO_k + 2 and
  HN_TMO_k + P_k + 4 cycles (the first tick comes 1 to P_k cycles after the start, then four
  steps of P_k, one cycle for the register, and HN_TMO_k <= 4 P_k <= HN_TMO_k + 3). For the
  requirements' HN_TMO_SNP = 4096: P = 1024, due 4098 to 5121 cycles after the snoops were
  issued. A start in a cycle with a tick does not count that tick.
- Due at once: while ``tmo_snp_now_i[k]`` is high, an armed snoop timer of entry k (age 1 to 5)
  goes to 6 (due) in the next cycle, whatever HN_TMO_SNP holds (0 included). The snoop unit
  raises it for an entry that waits for a forward answer from an isolated port (Port
  isolation), so that the entry gets the snoop timeout's error completion without waiting.
- Report latency: a due timer is picked into the kind's one-hot register in the next cycle
  (``_s1``), and the report is registered one cycle later (``_s2``: ``tmo_err_*`` to the
  tracker and the collector's REQ_TMO / SNP_TMO / MEM_TMO event); HN_FLT_STATUS and the log
  follow one cycle later and ``irq_fault_o`` / ``fault_n_o`` one more. Due timer in cycle t:
  report in t+2, status and log in t+3, ``irq_fault_o`` and ``fault_n_o`` in t+4, when no other
  timer is waiting (each kind picks one entry per cycle, the report stage takes one kind per
  cycle in the order SNP, MEM, REQ, so in the worst case every entry of every kind is due at
  once and the last is reported 3 x TRK_DEPTH cycles late).
- The pick: ``ehn_first_one`` over the kind's due vector (a log-depth prefix OR) feeds only the
  one-hot register; the report stage selects the entry's record by AND-OR with that register.
  No priority chain over the entries feeds other logic in the same cycle.

What a timeout does:

- Request timeout (REQ_TMO): reported only (the entry never completed); the entry's snoop and
  memory timers act on it. Not sent to the tracker.
- Snoop timeout (SNP_TMO, PORT = the silent target): ``tmo_err`` with kind SNP. The tracker and
  snoop unit complete the entry as if the silent target had answered without data (Inv-Ack
  relayed for a missing Inv-Ack; a missing forward answer completed by direct transfer with a
  poisoned write of the line, whose forward done ends the entry's snoop wait,
  ``doc/units/snoop.rst`` Safety); the line is treated as
  lost: the requester is answered with RSPH_ERR, and when the silent target was the line's owner
  the line is written to memory poisoned.
- Memory timeout (MEM_TMO, PORT = the requester): ``tmo_err`` with kind MEM. The requester is
  answered with RSPH_ERR. The AXI ID is the tracker entry, so the entry may not take a new
  memory access before the late R (last beat) or B has arrived and been dropped; the tracker
  keeps it until then.
- Timer events: the snoop timer starts when the snoop unit issues the entry's snoops and stops
  when it has counted the last answer (one cycle after that answer's event); the memory timer
  starts at the entry's AR or write intake and stops at the tracker's registered read or write
  done. Direct transfer adds one start event of each kind (the commit, below).
- Decision between a timeout and a line (the requirements' corner case "a timeout firing in
  the same cycle as the late response arrives"): direct transfer decides every line it would
  deliver (a memory line or a forwarded line, to a coherent port, an I/O port or the atomic
  unit) in the line's first cycle of offer, cycle c (the decided-line register of the
  forwarded-data lane, the offer stage of a memory stream; ``doc/units/direct_transfer.rst``):

  - a report of the line's entry on ``tmo_err_valid_o`` in c, or in an earlier cycle, wins:
    the line is not offered in c and is dropped (a report before c drops it at an earlier
    stage or in the routing table; a memory line only for a MEM report, a forwarded line for
    a SNP report), the tracker answers the requester RSPH_ERR, and the line
    is the late answer: a forwarded line is reported CCP_ILLEGAL by the snoop unit (its answer
    event names an entry whose wait the timeout ended) and, when dirty, written to memory
    poisoned (its data is not used); a memory line is reported MEM_RESP (below);
  - otherwise the line commits in c: direct transfer raises the entry's snoop timer restart
    (a forwarded line) or memory timer restart (a memory line) in c
    (``tmo_snp_rearm_o`` / ``tmo_mem_rearm_o`` of ``ehn_dtx`` to ``tmo_snp_rearm_i`` /
    ``tmo_mem_rearm_i``, combinational from its registers). A restart sets a running timer
    (age 1 to 7) back to 1 and leaves an idle one idle; like a start or stop in the cycle of
    the report stage it cancels the pick (below), so no report of that kind for the entry is
    registered in c or later; the unit that counts the answer (snoop unit) or the read done
    (tracker) stops the timer one or more cycles later. The requester gets the DATA and no
    error.

  So each entry has exactly one outcome, DATA or RSPH_ERR, never both and never neither; the
  line is delivered at most once. In cycles of a forwarded line whose beat 1 is on direct
  transfer's input in cycle t (``doc/units/direct_transfer.rst``, Latency): lane register
  t+1, c = t+2, DATA beat 0 on the requester's link t+3, the line's forward done event t+3.
  A report with ``tmo_err_valid_o`` in t+2 or earlier wins; one that would be registered in
  t+2 or later (``tmo_err_valid_o`` in t+3 or later) is cancelled. A restarted snoop timer
  still times the entry's other answers (Inv-Acks); if one of them is missing the timer fires
  one period later and the requester, which has its DATA, then gets RSPH_ERR (a second fault,
  see Known weaknesses). A SNP report does not drop a memory line: an action with
  invalidations only still delivers its DATA from memory (the tracker sends no RSPH_ERR in its
  place, ``doc/units/tracker.rst``); the missing Inv-Acks are relayed as given.
- Cancellation in the report stage: a start, stop or restart event of the entry and kind in
  the cycle in which the report would be registered (the s2 cycle), or in an earlier cycle
  since the pick, cancels it (no report, no log). Once ``tmo_err_valid_o`` is high, the tracker carries
  out the error completion, and an answer of that entry and kind arriving in the same cycle or
  later is the late answer: dropped by the unit that receives it and reported as CCP_ILLEGAL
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
  tracker and snoop unit; direct transfer's restart (commit) is a compare of its registered entry with
  the registered report and a decode (about 8 gate levels) in front of the s2 cancellation.
  The s1 pick and the s2 select each take about 15 gate levels after their inputs (a
  log-depth first-one or OR tree and one AND-OR level). Not yet timed in ASAP7.

Error injection (HN_ERRINJ)
---------------------------

A write sets SEL and PORT (a write of SEL 5 to 15, or of CCP_PAR with PORT >= N_CCP, is refused
with PSLVERR by the register block). Each selection is one-shot: SEL returns to NONE in the
cycle after the injection is applied; a write in that cycle wins.

- SF_SGL / SF_DBL: ``inj_sf_sgl_o`` / ``inj_sf_dbl_o`` high until ``inj_sf_done_i``. The snoop
  filter applies it to the next lookup it accepts (``doc/units/snoop_filter.rst``, Error
  injection): one (SF_SGL) or two (SF_DBL) bits of that lookup's PLRU code word are flipped, so
  SF_SGL raises SF_CORR and SF_DBL raises SF_UNCORR, each logged with the lookup's requester,
  entry and line; the lookup itself is served normally (no RSPH_ERR, no directory-error
  recovery). ``inj_sf_done_i`` pulses in that lookup's L2 cycle and SEL reads NONE from the
  cycle after it.
- CCP_PAR: ``inj_ccp_par_o[PORT]`` high until ``inj_ccp_done_i[PORT]``. The ingress applies it
  to the next REQ message taken on that port (``doc/units/ingress.rst``, Safety): that request
  is handled as a REQ parity error (dropped, answered RSPH_ERR, CCP_PARITY with PORT), and
  ``inj_ccp_done_i[PORT]`` pulses in the cycle after its REQ handshake, so SEL reads NONE from
  the cycle after that. A request of an isolated port is fenced and does not take the
  injection.
- TMO: the request timer's next pick takes the lowest armed entry (age 1 to 6) as if its
  request timeout had expired; applied in the cycle of that pick (REQ_TMO with that entry's
  port, entry and address follows). With no entry allocated the injection stays armed.

Port isolation (HN_ISO)
-----------------------

Bit p set: coherent port p is isolated. Set by a software write, or by the collector's
automatic isolation (above); a software write sets the whole field, and an automatic set in
the same cycle is added to it. Cleared only by software; the port is left isolated until its
client has been reset, then software clears the bit. Bits p >= N_CCP read as zero. What
isolation does (``sm_iso_o``, a level, acted on from the cycle after the HN_ISO write or the
automatic set):

- Ingress: every REQ taken on the port is answered RSPH_ERR at the queue head (its data, if
  any, discarded by txnid) and raises no fault event; requests taken before stay as they are.
- Snoop unit: no new snoop is queued for the port. An Inv to it counts as answered at once (and
  is relayed to a requester that counts Inv-Acks); every Inv-Ack an entry still expects from it
  counts as answered in the cycle after the isolation starts; its Inv-Acks are ignored (not
  counted, not reported). An entry that waits for a forward answer from it (new or already
  queued) raises ``tmo_snp_now_i``: its snoop timeout fires at once (SNP_TMO, PORT = the
  isolated port), so the line is treated as lost as for a silent owner (Timeouts). A relay to
  an isolated requester is dropped. Snoops already queued for the port stay queued and are
  still offered on its SNP link (the link's valid is never withdrawn).
- Tracker (``sm_iso`` input, ``doc/units/tracker.rst``, Isolation): the port's waiting entries
  completed with error, as that page says. Every request of the port outstanding when the
  isolation starts gets exactly one answer on its RSP or DAT link while the client takes them:
  a response still to send becomes RSPH_ERR; a request whose line comes from memory or an owner
  (its COMP_ACK still awaited) gets a new RSPH_ERR in the first cycle of isolation, and an
  action that arrives later with DATA is answered RSPH_ERR instead; a request not yet looked up
  is answered RSPH_ERR at its (re-)lookup.
- Direct transfer: the port's DAT slot discards its lines at one beat per cycle and its link is
  idle, so no DATA reaches the port once the isolation has reached the slot (the RSPH_ERR above
  is the answer). A line whose beats were both taken by the link before that is delivered, and
  its request may then also get the RSPH_ERR (Known weaknesses).
- Responses do not wait for the port: while the port is isolated its entries are selectable
  for the response output whatever its response credits, and a response selected while the
  port has no credit left (a client that stopped taking RSP) is dropped instead of waiting, so
  the entries and the lines they hold are freed. A client that takes its RSP link gets every
  RSPH_ERR.
- The lines it owned, poisoned in memory: the snoop filter's isolation sweep
  (``doc/units/snoop_filter.rst``), where built; without it a later request for such a line
  forwards to the isolated owner and meets the snoop timeout at once (above), which writes the
  line to memory poisoned.
- Leaving isolation: software resets the client (its caches are empty after the reset and it
  holds no line), waits until HN_STATUS.IDLE, then writes the port's HN_ISO bit 0; the port's
  requests are admitted again from the cycle after the write. A snoop left queued for the port
  from before the isolation is still offered on its SNP link; the reset client answers it
  without data (an answer the home then ignores or reports CCP_ILLEGAL, Known weaknesses).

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

Per configuration: 3 x 3 x TRK_DEPTH age bits (1152 in soc-cluster, 144 in edge-pair), three
32-bit time-base counters, three TRK_DEPTH-bit pick registers, the report register, the log
(about 80 bits), status, overflow, HN_ERRINJ and HN_ISO.

Known weaknesses
----------------

- MEM_RESP has one class: a BRESP error that the memory interface's retry then recovers is
  logged as UNCORR like a lost write.
- The poisoning of an isolated port's lines is the snoop filter's isolation sweep; where it
  is not built, the lines are poisoned only when a later request forwards to the isolated
  owner (Port isolation).
- A restarted snoop timer (a committed forwarded line) fires one period later if another
  answer of the entry (an Inv-Ack) is still missing; the requester then has its DATA and also
  gets RSPH_ERR. This is a second fault (a silent sharer), reported SNP_TMO with the sharer's
  port; the DATA it got is the owner's line.
- Isolation: a DATA whose beats both left on the port's link before the isolation reached its
  DAT slot, for a request whose COMP_ACK had not arrived, is followed by the RSPH_ERR of the
  isolation (two answers for one request; the client is reset before it is used again). A
  line whose beat 0 left before the isolation and whose beat 1 did not is cut (the slot
  discards beat 1).
- A memory timeout of a write: its late B is reported MEM_RESP with the entry's line like a
  late R; a B that never comes keeps the entry (its AXI ID) until reset.
- DIR_STATE checks only the owner field: a way whose state code the mode has none of (DIR_O
  outside MOESI, DIR_F outside MESIF) is served by the rule table as that state.
- A snoop timeout or isolation completes an entry while its snoop may still wait in the silent
  port's queue; when that snoop is later taken and answered, the answer names the entry's
  index, which by then may belong to a new transaction that also snoops that port (the hid has
  no generation tag). A port that has timed out should be isolated (HN_CTRL.ISO_AUTO with
  SNP_TMO in HN_FLT_FATAL) and reset before it is trusted again.
- Several units' events of one source in one cycle give one record (the first in the order of
  Fault sources); the others set no HN_FLT_OVF.

Verification
------------

Run on this unit so far (its tests are written by others from this page):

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

Run on this revision, edge-pair, ``dv/run.py --config edge-pair``, with every bound checker,
tests written from this page by the verification side, on the branch with the tracker's,
direct transfer's and the snoop filter's parts of this round merged:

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
