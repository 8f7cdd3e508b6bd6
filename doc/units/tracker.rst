Transaction tracker
===================

The transaction tracker (``rtl/tracker``) is the home node's point of serialization. It holds
every admitted request in an entry until its transaction is complete, detects requests to a
line that already has an entry (address CAM) and parks them in that line's wait chain, launches
each chain head's snoop-filter lookup, issues memory reads and writes, sends the responses that
go on the home-to-client RSP link, waits for the snoop unit to finish an entry's snoops, and
frees entries out of order. Boundaries and interface signals are fixed in
``doc/architecture.rst``; field widths and encodings in ``rtl/include/ehn_defs.vh``; the
ordering it enforces in ``doc/coherent_port.rst`` (ordering rules).

=======================  ================================================================
Module                   Function
=======================  ================================================================
``ehn_trk``              Top: request decode, parameter checks, interconnect, ``idle_o``.
``ehn_trk_alloc``        Registered free-entry choice, CAM compare (T1), hazard reduction
                         and chain-tail select (T2), ``in_ready_o``, ``lk_kill_o``.
``ehn_trk_entry``        Entry fields, per-entry progress flags (snoop wait included), event
                         decode, completion and free, next pointers.
``ehn_trk_wake``         Chain wake: one freed head's successor woken per cycle (one next
                         pointer selected and decoded).
``ehn_trk_age``          Age classes: a saturating class per entry, raised every
                         TRK_DEPTH / 4 allocations.
``ehn_trk_old``          The requesting entries of the oldest requesting age class (used by
                         the select stages and the full-set wakes).
``ehn_trk_sel``          Selection of one entry into a registered select stage (index and
                         one-hot): the oldest requesting age class first, round robin
                         within it (woken lookups, reads, writes, responses).
``ehn_trk_pick``         One-hot AND-OR select of an entry's fields (no index decode).
``ehn_trk_out``          Output registers: woken-lookup register and the lookup slot
                         multiplexer, ``mr_*``, ``mw_*``, ``rsp_*``, ``wd_rel_*``; the
                         memory-read mask and the response credits.
``ehn_trk_evt``          Event decode: every event that names an entry becomes a vector over
                         the entries; COMP_ACK requester check (coherent and I/O ports);
                         timeout errors; isolation per entry.
``ehn_trk_dec``          Enabled index-to-one-hot decoder (predecoded fields) used for every
                         event.
=======================  ================================================================

Signal names carry the function of their block (``alloc_``, ``cam_``, ``hz_``, ``t2_``,
``wake_``, ``wk_``, ``rd_``, ``wr_``, ``rsp_``, ``ent_``, ``age_``, ``sel_``); ``_t1`` marks
logic of the allocation cycle, ``t2_`` the cycle after it, ``_q`` / ``_d`` a register and its
next value.

Configuration
-------------

================  =========================================================================
Parameter         Meaning
================  =========================================================================
``N_CCP``         coherent ports, 1 to 16: number of completion inputs (``comp_*``)
``N_IOP``         I/O ports, 1 to 8: number of I/O completion inputs (``iob_cack_*``)
``N_MEM``         memory ports, 1, 2 or 4: number of read-done inputs (``rd_done_*``)
``TRK_DEPTH``     entries, power of 2 from 8 to 128 (16 in edge-pair, 128 in soc-cluster)
``PA_W``          physical address width, 32 to 52

``SF_SETS``       snoop-filter sets (the set of a line is ``line[clog2(SF_SETS)-1:0]``,
                  compared for way-free events)
================  =========================================================================

``ehn_trk`` checks every parameter at elaboration. Derived: ``TRK_W = clog2(TRK_DEPTH)``,
``LINE_W = PA_W - 6``, ``TRK_VIC_RES`` = the larger of 2 and ``TRK_DEPTH / 32`` (victim
entries: 2 in edge-pair, 4 in soc-cluster), ``TRK_REQ_ENTRIES = TRK_DEPTH - TRK_VIC_RES``
(request entries: 14 in edge-pair, 124 in soc-cluster). Entries ``TRK_REQ_ENTRIES`` to
``TRK_DEPTH - 1`` are victim entries: only EVICT requests take them, and requests from the
ingress take only the others, so the ingress admits at most ``TRK_REQ_ENTRIES`` requests and a
tracker full of requests can always take a victim. The reserve is sized for progress, not
for eviction bandwidth: every entry kept from requests lowers the read-miss bandwidth, since a
read miss holds its entry for about 115 cycles against the 100-cycle memory (from REQ to
COMP_ACK) and the Retry and credit round trip idles a freed entry for a few cycles more; with 16
victim entries and the ingress's Put reserve of 14, Gets could hold only 98 of 128 entries, which
limited a read-miss stream to 0.80 lines per cycle. The tracker has no run-time configuration.

Ports
-----

All ports are those of the ``u_trk`` instance in ``ehn_top``; the signal meanings are in
``doc/architecture.rst`` (interfaces between units).

=========================================  ====  ============================================
Port                                       Dir   Interface
=========================================  ====  ============================================
``in_valid_i``, ``in_ready_o``,            in    admitted request from the ingress
``in_src_i`` .. ``in_wslot_i``                   (valid/ready); ``in_addr_i[5:0]`` ignored
``lk_valid_o``, ``lk_ready_i``,            out   snoop-filter lookup (valid/ready) and its
``lk_line_o`` .. ``lk_spec_rd_o``                sideband fields; ``ehn_top`` drives
                                                 ``lk_ready_i`` from the snoop filter's
                                                 ready (``doc/architecture.rst``)
``lk_kill_o``                              out   cancels the lookup taken in the previous
                                                 cycle (it found a hazard)
``act_*_i``                                in    protocol engine action (pulse, one per
                                                 cycle); ``act_data_src_i`` is not used;
                                                 of ``act_fwd_i`` and ``act_inv_mask_i``
                                                 only "any snoop sent" is used
``snp_done_i``                             in    TRK_DEPTH one-cycle pulses from snoop
                                                 collection, any number per cycle: entry
                                                 k's snoop answers are in and relayed
``act_fwd_port_i``, ``act_holder_i``       in    with the action: the forward's target
                                                 port, and relation H (the requester was a
                                                 holder); kept for the directory repair
                                                 (Error completion)
``dtx_cmt_i``                              in    TRK_DEPTH pulses, registered in direct
                                                 transfer: a line of entry k was committed
                                                 in the previous cycle (a memory line taken
                                                 by its destination, a forwarded line
                                                 decided; no timeout drops it any more,
                                                 ``doc/units/safety.rst``, Timeouts)
``dtx_sent_i``                             in    TRK_DEPTH pulses, registered in direct
                                                 transfer: a DATA of entry k had its beat 0
                                                 offered on the requester's DAT link in the
                                                 previous cycle (it completes there, isolated
                                                 or not, ``doc/units/safety.rst``, Port
                                                 isolation)
``mr_*``                                   out   memory read request (valid/ready)
``mw_*``                                   out   memory write request (valid/ready)
``mw_done_valid_i``, ``mw_done_trk_i``     in    write accepted into the write-back buffer
``rd_done_valid_i``, ``rd_done_trk_i``     in    N_MEM read-done pulses (direct transfer)
``comp_valid_i``, ``comp_trk_i``           in    N_CCP COMP_ACK pulses (completion intake)
``wd_rel_*_o``                             out   stale-Put write-data release (pulse)
``rsp_*``                                  out   response to the response output
                                                 (valid/ready)
``act_evict_i``, ``act_wait_i``,           in    full-set outcome: a victim was marked busy;
``act_set_free_i``, ``act_line_i``                which wait; the update emptied a way of
                                                 the set of ``act_line_i``
``ev_valid_i``, ``ev_line_i``              in    evicted line from the snoop filter (event)
``vic_room1_o``, ``vic_room2_o``           out   registered: at least 1 / 2 victim entries
                                                 neither used nor claimed
``free_valid_o``, ``free_src_o``           out   freed request entry and its requester
                                                 (pulse, at most one per cycle)
``flt_comp_o``                             out   N_CCP registered pulses: port p sent a
                                                 COMP_ACK for an entry whose requester is
                                                 not port p, p not isolated
                                                 (FLT_CCP_ILLEGAL)
``rsp_crd_ret_i``                          in    N_CCP: one response of port p left the
                                                 response output's tracker queue
``rly_crd_ret_i``, ``rly_crd_ok_i``        in    N_CCP: one relay of port p left its relay
                                                 queue; the snoop unit holds two relay
                                                 credits or more for p (registered); for
                                                 the stop timer (Isolation)
``rsp_stop_o``                             out   N_CCP, registered: port p has stopped
                                                 taking RSP (Isolation; to the snoop unit)
``rly_kill_o``                             out   TRK_DEPTH registered levels: k's
                                                 requester is answered RSPH_ERR, whatever
                                                 the cause (``ans_err``; to the snoop unit:
                                                 k's later relays are dropped; Relays after
                                                 an RSPH_ERR)
``rsp_io_o``, ``mw_io_o``                  out   with ``rsp_*`` / ``mw_*``: the requester is
                                                 an I/O port and ``rsp_port_o`` /
                                                 ``mw_port_o`` is its I/O port index
``mw_txnid_o``                             out   CCP_TXN_W, with ``mw_*``: the entry's txnid
                                                 (for an I/O PutV it names the bridge's
                                                 write slot)
``iob_cack_valid_i``, ``iob_cack_trk_i``   in    N_IOP COMP_ACK pulses of the I/O bridge (a
                                                 GetV line received whole)
``dtx_rd_ok_i``                            in    N_CCP, registered in direct transfer: port
                                                 p has a line slot for one more memory line
                                                 (Memory-read mask)
``op_valid_o`` .. ``op_slot_o``            out   admitted ATOMIC to the atomic unit
                                                 (registered pulse; Atomic operations)
``at_done_valid_i``, ``at_done_trk_i``     in    atomic result in the write-back buffer
``sm_tmo_err_valid_i``, ``_kind_i``,       in    timeout error of the safety manager (one
``_trk_i``                                       per cycle; Error completion)
``sm_iso_i``                               in    N_CCP levels: coherent port p is isolated
                                                 (HN_ISO; Isolation)
``tmo_req_start_o``, ``tmo_req_stop_o``,   out   TRK_DEPTH registered pulses each, and the
``tmo_mem_start_o``, ``tmo_mem_stop_o``,         entry records ``src`` and ``line`` of every
``trk_ent_src_o``, ``trk_ent_line_o``            entry (flops), to the safety manager
                                                 (Timeout events)
``idle_o``                                 out   no valid entry (HN_STATUS.IDLE)
=========================================  ====  ============================================

Pipelining and Latency
----------------------

Cycle numbers are those of ``doc/architecture.rst`` (pipeline of a request): cycle 0 is the
REQ handshake at the coherent port, the ingress registers the admitted request in cycle 1.

=====  ====  ==============================================================================
Cycle  Step  What the tracker does
=====  ====  ==============================================================================
2      T1    ``in_valid_i & in_ready_o``. The request takes the registered free entry
             (lowest free index); its fields and line are written at the end of the cycle.
             Its line is compared with every valid entry and the match vector is
             registered. Its snoop-filter lookup is offered in the same cycle
             (``lk_spec_rd_o`` = 1 for GetS, GetM, GetV and ATOMIC). The next free entry is
             chosen from the entries that stay free, without the one just taken.
3      T2    Hazard = registered matches that are still valid and not freeing now. With a
             hazard: the entry is linked behind its line's chain tail, ``lk_kill_o`` is
             high, no memory read. Without: the entry is the chain head; a memory-reading
             request's read is loaded into the ``mr_*`` register when it is free and the
             read selector holds nothing, else the entry is marked as needing a read.
4            ``mr_valid_o`` (the memory interface registers AR; ARVALID in cycle 5, within
             the 6-cycle budget ``ar_latency_idle``).
=====  ====  ==============================================================================

Other latencies (cycle a = the cycle an action or event is on the tracker's inputs):

- action with ``act_mem_wr_i``: ``mw_valid_o`` from a+3 (flag in a, age-class select in
  a+1, field multiplexer into ``mw_*`` in a+2);
- action with ``act_mem_rd_i``: ``mr_valid_o`` from a+3;
- action with RSPK_GRANT (or PUT_ACK / COMP without a write or snoop): ``rsp_valid_o`` from
  a+3; a GRANT is not delayed by the action's snoops. PUT_ACK / COMP after a write:
  ``rsp_valid_o`` from d+3, d the ``mw_done_valid_i`` cycle;
- action with a forward or invalidations (snoop wait), s the ``snp_done_i`` cycle of the entry
  (s > a): its ``act_mem_wr_i`` write has ``mw_valid_o`` from s+3 (instead of a+3); its
  PUT_ACK / COMP without a write has ``rsp_valid_o`` from s+3, with a write from d+3 as above
  (the write, and so d, is after s);
- action with ``act_wd_drop_i``: ``wd_rel_valid_o`` pulses in a+1;
- free: the cycle after the last condition clears (for example a+1 after the COMP_ACK
  pulse in cycle a, or s+1 after the ``snp_done_i`` pulse in cycle s); the entry is
  allocatable in the cycle after it frees;
- wake: a successor woken when its head frees in cycle f offers its re-lookup in f+3 (wake
  flag in f, wake select in f+1, field multiplexer into the woken-lookup register in f+2);
  when k heads with successors free in cycle f (and none is pending), the successor of the
  j-th lowest of them is woken in f+j-1.

Throughput: one allocation, one lookup, one action, one read, one write and one response per
cycle; any number of frees per cycle; one chain wake per cycle (plus one set wake and one
victim wake); one woken lookup per cycle.

Ordering and Stalls
-------------------

- ``in_ready_o`` = a free request entry exists, no woken lookup is waiting, no EVICT request
  is waiting in the victim FIFO, and ``lk_ready_i``. The
  lookup for a new request, ``lk_valid_o`` = ``in_valid_i`` & free entry & no woken lookup
  waiting, does not depend on ``lk_ready_i``. A woken lookup is held in a register and takes
  the lookup slot before new requests (``in_ready_o`` is low while it waits). The register is
  not reloaded in a cycle where its lookup is taken while a new request (or an EVICT request)
  is offered with a free entry: the next lookup is then the new request's. So a new request
  waits for at most one woken lookup, and woken lookups and new requests alternate while both
  are offered. Every woken
  lookup has ``lk_spec_rd_o`` = 0: a woken chain head had no read, and a full-set re-lookup's
  speculative data was dropped by the full-set action (Victim entries and waits).
- One request per line is active: the chain head. Later requests to the line wait in the chain
  in arrival order and are looked up only after their predecessor frees, so the snoop filter
  and protocol engine see the requests to one line in serialization order.
- An entry holds its line until its transaction is complete (``doc/coherent_port.rst``,
  ordering rule 7): for GetS, GetM, GetV and ATOMIC until COMP_ACK (and the memory read has
  returned); for PutM, PutO and PutV until the write is in the write-back buffer and the
  PUT_ACK or COMP is in the ``rsp_*`` register; for PutS and PutE until the PUT_ACK is in the
  ``rsp_*`` register; and in every case, when the action sent snoops, until ``snp_done_i``.
- Snoop wait: an action with ``act_fwd_i`` not SNPK_NONE or ``act_inv_mask_i`` not zero (and
  neither ``act_err_i`` nor ``act_sf_full_i``) sets the entry's ``snp_wait``; the entry's
  ``snp_done_i`` pulse clears it. While it is set the entry does not complete, its memory
  write is not offered to the write selector (a PutV whose owner's dirty line the snoop path
  writes first: the PutV's bytes must land on top of it), and a PUT_ACK or COMP is held.
  A GRANT is sent at once (the requester counts the relayed Inv-Acks itself), and memory reads
  are not delayed. ``snp_done_i`` never comes in the cycle of the action that sets the wait
  (the snoop unit registers the action first) and never for an entry without it; both are
  properties of the snoop unit that a bound checker should hold (see Not built yet).
- PUT_ACK and COMP that follow a write wait for ``mw_done_valid_i`` of that entry, and for
  ``snp_done_i`` when the action sent snoops; GRANT is sent as soon as it is selected. DATA is
  sent by direct transfer, not here.
- An entry never frees while its memory read is outstanding (the AXI read ID is the entry
  index; ``rd_done_valid_i`` clears it).
- ``mr_*``, ``mw_*`` and ``rsp_*`` are output registers loaded only when empty or taken, so
  valid and payload hold while ready is low; ``rsp_ready_i`` may depend on ``rsp_port_o``.
- A lookup offered and not yet taken holds its payload: while a new request's lookup waits
  for ``lk_ready_i`` the free-entry choice (``lk_trk_o``) is held and no woken entry is loaded
  into the woken-lookup register.
- In T2 the read selector goes before a new speculative read (it holds older reads); the new
  read then waits in the read selector, so a stream of new reads cannot starve older ones.
- Woken lookups, reads, writes and responses are selected by age class (Age order): an entry
  is granted before every requesting entry of a younger class, so an entry allocated at
  least one class epoch (TRK_DEPTH / 4 allocations) before another goes first until both are
  in the oldest class; among requesters of one class the first above the one granted last
  wins (round robin over the entry indices), so none waits more than TRK_DEPTH grants of its
  stage once its class is the oldest that requests. Within a class the order is not the
  allocation order.
- Stalls: ``lk_ready_i`` low stalls new requests; ``mr_ready_i``, ``mw_ready_i`` and
  ``rsp_ready_i`` low stall only their own output; no tracker output waits for another.

Entry fields and flags
----------------------

Fields (datapath flops with a write enable, no reset):

===============  ============  ====================================================
Field            Bits          Written
===============  ============  ====================================================
``src``          5             allocation
``class``        1             allocation
``opcode``       4             allocation
``txnid``        6             allocation
``line``         LINE_W (34)   allocation; also the CAM key
``aop``          4             allocation (for the atomic unit; not read yet)
``asize``        1             allocation (for the atomic unit; not read yet)
``wslot``        1             allocation
``next``         TRK_W         in the successor's T2 (valid with ``has_next``)
``rsp_opc``      3             action (RSPH_GRANT, RSPH_PUT_ACK or RSPH_COMP)
``rsp_grant``    3             action (GRANT only, else 0)
``rsp_ack_cnt``  5             action (GRANT only, else 0)
===============  ============  ====================================================

Flags (control, reset), one bit per entry each, kept as vectors over the entries:

===============  ========================================================================
Flag             Set / cleared
===============  ========================================================================
``valid``        allocation / free
``tail``         allocation    (every new entry is its line's tail) / a successor is linked
``has_next``     a             successor is linked / allocation
``wake``         its predecessor frees / taken by the wake selector
``act_done``     action        received / allocation
``rd_need``      T2 read not loaded into ``mr_*``, or ``act_mem_rd_i`` / read selected
``rd_out``       T2 read loaded, or read selected / ``rd_done_valid_i``
``wr_need``      ``act_mem_wr_i`` / write selected
``wr_out``       write selected / ``mw_done_valid_i``
``comp_wait``    ``act_expect_comp_i`` / ``comp_valid_i``
``snp_wait``     action with a forward or invalidations / ``snp_done_i``
``rsp_pend``     action with GRANT, PUT_ACK or COMP / response selected
``rsp_wait``     PUT_ACK or COMP with ``act_mem_wr_i`` or a snoop wait / ``mw_done_valid_i``,
                 or ``snp_done_i`` of an entry with no write (``wr_need`` clear: a write
                 cannot be selected before the snoop wait clears, so with a write the hold
                 lasts until its ``mw_done_valid_i``)
``rsp_sel``      response selected / payload copied into ``rsp_*``
``at_wait``      ATOMIC action with a line for the atomic unit (not RSPK_ERR) /
                 ``at_done_valid_i`` or an error completion
``again``        action with ``act_again_i`` / the relook it causes (``again_go``, Recovery
                 recall) or allocation
``mem_err``      memory timeout before the action / allocation
``mem_tmo``      memory timeout reported (``tmo_err`` kind MEM) / allocation, or a new read
                 selected; a read or write done while set is the late completion
                 (``flt_late_mem_o``)
``snp_err``      snoop timeout / applied when the entry's snoops are done
``mem_src``      action with data source memory / allocation
``fwd``          action with a forward / allocation
``dlv``          ``dtx_cmt_i`` of the entry (its line is committed: no timeout drops it) /
                 allocation
``sent``         ``dtx_sent_i`` of the entry (its DATA is on the requester's DAT link) /
                 allocation
``rmv_req``      a Get answered RSPH_ERR for its line (Error completion) / its repair
                 step starts, or allocation
``rmv_fwd``      a forward whose line did not come at a snoop timeout / its repair step
                 starts, or allocation
``rmv_go``       done with a repair step due / the next cycle (the step's relook starts)
``rmv_step``     a repair step starts (the entry is an RmvI / RmvS lookup) / allocation
``ans_err``      the response fields written RSPH_ERR, whatever the cause (Relays after an
                 RSPH_ERR) / allocation
===============  ========================================================================

Request fields written at allocation (no reset): ``atomic`` (ATOMIC), ``nodata`` (GetS, GetM,
GetV, PutS or PutE), ``get`` (GetS or GetM) and ``getm`` (GetM); written by the action (no
reset): ``holder`` (``act_holder_i``, every action) and ``fwd_port`` (``act_fwd_port_i``, an
action with a forward). A repair step rewrites ``opcode`` and ``txnid`` (below).

Complete = ``valid & act_done`` and none of ``rd_need``, ``rd_out``, ``wr_need``, ``wr_out``,
``comp_wait``, ``snp_wait``, ``rsp_pend``, ``rsp_sel``, ``at_wait``. A complete entry frees in that
cycle, unless a recall step (``again``) or a directory repair step (``rmv_req``, ``rmv_fwd``) is
due: it then looks up again (Recovery recall; Error completion).
The write selector's request is ``wr_need & ~snp_wait``; the response selector's is
``rsp_pend & ~rsp_wait``. An action with ``act_rsp_i`` = RSPK_ERR (``act_err_i``, or a
directory error, Answers with the error response) records no read, completion, snoop wait,
atomic done wait or recall step, only its RSPK_ERR response (and the poisoned write of a
directory error, if any): the entry completes when the RSPH_ERR is in the ``rsp_*`` register
and any outstanding speculative read has returned.
``act_wd_drop_i`` is honoured with or without ``act_err_i``. Two flags are added by
back-invalidation: ``set_wait`` and ``vic_wait`` (Victim entries and waits), and one by the
free event: ``free_rep``.

Every event port is decoded to a one-hot vector and all are applied in the same cycle, so
events for one entry in one cycle (for example ``comp_valid_i`` and ``rd_done_valid_i``, or a
COMP_ACK in the cycle of the action that expects it) are never lost.

Cost per entry: 56 bits of request, TRK_W of next pointer, 11 of response, 14 flags: 88 flops
for 128 entries (11,264 in all) and 85 for 16 (1,360). The snoop wait is the 14th flag (one
reset flop per entry: 128 or 16); the response hold for snoops reuses ``rsp_wait``, so it
costs no flop of its own. Around the entries: the age classes (below, 3 flops per entry),
the CAM match register (TRK_DEPTH), the T2 register (about LINE_W + TRK_W + 2), the free
choice (TRK_W + 1), four select stages (TRK_W + 1 each), the chain-wake pending flags
(TRK_DEPTH) and the output registers (about 190 flops).

Wait chains and hazards
-----------------------

Each line with an entry has one chain: the entries of that line in arrival order, linked by
``next``, with ``tail`` on the last. Only the head is active (looked up, answered); the others
are parked and receive no action.

- T1 compares the new request's line with every valid entry, including an entry allocated in
  the previous cycle (its line is written at the end of its T1).
- T2 masks the registered matches with the entries still valid and not freeing in this cycle.
  An entry that freed in between no longer counts. An entry freeing in T2 is not linked to,
  because it would not see the link; only a chain head can free, so a freeing match is a chain
  of one (or its successor is woken in this cycle and is itself a valid match), and no request
  is lost. Exactly one masked match carries ``tail``; it gets ``next`` = the new entry and
  loses ``tail``. The tail flag of an entry allocated in T1 is set at the end of T1 and its
  predecessor's is cleared at the end of its T2, so a request's T2 never sees two tails.
- The hazard cancels the speculative lookup (``lk_kill_o`` in T2, the cycle after the lookup
  was taken) and no memory read is issued for it.
- When a head frees with ``has_next``, its successor is woken through ``ehn_trk_wake``: of
  the heads freeing now and those still pending, the lowest index has its ``next`` selected
  and decoded and that entry's ``wake`` set in the same cycle; the others stay pending and
  are served one per cycle (a head that frees alone wakes its successor in its free cycle,
  as when every head had its own decoder). A pending head is not allocatable (its ``next``
  is still to be read), nor is a head freeing in this cycle with a successor. The wake
  selector takes one woken entry per cycle, by age class; its fields go into the
  woken-lookup register and its re-lookup has
  ``lk_spec_rd_o`` = 0. The protocol engine then asks for a read with ``act_mem_rd_i`` if one
  is needed.

Worked example, three requests to line L in consecutive cycles into an idle tracker (the first
admitted in cycle 2):

=====  ======================================================================================
Cycle  What happens
=====  ======================================================================================
2      A (GetS) T1: entry 0, lookup offered (spec read), no match.
3      A T2: no hazard, A is head and tail; read loaded into ``mr_*``. B (GetS) T1: entry 1;
       matches entry 0 (written at the end of cycle 2); lookup offered.
4      A's ``mr_valid_o``. B T2: hazard, tail = A: A.next = 1, A.tail = 0, B.tail = 1,
       ``lk_kill_o``. C (GetM) T1: entry 2; matches entries 0 and 1.
5      C T2: hazard; of the matches only B carries ``tail``: B.next = 2, ``lk_kill_o``.
f      A complete (action, read done, COMP_ACK): A frees, B.wake set.
f+3    B's re-lookup offered (``lk_spec_rd_o`` = 0); its action asks for a memory read.
g      B frees, C.wake set; C's re-lookup in g+3. C frees with no successor: line L has no
       entry.
=====  ======================================================================================

The smoke run listed under Verification shows this sequence on a 16-entry tracker.

Victim entries and waits
------------------------

Back-invalidation (``doc/protocol.rst``) uses the tracker in three ways.

- Claims. ``vic_cnt`` counts victim entries in use or claimed: plus one for each action with
  ``act_evict_i``, minus the number of victim entries freeing in the cycle. ``vic_room1_o`` /
  ``vic_room2_o`` are registered from ``TRK_VIC_RES - vic_cnt`` >= 1 / >= 2 as it stands after
  the cycle's changes. The engine evicts only with room, so a victim entry is free whenever an
  EVICT request is allocated.
- EVICT requests. ``ev_valid_i`` pushes ``ev_line_i`` into the victim FIFO (``TRK_VIC_RES``
  entries, never full: each entry holds a claim). While the FIFO is not empty its head is the
  tracker's request in T1 instead of the ingress's (``in_ready_o`` low): opcode REQ_EVICT,
  ``src`` = SRC_IO_B set (not a holder), class MESI, txnid 0, no data, no speculative read;
  it takes the registered lowest free victim entry and goes through T1 and T2 like any
  request (CAM compare, chain link, ``lk_kill_o``). A lookup offered from the ingress and not
  yet taken keeps the slot; the EVICT takes the slot from the next cycle with no ingress
  lookup pending. The woken-lookup register keeps its priority over both.
- An EVICT entry completes like a Put without a response: action received and, when the
  action sent snoops, ``snp_done_i``. Its free wakes its chain successor as for any entry and
  is a victim-free event.
- Recovery recall (``doc/protocol.rst``, Directory errors): an action with ``act_again_i``
  (always an EVICT entry's, never an error or full-set action) sets the entry's ``again``
  flag. When the entry would complete (every condition above met, snoops and write-back
  included) and ``again`` is set, it does not free: in that cycle ``again_go`` is set, and in
  the next ``act_done`` and ``again`` clear and ``wake`` is set, so the entry looks up again
  like a WAIT_NOW lookup, one cycle later than a free would have been. It stays valid and in
  its line's chain throughout, so every later request of the line waits behind it; the
  victim count does not change. One recall step per MESI-class port: the entry lives for up
  to N_CCP snoop round trips (its request timer, started at allocation, runs across them).
- Waits. An action with ``act_sf_full_i`` records the wait in the entry: WAIT_NOW sets
  ``wake`` at once (as before); WAIT_SET sets ``set_wait``; WAIT_VIC sets ``vic_wait``. One
  waiter is woken per event, the oldest (oldest age class, lowest index within the class;
  ``doc/protocol.rst``, Back-invalidation). A set event is an action with ``act_set_free_i``,
  or the pass-on of a woken set waiter: an action of an entry with ``set_woke`` (set when a set
  event woke it) that is not a WAIT_SET or WAIT_NOW wait. It wakes (``wake`` set,
  ``set_wait`` cleared, ``set_woke`` set) the oldest entry whose line has the action's set
  among the ``set_wait`` entries and the one recording WAIT_SET in that cycle, so no event is
  lost. ``vic_wait`` entries are woken one at a time: while ``vic_room1_o`` is high and no
  entry has ``vic_woke`` (woken for a victim entry, its next action not yet seen), the oldest
  ``vic_wait`` entry is woken and gets ``vic_woke``; an action that is not a WAIT_NOW wait
  clears ``set_woke`` and ``vic_woke``, as do allocation and isolation. A
  waiting entry does not request the lookup slot. The full-set action cleared
  ``spec_live`` (the engine dropped the speculative data: direct transfer routes it nowhere,
  ``doc/protocol.rst``), so the re-lookup has ``lk_spec_rd_o`` = 0 and its action asks for
  a new read with ``act_mem_rd_i``. A speculative read that is still queued when the
  full-set action arrives (``rd_need``: the ``mr_*`` register and the read selector were
  busy in T2) is not cancelled: it is issued like any needed read, its data is dropped, and
  the entry requests its re-lookup only after that read's ``rd_done_valid_i`` (a woken
  entry waits while ``rd_need`` or ``rd_out`` is set). Such an entry issues two memory reads
  in all.

Free event
----------

``free_valid_o`` / ``free_src_o`` report each freed request entry once (victim
entries are not reported). A freeing request entry sets its ``free_rep`` flag; the lowest
flagged entry is selected into a registered index each cycle, and its ``src`` is registered
into ``free_src_o`` in the next cycle with ``free_valid_o``. An entry with
``free_rep`` set is not allocatable, so its ``src`` field is still the freed request's when it
is read. Latency: free in cycle f, pulse in f+2 when no other report waits; the entry is
allocatable from f+2.

Completion check
----------------

A COMP_ACK from port p (``comp_valid_i[p]``, ``comp_trk_i``) clears ``comp_wait`` only of an
entry whose requester is coherent port p (``src`` with SRC_IO_B clear and ``src[3:0]`` = p).
One that names an entry of another requester changes no entry and pulses ``flt_comp_o[p]``
in the next cycle (not while port p is isolated, Isolation), so one client cannot complete
another's transaction. Per entry this is an
N_CCP-bit one-hot of its requester port from the ``src`` field (a 4-bit compare per port),
ANDed with each port's decoded COMP_ACK; the check adds one AND level to the completion path.

Answers with the error response
-------------------------------

An illegal request (``act_err_i``) and a request answered by a directory error (an
uncorrectable lookup whose line is the recoverable way's, a request on a recovery way, a miss
in a set with a tag-lost way: ``act_err_i`` low, ``doc/protocol.rst``, Directory errors) have
``act_rsp_i`` = RSPK_ERR (set by the engine): the tracker sends RSPH_ERR with the entry's
txnid (hid, grant and ack count zero; ``ans_err`` is set, Relays after an RSPH_ERR), records
no read, completion, snoop wait, atomic done wait (an ATOMIC included: its operand is released
and no line reaches the atomic unit) or recall step, and frees the entry after the response is
in the ``rsp_*`` register and any outstanding speculative read has returned. The one write
such an action records is the poisoned line of a PutM, PutO or PutV that misses in a fenced
set (``act_mem_wr_i`` with ``act_wr_poison_i``); its RSPH_ERR is then held until the write's
``mw_done_valid_i``, like a PUT_ACK.

Error completion (timeouts)
---------------------------

The safety manager (``doc/units/safety.rst``, Timeouts) reports at most one timeout error per
cycle on ``sm_tmo_err_*``; the tracker decodes it (``ehn_trk_evt``) and acts on kinds MEM and
SNP of a valid entry (kind REQ is reported only; an error naming a free entry changes
nothing). A timeout fails an answer only when what the answer needs was to come from what timed
out: memory's line or the entry's write at a MEM timeout, the forward target's line or the
snoops a PUT_ACK or COMP is held for at a SNP timeout. "The requester is answered RSPH_ERR"
below means: the entry's response fields become RSPH_ERR (txnid kept, hid, grant and ack count
zero; ``ans_err`` is set, Relays after an RSPH_ERR) and, when the entry has no response
pending, one is made pending; a PUT_ACK or COMP held for the write or the snoops
(``rsp_wait``: pending, never selected while held) goes out as RSPH_ERR instead. Once the
requester is answered RSPH_ERR the entry no longer waits for a COMP_ACK (none follows RSPH_ERR).
An error completion ends the wait for the atomic unit's done only when it drops the entry's line
(the *lost* cases below: a memory line not committed at a MEM timeout, a forwarded line not
committed at a SNP timeout); otherwise the line still reaches the unit and its done comes (a
committed line, or the memory line of an action with invalidations only at a snoop timeout,
which goes to the unit once the missing Inv-Acks are counted as given).

A requester is owed a line only while none has been committed to it. Direct transfer commits
a line when no timeout can drop it any more: a memory line when its destination (the
requester's slot, an I/O slot or the atomic unit's line register) takes it, a forwarded line
in its first cycle in the lane's decided-line register (it is then taken or parked, and a
parked line is never dropped by a timeout); a memory line offered and given back is not
committed. ``dtx_cmt_i`` comes one cycle after the commit (``dlv``); no timeout report of the
entry can arrive between the commit and ``dlv``: a memory line's timer is held stopped from
the cycle after its last beat reached direct transfer, and a forwarded line's commit restarts
the entry's snoop timer. An
entry with ``dlv`` is never given a new RSPH_ERR for its line (the timeout that follows a
commit is another answer's: a missing Inv-Ack, which the snoop unit relays), and its COMP_ACK
is still awaited. A committed line may still be discarded by the requester's isolation; that
case is decided by ``sent`` (Isolation).

- MEM kind, the entry's action already received: the requester is answered RSPH_ERR when it
  waits for a COMP_ACK after DATA from memory that has not been committed (the action's data
  source was memory and ``dlv`` is clear: that line is lost; a line given back by a stalled
  destination included), or when its PUT_ACK or COMP is held for the write (``rsp_wait``),
  which is then released at once as RSPH_ERR. Otherwise nothing is sent and the answer is the
  row's: a GRANT (GM6, whose speculative read's data is not used), pending or already sent,
  goes out as GRANT and its COMP_ACK is awaited; a GetS served by a forward whose speculative
  read is late gets its DATA. The entry keeps its outstanding read or write flag and frees only
  after the late ``rd_done_valid_i`` or ``mw_done_valid_i`` (the AXI ID is the entry index, and
  direct transfer marks the read DROP).
- MEM kind, action not yet received (a speculative read timed out before the lookup's action):
  the entry records ``mem_err``; a timeout in the cycle of the action counts as before it. Its
  action is answered RSPH_ERR, with no COMP_ACK awaited, when it is DATA from memory taken from
  that speculative read (``act_mem_rd_i`` clear). Every other action is applied as its row
  gives it: a GRANT (GM6) with its COMP_ACK awaited, a DATA from an owner (forward), a DATA
  from memory with a new read (``act_mem_rd_i``: the lookup had no speculative read, as the
  re-lookup after a full-set wait, which starts only after the late read's done), and the
  RSPK_ERR of an illegal row or a directory error. ``mem_tmo`` clears when a new read of the
  entry is selected, so that read's done is not reported late.
- SNP kind: the entry records ``snp_err`` and acts when its snoops are done (the
  ``snp_done_i`` pulse that the snoop unit sends after counting the missing answers; at once
  when the snoop wait is already clear): the requester is answered RSPH_ERR when its PUT_ACK
  or COMP is held for the snoops (a PutV, rows PV2 and PV3), or when it waits for a COMP_ACK,
  the action forwarded the request and the forwarded line has not been committed (``dlv``
  clear: the line was to come from the silent owner; it is lost). When the action sent only
  invalidations (its GRANT or DATA pending or already out), or the forwarded line was
  committed and the silent target was a sharer, nothing more is sent: the snoop unit has
  relayed the missing Inv-Acks as given, the GRANT or DATA goes out as the row gives it and
  the requester completes with COMP_ACK.
  A memory write of the entry (a PutV after a forward) still goes, and its RSPH_ERR follows the
  write's ``mw_done_valid_i``.
- The entry's memory timer is stopped by its write's done or its read's arrival at direct
  transfer (Timeout events); the snoop timer by the snoop unit. A late answer after the error is dropped by the unit that receives it.

By request kind, with the rows of ``doc/protocol.rst``:

- GetS and GetM: RSPH_ERR only for a lost line (DATA from memory at a MEM timeout, DATA from
  the forward target at a SNP timeout, neither committed); the rows that record the requester
  are then repaired (below). GM6 (GRANT, data none) is never failed by a timeout.
- PutS and PutE: no memory access and no snoops, so no MEM or SNP timeout of theirs.
- PutM and PutO (PUT_ACK with a write): a MEM timeout of the write releases the held PUT_ACK
  as RSPH_ERR. Their rows record no requester (it leaves the line), so no repair follows;
  the client, answered RSPH_ERR, keeps its line while the directory no longer names it
  (Known weaknesses).
- GetV (any class): RSPH_ERR only for a lost line, as for GetS; its rows record no requester.
- PutV (any class): its COMP is held for its write and snoops, and a MEM timeout of the write
  or a SNP timeout of its snoops (PV2, PV3) makes it RSPH_ERR; its rows record no requester.
- ATOMIC: the atomic unit's answer fails only with a lost line (AT1, AT2 at a MEM timeout of
  their read, AT3 at a SNP timeout of the forward); AT2's invalidations alone fail nothing.
  Its rows record no requester.
- An RC requester sends only GetV, PutV and ATOMIC and is never recorded as a holder.
- Isolation (below) answers the port's pending responses and undelivered lines RSPH_ERR
  whatever its rows recorded (a GM6 GRANT included), and no Rmv step follows: the directory
  is left to the isolation sweep (``doc/units/snoop_filter.rst``, Isolation sweep), which
  recalls the ways the isolated port owns and takes it out of every other way that names it.

Directory repair (``doc/protocol.rst``, Error completion repair). The row a Get met may have
recorded its requester, and a forward's silent target stays recorded; the entry takes them out
before it frees:

- ``rmv_req`` is set for a GetS or GetM (``get``) that owes its requester a line at the error
  (the new RSPH_ERR above), or whose action is DATA from memory answered RSPH_ERR after
  ``mem_err`` (the timed-out speculative read's line);
- ``rmv_fwd`` is set for a GetS, GetM or GetV whose snoop timeout applies with ``fwd`` and no
  committed line (``dlv`` clear).

When such an entry would complete (every condition of Complete met: response sent, snoops
done, the late read or write done), it does not free: as for a recall step (Recovery recall),
but with a flag of its own, ``rmv_go`` is set and in the next cycle ``act_done`` clears,
``wake`` is set, the step's flag (``rmv_req`` first, then ``rmv_fwd``) clears, ``rmv_step``
is set, and the entry's
``opcode`` and ``txnid`` fields are rewritten: REQ_RMV_S (a GetM with ``holder``) or
REQ_RMV_I, and in ``txnid`` the port to take out (the requester's ``src[3:0]``, or
``fwd_port``); its RSPH_ERR has been sent, so the txnid is no longer needed. The entry then
looks up like a woken chain head (``lk_spec_rd_o`` = 0). An action of an entry with
``rmv_step`` records no response (an RSPK_ERR of a directory error included), no COMP_ACK and
no atomic done wait; isolation does not close it (it is no request of the port). After its last
step's action the entry frees and wakes its chain successor. It stays valid and in its line's
chain throughout, so a later request of the line (the requester's own new request included)
waits behind it and sees the repaired directory; it lives one or two lookups (a few cycles
each) longer than without the repair, and no lookup repeats while it waits. Its free report
and ``src`` are unchanged.

Isolation
---------

``sm_iso_i[p]`` (HN_ISO, a level) is registered per entry (``ehn_trk_evt``: entry k's
requester is coherent port p and bit p is set), one cycle after the bit or the entry's ``src``
changes. While entry k's requester is isolated:

- a COMP_ACK wait ends as if the COMP_ACK had arrived. A GetM answered DATA or GRANT with an
  ack count therefore does not wait for its requester: the entry frees once its snoop
  collection is done (its last relay sent into the port's relay queue or dropped, ``snp_done_i``)
  and every other condition holds, whether the client goes on taking RSP or has stopped. The
  COMP_ACK the client sends after its last INV_ACK changes nothing, also when another port's
  request has taken the entry by then: a COMP_ACK of an isolated port that names another
  requester's entry is not reported (``flt_comp_o`` stays low while ``sm_iso_i[p]`` is set);
- a response pending (not yet selected) becomes RSPH_ERR; a PUT_ACK or COMP held for a write
  or snoops is still held until they are done (RSPH_ERR for a request with data only after its
  data has been taken);
- an action arriving for the entry has its response (GRANT, PUT_ACK, COMP) sent as RSPH_ERR
  and records no COMP_ACK wait; its reads, writes and snoops are recorded as usual;
- a request without data (GetS, GetM, GetV, PutS, PutE) that waits for its lookup or
  re-lookup (a woken chain successor, a full-set wait of any kind) is not looked up: it is
  answered RSPH_ERR and frees once the response is in ``rsp_*`` (and any read it still has
  outstanding has returned), waking its chain successor. So the isolated port's waiting
  requests leave the line chains in order and change no directory state. A request with data
  (PutM, PutO, PutV, ATOMIC) is looked up as usual (its data reaches memory) and answered
  RSPH_ERR.

- an entry whose line comes from memory or an owner (``mem_src``, ``fwd``), whose COMP_ACK
  is still awaited in the first cycle of isolation and whose DATA has not been offered on the
  requester's DAT link (``sent`` clear) gets a new RSPH_ERR: direct transfer discards the
  isolated port's lines not yet offered on the link, wherever they wait (a memory stream, the
  lane or its park, the port's slot, the atomic unit's old-line return), committed or not.
  An entry whose DATA was offered on the link gets no RSPH_ERR (the DATA completes and is its
  one answer; the isolation ends its COMP_ACK wait as above). ``dtx_sent_i`` is registered
  in direct transfer and the isolation here (one cycle after ``sm_iso_i``, whose rise direct
  transfer sees in the same cycle as the bit): a line first offered in the cycle before the
  rise is in ``sent`` by the tracker's first cycle of isolation, and none is first offered
  from the rise on. An action that arrives later with a DATA response is answered RSPH_ERR
  instead.
- each answer that the isolation makes RSPH_ERR (a pending response replaced, the new
  RSPH_ERR above, an action's answer, a request closed at its lookup) sets ``ans_err``, so the
  snoop unit drops k's later relays (Relays after an RSPH_ERR); for an answer replaced in the
  tracker's first cycle of isolation ``rly_kill_o[k]`` is high one cycle later, two after the
  bit. A DATA already offered or a GRANT already selected leaves it clear, and the relays go to
  the client: they complete the DATA or GRANT it has.

A request of the port already past T1 when the bit rises is processed as above; the ingress
fences later requests of the port. An isolated port's entries wait for its response credits
as any port's do until the client has stopped taking RSP: the port has had fewer than two
response credits or fewer than two relay credits (``rly_crd_ok_i``) and returned neither kind
for ``RSP_STOP_CYC`` (256) cycles in a row (``ehn_trk_out``, a counter per port; a returned
credit of either kind clears it). From then on, while the port is isolated, its entries are
selectable whatever its credits and a response selected is dropped (not loaded into
``rsp_*``, no credit used); the snoop unit drops the port's relays from the same flag
(``rsp_stop_o``). So a client that has stopped taking RSP holds no entry, also when only
relays wait for it.

Memory timeout, late completion: ``flt_late_mem_o`` (registered pulse per entry) marks a read
or write done of an entry whose memory timeout was reported (a flag set by ``tmo_err`` of kind
MEM, cleared at allocation); the safety manager logs it as MEM_RESP with the entry's line.

Relays after an RSPH_ERR
------------------------

``ans_err`` (a flag per entry, ``rly_kill_o``) is set in the cycle in which the entry's
response fields are written RSPH_ERR, whatever made the answer RSPH_ERR: the action's RSPK_ERR
(Answers with the error response), an action's DATA answered RSPH_ERR after ``mem_err``, an
error completion (a new RSPH_ERR, or a pending or held response replaced: Error completion) or
the isolation (Isolation). One term gives the fields' RSPH_ERR and the flag, so neither goes
without the other. The flag is cleared at allocation, and stays set through the entry's repair
steps. An answer already on its way (a DATA committed or offered, a GRANT selected) is never
replaced, so its entry's flag stays clear and its relays reach the client.

The snoop unit drops every relay of entry k that enters its stage S1 while ``rly_kill_o[k]``
is high (``doc/units/snoop.rst``, Relays): an Inv-Ack that arrives after the tracker has
decided on the RSPH_ERR is counted and not relayed, so no INV_ACK with the txnid follows the
RSPH_ERR that closed the request (``doc/coherent_port.rst``, Error response). This includes a
MEM timeout after the action, whose RSPH_ERR does not wait for the entry's snoop collection.

Timing, with the decision (the fields' write) in cycle t: ``rly_kill_o[k]`` is high from t+1,
so a relay of k whose S1 cycle is t or earlier is sent. S1 always moves on in its own cycle
and the relay output register always leaves in the next (a relay that is sent holds a relay
credit, so its queue has room): the relay is written into the port's relay queue in t+1 at
the latest. The RSPH_ERR is at the head of the port's tracker response queue in t+3 at the
earliest: a response pending and granted by the response selector in t itself (``err_rep``,
or a pending response replaced by the isolation) is in the select stage in t+1, where
``rsp_*`` loads the fields written in t; it is valid on ``rsp_*`` and written into the port's
queue in t+2 and is at its head in t+3. A response made pending in t (``err_new``, an
action's answer, an isolated request closed or owed a line) or released from its hold in t is
granted in t+1 at the earliest and is at the head in t+4. So every relay that is sent is in
the relay queue at least one cycle before its entry's RSPH_ERR reaches the head of the tracker
queue (two for a response made pending in t), where the port's RSP output sends the relays
queued ahead of it first (``doc/units/ingress.rst``, Response output).

Timeout events
--------------

Registered pulses per entry, one cycle after their cause: ``tmo_req_start_o`` (allocation,
victim entries included), ``tmo_req_stop_o`` (free), ``tmo_mem_start_o`` (the entry's
``mr_*`` or ``mw_*`` handshake: its AR, or its write into the memory interface's write
intake, issued), ``tmo_mem_stop_o`` (a ``mw_done_valid_i`` of the entry after which no read
or write of it is outstanding; a read's memory timer is stopped by direct transfer once the
read's line has arrived, before its ``rd_done_valid_i``: ``doc/units/safety.rst``,
Timeouts). ``trk_ent_src_o`` and ``trk_ent_line_o`` are the entries' ``src`` and ``line``
flops, valid while the entry is.

Atomic operations
-----------------

- Operand capture: in the cycle after the T1 of an ATOMIC from the ingress, ``op_valid_o``
  pulses with ``op_trk_o`` (the entry), ``op_port_o`` (``src[3:0]``), ``op_txnid_o``,
  ``op_addr_o`` (the request's byte address, all PA_W bits), ``op_aop_o``, ``op_asize_o`` and
  ``op_slot_o`` (its write-data slot), all registers. One per ATOMIC, never stalled; the
  entry's lookup is taken in its T1, so the record is written (one cycle after ``op_valid_o``,
  ``doc/units/atomic.rst``) before any line of the entry can arrive.
- Done: an ATOMIC's action sets the entry's ``at_wait`` unless it is a full-set miss, is
  answered RSPK_ERR (illegal, or a directory error: no line goes to the atomic unit), or
  takes its line from memory after a memory timeout before the action (``mem_err``: the late
  line is dropped, the action is answered RSPH_ERR); ``at_done_valid_i`` / ``at_done_trk_i`` clears it, and the entry frees only
  when COMP_ACK (and every other condition) and the done are both in, so a later request of
  the line sees the result in the write-back buffer. A done in the cycle of the action still
  counts. (The former bring-up input ``at_en_i``, which let an ATOMIC entry free without its
  done, is removed: the atomic unit is always wired.)
- An ATOMIC's memory read is never masked (Memory-read mask).
- Write-data slot: the atomic unit releases the ATOMIC's operand slot (``op_rel_*``), so an
  action's ``act_wd_drop_i`` for an ATOMIC entry (illegal, or a directory-error answer) sends
  no ``wd_rel_*`` pulse.
- Isolation does not end the done wait (an ATOMIC's line is not dropped by its requester's
  isolation, so it reaches the unit and its done comes; only the old-line return is
  discarded); an error completion (memory or snoop timeout) does only when it drops the line
  (Error completion), as the unit then gets no line. A snoop timeout of an ATOMIC whose
  line comes from memory (rows AT1, AT2), or whose owner's line was committed (AT3, a silent
  sharer), keeps the wait: the line goes to the unit once the collection is finished, and
  the entry frees only after the done, so a later request of the line sees the result.

Memory-read mask
----------------

Direct transfer keeps per coherent port a line space for memory lines
(``doc/units/direct_transfer.rst``) and drives ``dtx_rd_ok_i[p]`` (registered). The tracker
issues a read of coherent requester p (not an ATOMIC's, not an I/O or victim entry's, which
are never masked) only while ``dtx_rd_ok_i[p]`` is 1: the read selector's request of a
port-p entry is masked while the bit is 0, and a T2 read of port p loads ``mr_*`` only while
it is 1 (otherwise it is left to the read selector, ``rd_need``). A masked entry does not stop
other ports' reads (the selector picks among the others), so a requester whose data space is
full holds only its own reads. With the bit tied to 1 the tracker behaves as without the mask.

What the bit must promise: a read is selected (or loaded in T2) in cycle t and handed over
at its ``mr_*`` handshake in t+1 or later; between the two it waits in the read selector's
stage or in ``mr_*``, which hold at most two reads in all. Direct transfer sees the read only
at the handshake and its flag follows one cycle later. So ``dtx_rd_ok_i[p]`` = 1 must mean
room for three more port-p lines than have been handed over: the two that may be waiting and
the one selected in this cycle.

I/O requesters
--------------

A request whose ``src`` has SRC_IO_B set comes from I/O port ``src[3:0]`` (through the I/O
bridge). Its COMP_ACK comes on ``iob_cack_*`` (I/O port q may complete only an entry whose
requester is I/O port q; another is ignored and changes nothing); its response leaves
``rsp_*`` with ``rsp_io_o`` = 1 and is always selectable (the bridge never stalls it; no
coherent port's response credit is counted for it); its write leaves ``mw_*`` with
``mw_io_o`` = 1 and its txnid on ``mw_txnid_o`` (the memory interface reads the line from
the bridge's write slot that the txnid names); a stale Put's write-data release is not sent
for it (the bridge frees its slot at COMP or ERR). EVICT requests also carry SRC_IO_B (port
0); they have no response or write data.

Age order
---------

The tracker keeps the allocation order of its entries coarsely, in age classes
(``ehn_trk_age``). Every entry has a class of 3 bits kept as a thermometer code (bit k set:
the class is above k), so there are 4 classes, 0 the youngest. An allocation sets the new
entry's class to 0. An allocation counter closes an epoch every TRK_DEPTH / 4 allocations
(32 at 128 entries, 4 at 16); at the end of an epoch every entry's class goes up by one (a 1
shifted in), saturating at class 3. So class 3 holds the entries allocated at least three
epochs (96 allocations at 128 entries) ago, and of two entries the one allocated before an
epoch boundary that the other was allocated after has the higher class until both are in
class 3; a free changes nothing. A class is read only while its entry requests, and the
entry's allocation wrote it first, so the class flops have no reset. The allocation is
registered before it writes the classes (its one-hot and the epoch end, one flop per entry
and one more), so the class write enables load from registers and not from the allocation
decision; a new entry's class is written two cycles after its T1, before it can request any
selector.

Cost: 3 flops per entry (384 at 128 entries, 48 at 16), the registered allocation (TRK_DEPTH
flops) and an allocation counter of clog2(TRK_DEPTH / 4) bits.

Selection (``ehn_trk_sel``, woken lookups, reads, writes and responses alike): per class bit
k an OR over the entries of request AND class bit k tells whether a requester above class k
exists (clog2(TRK_DEPTH) levels); an entry is eligible when it requests and has every class
bit that some requester has (a 3-input AND-NOR), which is the oldest requesting class. The
round-robin arbiter ``ehn_rr_arb`` then grants among the eligible entries: two
parallel-prefix lowest-set selects (masked above the last grant, and all) and a 2:1 select,
about clog2(TRK_DEPTH) + 3 levels; the one-hot and the index are registered. In all about 7 +
3 + 10 levels at 128 entries. Per stage about 4 x TRK_DEPTH gates for the classes and 3 x
TRK_DEPTH for the arbiter, and TRK_DEPTH mask flops.

Why classes: reads, writes and responses of different ports share one select stage each,
and round robin over the entry indices alone lets a request that waits in a long queue be
passed by many younger ones (the entry index says nothing of age, since entries are
allocated at the lowest free index); with classes a request that has waited three epochs is
served before every request allocated since, so the wait of a port's oldest request is
bounded by the requests of its class, not by the whole queue. An exact allocation order
would need the age matrix (TRK_DEPTH x (TRK_DEPTH - 1) / 2 flops, 8,128 at 128 entries, and a
TRK_DEPTH x TRK_DEPTH selector per stage) or allocation sequence numbers with a minimum search
of about 55 gate levels (three stages at 500 MHz). The line chains do not need an exact order:
only the chain head of a line is ever woken, so two woken entries are always of different
lines.

Timing
------

Estimates in gate levels against the 15-20 levels of a 2 ns stage at the ASAP7 slow corner:

- CAM (T1): ``in_addr_i`` (an ingress register) fans out to TRK_DEPTH x LINE_W XNORs, a
  34-input AND per entry, AND with ``valid``, into the match register: about 10 levels plus
  the fan-out tree of 128 loads per address bit.
- T2: match register, mask with ``valid`` and not complete (a 10-input AND of flag flops,
  ``snp_wait`` being the tenth term; 9 and 10 inputs both take 4 levels of two-input gates), a
  TRK_DEPTH-input OR (hazard) and the tail AND (one-hot, written directly as the tail's
  ``next`` write enable, no encoder): ``lk_kill_o``, then the ``mr_*`` load decision and the
  entry's ``rd_need`` / ``rd_out`` update. This is the longest path (see Verification).
- Events: N_CCP + N_MEM + 2 one-hot decodes of TRK_W bits, OR, then flag update: about 8
  levels. ``snp_done_i`` is already a vector over the entries and enters the ``snp_wait`` and
  ``rsp_wait`` updates without a decode; the action's "any snoop sent" is an OR over
  ``act_inv_mask_i`` (4 levels at 16 ports) beside the action decode.
- Write selector request: ``wr_need & ~snp_wait``, one gate in front of the selector (the
  response selector already had one, ``rsp_pend & ~rsp_wait``).
- Completion is a register: ``complete`` in cycle t+1 is formed in cycle t from the flags'
  next values (a selection moves a flag from needed to outstanding or from pending to
  selected and does not change the AND, so no selector grant enters it): the event decode,
  flag next value and a 12-input AND (about 12 levels) into one flop per entry. The hazard
  mask, ``lk_kill_o``, the free choice and the wake scatter start from that flop.
- Chain wake (``ehn_trk_wake``): complete & ``has_next``, OR the pending flags, into a
  tree of 2:1 multiplexers (one vector per level) that carries a valid bit and the next pointer
  (clog2(TRK_DEPTH) levels, the lower child first), then one enabled decoder (3 levels) into
  the ``wake`` update: about 12 levels, one decoder and TRK_DEPTH - 1 multiplexers of TRK_W
  bits instead of TRK_DEPTH decoders and TRK_DEPTH OR trees of TRK_DEPTH inputs. The pending
  flags are cleared by a lowest-set select of the same vector. The allocation's free choice
  excludes the heads freeing with a successor and the pending ones (two gates from
  registers).

- Free choice: two priority encoders per kind (request and victim entries) on state that does
  not depend on the allocation: the lowest free entry, and the lowest free entry other than
  the current choice (15 levels at 128); the allocation (``alloc_fire``, which depends on
  ``lk_ready_i``) only selects between them into the register, and the entry index is
  decoded from that register. ``alloc_fire`` loads the entry fields, flags and the
  registered allocation of the age classes, not the classes themselves.
- Decoders (``ehn_trk_dec``): the index split into two fields, each predecoded to a one-hot
  (the enable folded into the high field's), and one AND per output bit: about 3 levels, no
  shifter.
- Field selects: the registered one-hot of a select stage into an AND-OR select
  (``ehn_trk_pick``) of a record of the fields the stage copies, one AND level and a
  TRK_DEPTH-input OR tree (7 levels at 128), into an output register. No indexed
  part-select of a TRK_DEPTH-wide field vector remains on a data path.

Known weaknesses
----------------

- A PutM or PutO whose write times out is answered RSPH_ERR, and its row has already taken
  the requester out of the directory, while the client keeps the line (Error completion).
- An I/O COMP_ACK naming another requester's entry is ignored without a fault event.
- An error completion ends an ATOMIC's done wait only when the entry's line is lost (not
  committed at a MEM timeout of a memory line, or at a SNP timeout of a forward); that direct
  transfer commits the atomic unit's line through ``dtx_cmt_i`` as it commits a requester's
  is its page's statement and is not exercised by a test of this unit. Were a done to come
  after such an end, with the entry since allocated to another ATOMIC, it would end that
  ATOMIC's wait early.
- Within one age class the selection order is round robin over the entry indices, not the
  allocation order (Age order).
- There is no skid register at the request input: ``in_ready_o`` still depends on
  ``lk_ready_i`` (the snoop filter's ready and the snoop unit's space) in the same cycle.
  A bypass skid (``in_ready_o`` = skid register empty, no added latency) is written but not
  in this revision: the tracker unit bench checks ``in_ready_o`` against the statement
  above every cycle, so it changes with the bench.
- An entry whose chain successor is not woken yet is not allocatable. A victim entry that
  frees with a successor is allocatable one cycle later than one without. A request entry
  is not allocatable before its free report anyway (from f+2), and the free report and the
  chain wake both serve the lowest entry first, the wake from the free cycle on; only when
  a lower entry with a successor frees while a higher one is still pending can the pending
  one's wake come after its free report, and then it stays unallocatable a few cycles more.

Not built yet
-------------

- No skid register at the tracker input: ``in_ready_o`` still depends on ``lk_ready_i`` and
  on the woken-lookup register in the same cycle. The free report serves the lowest freed
  entry first whatever its chain-wake state, so an entry can be reported while its successor
  is not woken yet (``wk_busy``) and is then not allocatable for a few cycles; allocation
  takes the lowest free index, not the entry freed longest ago, and the chain wake serves the
  lowest pending head first, not the oldest (an age-class order was tried and taken out: a
  head whose wake then came after its free report was not allocatable while the unit bench's
  reference model, which states the lowest-first order, counts it free). Within the oldest
  age class the full-set wakes serve the lowest index first, so their bound is the age
  classes' (an entry is served before every entry at least one class younger), not a count of
  events.

- Retry with per-port reserved entries is the ingress's (``doc/units/ingress.rst``): it admits
  at most ``TRK_REQ_ENTRIES`` requests, counted back by the free event; the tracker itself
  still holds ``in_ready_o`` low when no request entry is free.
- The counting of Inv-Acks and forwarded data is in the snoop unit; the tracker keeps one
  flag per entry and relies on ``snp_done_i`` coming once per action that sent snoops, at
  least a cycle after the action. A ``snp_done_i`` that breaks this (early, twice, or for an
  entry that sent none) clears or misses a wait silently; the tracker has no fault output for
  it.
- Bound checkers for the tracker's interfaces (``dv/assertions/``) are not written yet; the
  bound checkers there cover the recovery recall (``ehn_trk_again_chk``), the full-set wakes
  (``ehn_trk_wait_chk``: one waiter per set event and per victim wake, one victim turn at a
  time) and the lookup-slot turn (``ehn_trk_turn_chk``: a new request waits for at most one
  woken lookup). The
  snoop-wait properties (a ``snp_done_i`` only for an entry whose wait is set, never in the
  cycle of the action that sets it; no write selected, no held response selected and no free
  while the wait is set) have been written as a checker and run in the smoke run below, but
  are not in ``dv/assertions/``.

Verification
------------

Run on this unit so far (no unit testbench exists yet; tests are written by others from this
page and ``doc/architecture.rst``):

- With the ``sent`` flag, ``dtx_sent_i`` and the atomic wait ended only by a lost line: the
  unit bench (``dv/tests/unit/tracker``, 30 cases, which drives neither ``dtx_cmt_i`` nor
  ``dtx_sent_i`` nor an isolation) passed; the top-level runs are listed in
  ``doc/units/direct_transfer.rst``, Verification.

- Verilator 5.052 ``--lint-only -Wall`` and slang for TRK_DEPTH = 128, N_CCP = 8, N_MEM = 2 and
  for TRK_DEPTH = 16, N_CCP = 2, N_MEM = 1: no warning (the shared include file's
  UNUSEDPARAM is waived inside that file). Run again with the snoop wait.
- Yosys 0.69 ``read_slang``, ``hierarchy``, ``proc``, ``check -assert``, no ``$dlatch``,
  ``scc`` finds no combinational loop, in both configurations. Run again with the snoop wait.
- A smoke run (Icarus, 16 entries), before the snoop wait was added and not repeated since, of
  an allocation with its speculative read at T1+2, a parked GetM woken and looked up again
  without a speculative read, a PutM completing after its write-done with PUT_ACK, a stale
  PutM releasing its write-data slot, and the three-request chain above.
- A smoke run of the snoop wait (Verilator ``--binary --assert``, 16 entries, 2 ports, with the
  snoop-wait checker of Not built yet bound): a GetM upgrade with an Inv whose GRANT leaves at
  a+3 and whose entry stays after its COMP_ACK until ``snp_done_i``, then frees; a PutV with a
  forward, a write and COMP, and a PutS with an Inv and PUT_ACK, both done in one cycle s:
  no write or response before s, the PutV's ``mw_valid_o`` at s+3, the PutS's PUT_ACK at
  s+3, the PutV's COMP at d+3 after its write-done; an illegal action with a forward and
  invalidations that frees without ``snp_done_i``; a PutE's PUT_ACK at a+3 without snoops. All
  expected cycles are those of this page. A second run with a ``snp_done_i`` in the cycle of
  its action makes the checker fail, as it should.
- A generic gate-level depth estimate (Yosys ``synth``, ABC to two-input gates, ``ltp``): 17
  levels at 16 entries, both before and after the snoop wait was added. Before it the longest
  path reported ran from the entry flags through completion, the T2 hazard and ``lk_kill_o``
  into the ``mr_*`` load and ``rd_out``; after it, from the free-entry register through the
  allocation decode and the entries' ``valid`` update into the free choice (equal length). The
  estimate at 128 entries was not run again (it did not finish before): the depth at 128
  entries is not measured. No ASAP7 synthesis or timing of the unit has been run.

Back-invalidation, error answers and free event
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: ``make lint`` (Verilator ``-Wall`` and slang, both shipped configurations; Verible;
``gen_pe_rules.py --check``) and ``make elab`` (both configurations): pass. Edge-pair top-level
tests read_miss, write_back, random_mix, share_mesi, share_moesi, share_mesif, set_pressure,
fwd_gets_latency_idle (7 cycles) and ar_latency_idle (5 cycles): pass. A scratch eviction run
(not committed: 7 lines in each of 2 sets of 4 ways from the MESI port, the RC port on its own
lines of the same sets, loads checked against the test's values, memory after a flush, home
idle at the end) passed in MESI, MOESI and MESIF with 150 evictions in 1,195 actions; a scratch
sharing run on 12 lines in 2 sets passed in MESI and MESIF and failed in MOESI on a client-agent
race (by reading the agent code: an RC store's line self-invalidated by the same port's
acquire before the store applies), not on the home. The
unit benches of the tracker and the snoop filter, written for the previous revision, fail on
the behaviour this revision changes (victim reserve, free-report delay, victim choice over
eligible ways); their models are not updated yet. Not run: soc-cluster simulation, ASAP7
synthesis and timing of the changed units, sby proofs.

Timeout errors, isolation, atomic, read-mask and I/O hooks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: Verilator ``--lint-only -Wall`` of ``ehn_trk`` alone at TRK_DEPTH 16 (N_CCP 2, N_MEM 1,
N_IOP 1) and 128 (N_CCP 8, N_MEM 2, N_IOP 4), ``make lint-edge-pair lint-soc-cluster
lint-format`` and ``make elab-edge-pair``: pass. A scratch development check (Verilator
``--binary``, 16 entries, not committed; its expected values are those of the sections
above, written by the designer, so it is no test of this page) passed six cases: a memory
timeout after a memory-data action answered RSPH_ERR and kept the entry until the late
``rd_done_valid_i``; a parked GetM of an isolated port answered RSPH_ERR without a lookup
when its predecessor freed; a snoop timeout of a forwarding GetS answered RSPH_ERR only after
``snp_done_i``; an ATOMIC with ``at_en_i`` = 1 gave ``op_valid_o`` one cycle after its T1 and
freed only after ``at_done_valid_i``; a read of a port with ``dtx_rd_ok_i`` low waited while
the other port's read went; a memory timeout before the action made the action's answer
RSPH_ERR. The ``tmo_*`` pulses appeared one cycle after allocation, free, ``mr_*`` handshake
and read done. Tests of this behaviour at the unit and the top level are the verification
side's and are not written yet.

Allocation, completion and selection timing rework
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Changed: two free-entry encoders per kind selected by the allocation, ``complete`` registered
from the flags' next values, the age matrix written from a registered allocation,
predecoded decoders, registered one-hot grants with AND-OR field selects, round-robin
selection of reads, writes and responses (the age matrix serves the wake selector only).
The externally visible behaviour is meant to be unchanged except the order in which
reads, writes and responses of different entries are selected. Run on this version: Verilator
``--lint-only -Wall`` of ``ehn_trk`` alone at TRK_DEPTH 16 and 128 (pass); the tracker unit
benches at TRK_DEPTH 16 (``pytest dv/tests/unit/tracker -k trk16``: 14 passed, and
``tb_sf_full_rd_need`` fails as listed); the scratch development check of the hooks above,
whose trace (every lookup, read, response and timeout event with its cycle) was identical to
that of the version before the rework; ``make lint-edge-pair lint-soc-cluster lint-format
elab-edge-pair elab-soc-cluster``: pass; 17 edge-pair top-level tests (``dv/run.py --config
edge-pair`` with ar_latency_idle, fwd_gets_latency_idle, read_miss, write_back, random_mix,
deep_outstanding, set_pressure, race_evict_mesi, reset_traffic, share_mesi, rc_getv_putv,
read_after_write_back, race_putm_fwd_getm, race_inv_upgrade, sf_lookup_rate_top,
mem_read_error, stalled_client): 15 pass, ar_latency_idle 5 cycles and fwd_gets_latency_idle
7 cycles as before, and sf_lookup_rate_top (0.378, as before) and stalled_client fail as the
README lists (these 17 ran on the RTL before its last change, the ATOMIC write-data release
with ``at_en_i``, which ``ehn_top`` ties to 0). The unit benches at TRK_DEPTH 128 on the
final RTL (``-k "trk128 or trk16-tb_parallel or trk16-tb_error"``): 16 passed and
``tb_sf_full_rd_need`` fails as listed. Not run: the other edge-pair top-level tests on this
version, ASAP7 synthesis of the reworked unit to the end (see ``doc/synthesis.rst``). The wake of
one decoder came with the next change (below).

Age classes and chain wake
~~~~~~~~~~~~~~~~~~~~~~~~~~

Changed: the age matrix and its selector replaced by age classes (``ehn_trk_age``) read by all
four select stages (``ehn_trk_sel``, one module); the chain wake of one next pointer per cycle
(``ehn_trk_wake``). Run on this version:
``make lint-edge-pair elab-edge-pair lint-format lint-soc-cluster elab-soc-cluster`` (pass);
the tracker unit benches at TRK_DEPTH 16 and 128 (``pytest dv/tests/unit/tracker -k trk16``
and ``-k trk128``: 14 passed each, ``tb_sf_full_rd_need`` fails as listed), including ``same_cycle`` (two successors woken from one cycle's frees,
re-lookups in f+3 and f+4); a scratch random check of ``ehn_trk_wake`` alone (not committed;
Verilator, 20,000 cycles at 16 and at 128 entries, each cycle's wake compared with the next
pointer of the lowest candidate: no difference). A version with the input skid failed 10 of
the 16-entry benches, every one on the bench's ``in_ready_o`` check (Ordering and Stalls),
which is why the skid is not in this revision. Not run: soc-cluster
simulation, the sby proofs, ASAP7 timing of the unit to the end (``doc/synthesis.rst``).
Edge-pair top-level tests on this version (with the ingress's stall detection,
``doc/units/ingress.rst``): ar_latency_idle (5 cycles), fwd_gets_latency_idle (7 cycles),
read_miss, random_mix, set_pressure, deep_outstanding (the same reads, latencies and shares as
before the change), stalled_client (ratio 0.99), dat_stall_stream (ratio 0.976) and the eight
race tests (race_evict, race_inv_upgrade and race_putm_fwd_getm in their protocol modes): pass.

Recovery recall relook; bring-up input removed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``act_again_i`` and the ``again`` / ``again_go`` flags (Recovery recall) added; ``at_en_i``
removed. Run: Verilator ``-Wall`` of ``ehn_trk`` alone at TRK_DEPTH 16 and 128, ``make lint``
lint-edge-pair and lint-soc-cluster, ``make elab`` for both configurations: pass; the edge-pair
top-level runs listed in doc/units/snoop_filter.rst (Verification status, this revision),
atomic_alu, atomic_held_mesi and atomic_poison among them, with the checker
``ehn_trk_again_chk`` (a recall step only on a valid victim entry, which does not free while it
holds one) bound: pass, the checker fired nothing. No run reached a recall step with sharers
left (edge-pair has one MESI-class port, so its recovery takes one step). Not run: the tracker
unit bench (it drives the removed ``at_en_i``), soc-cluster simulation.

Error completion by what the answer needs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A timeout fails only an answer that needs what timed out (Error completion): a pending GRANT
(GM6) is no longer replaced at a MEM or SNP report, ``mem_err`` fails only DATA from the
timed-out speculative read (``act_mem_err``; a report in the action's own cycle included), the
response fields are rewritten only for an answer that becomes RSPH_ERR, and ``mem_tmo`` clears
when a new read is selected. Run on the previous RTL and on this one, with the same verdicts:

- edge-pair: tmo_holder_mem, fault_mem_tmo, fault_snp_tmo, inj_tmo_mem, inj_tmo_snp,
  safety_mem_tmo_race, safety_tmo_race, safety_snp_tmo_example, mesif_fwd_clean_tmo,
  atomic_err_recover, atomic_err_fence, iso_rsp_burst, safety_isolation, iso_dat_committed,
  iso_atomic_held, iso_comp_ack_held, read_miss, write_back, random_mix, rc_getv_putv,
  atomic_alu, mem_read_error, dir_error_moesi, race_putm_fwd_getm_moesi and share_moesi pass;
  tmo_holder_snp_mesi, tmo_holder_snp_moesi, tmo_holder_snp_mesif, snp_tmo_inv_after_data and
  atomic_o_sharer_tmo skip as listed (one MESI-class port);
- a four-port point with every port MESI-class, 32 entries and a 64-set 4-way filter (not a
  shipped configuration): the same sixteen timeout tests with the four that need several
  MESI-class ports pass, except fault_mem_tmo and safety_snp_tmo_example, which fail on both
  RTLs (safety_snp_tmo_example with the same message; fault_mem_tmo's third injection finds
  an event of the second in the log, MEM_TMO before and MEM_RESP after: by reading the two
  logs, the second injection's GetS met a full set, and its re-lookup's read, slow like the
  first, now times out and is answered RSPH_ERR then instead of at the re-lookup);
- the tracker unit bench (30 cases; it drives no timeout): pass.

On this RTL only, in the four-port point: iso_rsp_burst, safety_isolation, iso_dat_committed,
iso_atomic_held, iso_comp_ack_held, iso_dat_beat0_held, iso_release_mesif_fwd, read_miss,
write_back, random_mix, random_mix_shared, share_moesi, race_putm_fwd_getm_moesi,
race_inv_upgrade, dir_error_moesi, atomic_dir_o_sharer, atomic_held_moesi and
race_evict_moesi pass. Two scratch checks (not committed) ran on both RTLs there. GM6: in
MOESI, port 0 holds a line in O and port 1 in S; port 0 holds its RSP link for 900 cycles
behind the PUT_ACKs of four PutE and then sends GetM of the line, with memory slow on it
(HN_TMO_MEM 200) or port 1 silent for it (HN_TMO_SNP 256): before, RSPH_ERR, the client
kept O and its PutO was answered RSPH_ERR with CCP_ILLEGAL; now GRANT M, MEM_TMO and MEM_RESP
or SNP_TMO logged, and its PutM answered PUT_ACK without a fault. Full set: a GetS of a fifth
line of a set whose victim's holder holds its SNP link for 900 cycles, HN_TMO_MEM 100, the
line's first read slow: before, RSPH_ERR and then DATA for the one txnid, and MEM_RESP
counted twice; now DATA only, MEM_TMO and MEM_RESP once each. ``make lint CONFIG=edge-pair``:
pass. Not run: soc-cluster, ``make elab``, the proofs, gate depth or timing of the changed
paths (``tmo_mem_vec_i`` now reaches the action's response and completion flags through one
more AND-OR term); no committed test reaches GM6 at a timeout or the full-set case.

Relays after an RSPH_ERR
~~~~~~~~~~~~~~~~~~~~~~~~

``ans_err`` is set by every RSPH_ERR of the entry, from the term that writes the response
fields (Relays after an RSPH_ERR), where a flag set only by the isolation's RSPH_ERR was
before. Run: Verible's format check of ``ehn_trk_entry``, ``ehn_trk``, ``ehn_snp`` and
``ehn_snp_rly`` and ``make lint CONFIG=edge-pair``: pass; the tracker unit bench (30 cases,
which drives no timeout and no isolation; its error case checks the RSPH_ERR of an action's
RSPK_ERR, now written by the same term): pass. In edge-pair and in a four-port point with
every port MESI-class, 32 entries and a 64-set 4-way filter (not a shipped configuration),
fixed seeds, bound checkers on:
iso_getm_relay, iso_getm_relay_rsp_stop, iso_atomic_held, iso_dat_committed, iso_rsp_burst,
iso_comp_ack_held, iso_dat_beat0_held, iso_dat_beat1_held, iso_release_mesif_fwd,
safety_isolation, safety_iso_sw_hw, err_grant_mem_moesi, err_grant_snp_moesi,
err_grant_mem_early_moesi, err_grant_snp_late_moesi, dat_stall_mem_tmo, dir_error_mesi,
dir_error_moesi, dir_error_mesif, dir_error_other_mesi, dir_error_other_moesi,
dir_error_hit_mesi, dir_error_hit_moesi, dir_error_tag, fault_dir_state, inj_dir_state,
inj_tmo_mem, inj_tmo_snp, fault_snp_tmo, snp_tmo_inv_after_data, tmo_holder_mem,
tmo_holder_snp_mesi, tmo_holder_snp_moesi, mesif_fwd_clean_tmo, atomic_snp_stall_mem_tmo,
atomic_o_sharer_tmo, atomic_dir_o_sharer, atomic_err_recover, atomic_err_fence,
safety_mem_tmo_race, safety_tmo_race, mem_read_error, mem_bresp_lost_poison, ingress_errors,
race_inv_upgrade, random_mix and read_miss pass, or skip in edge-pair as their known-issue
lines say (one MESI-class port); fault_mem_tmo and safety_snp_tmo_example pass in edge-pair;
at the four-port point fault_mem_tmo, safety_snp_tmo_example and fault_iso_auto fail, and
fault_iso_auto fails in edge-pair as its known-issue line says, each with the same messages
and figures on the RTL before the change (run on both). A scratch check in the four-port
point (not committed: the tests of this behaviour are written by others from this page),
MESI: two ports share a line, HN_TMO_MEM 200, memory reads answered in 400 to 450 cycles,
one sharer's SNP link held not ready for 1,000 cycles, a GetM of the line from a third port
(cycle 425): the other sharer's INV_ACK is relayed at 440 and the MEM_TMO's RSPH_ERR is sent
at 662; before the change the held sharer's Inv-Ack was relayed at 1,432 with the closed
txnid, now it is dropped. Not run: soc-cluster, ``make elab``, the proofs, gate depth or
timing of the changed paths (the response fields' RSPH_ERR select takes the action's RSPK_ERR
through one more AND-OR term); the isolation and snoop-timeout cases, whose RSPH_ERR can meet
relays already in the port's relay queue, depend on the response output's order
(``doc/units/ingress.rst``, Response output) and were not run with this change alone; with
both, the tests of ``doc/test_plan.rst``, No INV_ACK after the RSPH_ERR that closed its
request, ran on the integrated RTL (results there).
