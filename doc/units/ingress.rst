Ingress and retry
=================

The ingress unit (``rtl/ingress``) takes the coherent ports' requests and write data, admits
one request per cycle to the tracker, answers RETRY for a request that has no tracker entry and
later grants the credit it is resent with, answers ERR for a request it drops, holds each
request's write data until the memory interface has copied it, and carries the client-to-home
and home-to-client response links. It recovers on its own from every link error: a request
or line that waits past a programmed bound for its partner is retired, a credit that is not
used within a programmed window is reclaimed, and isolation or a per-port soft reset returns
the port's ingress state to its reset value (section "Recovery"). Boundaries and interface
signals are fixed in ``doc/architecture.rst``; field widths, encodings and the client rules
(retry and credit, error response, write data) in ``doc/coherent_port.rst``.

=======================  ================================================================
Module                   Function
=======================  ================================================================
``ehn_ingress``          Per-port front ends, the weighted round-robin arbiter, the
                         admitted-request register, the two write-data slot read ports and
                         the release decode, the per-port ingress responses, fault outputs.
``ehn_ing_req_q``        One port's REQ front end: parity, opcode and credit check, the
                         four-entry request queue (dropped requests enter it marked).
``ehn_ing_head``         One port's queue head: pairing with its write data by txnid,
                         eligibility for admission, retirement with RETRY or ERR.
``ehn_ing_crd``          Admission and credit accounting: per-port entry counts, reserved
                         entries, the shared pool and its Put reserve, retried-request and
                         credit counts, the credit grant.
``ehn_ing_wdata``        One port's client-to-home DAT intake: ``CCP_WD_SLOTS`` write-data
                         slots with their txnid and two read ports, the completed-slot queue, the
                         snoop-data register.
``ehn_ccp_rsp_in``       Client-to-home RSP intake (completions, snoop answers).
``ehn_ccp_rsp_out``      Home-to-client RSP output: port decode of the tracker's responses
                         and the snoop unit's relayed Inv-Acks, one ``ehn_ccp_rsp_port``
                         per port, response credits returned to the tracker.
``ehn_ccp_rsp_port``     One port's RSP output: a queue per source (tracker, relays,
                         ingress), a round-robin merge held while the link stalls, a
                         tracker RSPH_ERR held behind the relays queued before it, parity.
=======================  ================================================================

Signal names carry the unit prefix of their block (``ing_``, ``hd_``, ``crd_``, ``wd_``,
``arb_``, ``crsp_``, ``rspo_``); ``_s0`` marks logic of the REQ or DAT handshake cycle, ``_s1``
the queue-head and arbitration cycle, ``_q`` / ``_d`` a register and its next value.

Configuration
-------------

================  =========================================================================
Parameter         Meaning
================  =========================================================================
``N_CCP``         coherent ports, 1 to 16 (``ehn_ingress``, ``ehn_ing_crd``,
                  ``ehn_ccp_rsp_in``, ``ehn_ccp_rsp_out``)
``PA_W``          physical address width, 32 to 52 (``ehn_ingress``, ``ehn_ing_req_q``)
``TRK_DEPTH``     tracker entries, power of 2 from 8 to 128 (``ehn_ccp_rsp_in``)
``REQ_ENTRIES``   tracker entries that hold requests: TRK_DEPTH minus the entries the tracker
                  keeps for victim lines (``doc/units/tracker.rst``); ``ehn_top`` passes it
                  (``ehn_ingress``, ``ehn_ing_crd``)
================  =========================================================================

Derived sizes of the admission accounting (localparams of ``ehn_ing_crd``):

=================  ===========================================  ===========  =========
Name               Value                                        soc-cluster  edge-pair
=================  ===========================================  ===========  =========
``RSV_PORT``       max(1, REQ_ENTRIES / (4 * N_CCP)): entries     3            1
                   reserved per port
``SHR``            REQ_ENTRIES - N_CCP * RSV_PORT: shared pool    100          12
``RSV_PUT``        max(1, REQ_ENTRIES / 32): last pool entries    3            1
                   that only Put-class requests take
=================  ===========================================  ===========  =========

(REQ_ENTRIES = 124 in soc-cluster and 14 in edge-pair: the tracker keeps max(2, TRK_DEPTH / 32)
entries for victim lines; ``ehn_top`` computes ``TRK_REQ_ENTRIES`` with the tracker's formula.
The values follow REQ_ENTRIES.) Each module checks its parameters at elaboration;
``ehn_ing_crd`` requires ``SHR >= RSV_PUT + 1``, so TRK_DEPTH must leave at least ``N_CCP + 2``
request entries. Fixed
sizes (localparams): request queue depth 4 per port, ``CCP_WD_SLOTS`` = 4 write-data slots per
port, completed-slot queue depth 4, response queues per port: ``CCP_HRSP_Q_DEPTH`` = 4 each for
the tracker's responses, the relays and the ingress responses.

Run-time configuration, from the register block (registered there):

- ``cfg_en_i`` (HN_CTRL.EN): with 0, ``ccp_req_ready_o`` is low on every port and no new
  request enters a queue; requests stay at the client. Requests already queued still drain
  (admitted, retried or answered ERR). HN_STATUS.IDLE reflects the tracker only: a request
  still in an ingress queue (for example a PutM waiting for its data) is not seen there, so
  IDLE read right after clearing EN can be high while a queued request is still to be
  admitted. The I/O bridge request, which has no queue in the ingress, is not granted while
  EN is 0. DAT and RSP are not gated (responses and data must always drain). Credits are
  still granted while EN is 0; the credited resends wait at the client until EN is 1.
- ``cfg_port_class_i`` (HN_PORTCFGn.CLASS): sent as ``req_class_o`` with each request of
  port n. The I/O bridge's requests carry ``CLASS_RC``.
- ``cfg_port_weight_i`` (HN_PORTCFGn.WEIGHT): arbitration weight of port n, for admission and
  for the credit grant; 0 acts as 1. The I/O bridge requester has weight 1.
- ``cfg_tmo_ing_i`` (HN_TMO_ING.PERIOD, 16 bits, reset value 1024): the ingress time base in
  cycles. It sets both the pairing bound and the credit reclaim window (section "Recovery");
  0 stops the time base, and with it every ingress timeout and the credit reclaim (isolation
  and the soft reset still clear the port).

Ports
-----

``ehn_ingress``

===========================  ========  =========================================================
Group                        Dir       Meaning
===========================  ========  =========================================================
``ccp_req_*``                in        REQ links of all ports (``doc/coherent_port.rst``), with
                                       ``ccp_req_crd_i``
``ccp_cdat_*``               in        client-to-home DAT links of all ports
``snp_dat_*``                out       per-port snoop data (SNP_CLEAN / SNP_DIRTY beats),
                                       valid/ready; fields opcode, hid (the cdat id), beat,
                                       data, poison
``iob_req_*``                in        the I/O bridge request: src (bit SRC_IO_B set), opcode,
                                       txnid, addr; valid/ready
``req_*``                    out       the admitted request to the tracker, registered
``trk_free_valid_i``,        in        the tracker's free event: one pulse per freed request
``trk_free_src_i``                     entry (victim entries excluded), at most one per cycle
``irsp_*``                   out       per-port ingress responses (RETRY, CREDIT, ERR) to
                                       ``ehn_ccp_rsp_out``: ``irsp_valid_o`` [N_CCP],
                                       ``irsp_ready_i`` [N_CCP] (registered "queue not full"),
                                       ``irsp_room2_i`` [N_CCP] (at least two free entries),
                                       ``irsp_opcode_o`` [N_CCP*3], ``irsp_txnid_o`` [N_CCP*6],
                                       ``irsp_class_o`` [N_CCP] (credit class)
``wd_rd_port_i``,            in        write-data slot select (memory interface)
``wd_rd_slot_i``
``wd_rd_data_o``,            out       the selected slot: 512 data bits, 64 byte enables,
``wd_rd_be_o``,                        poison; combinational from the select
``wd_rd_poison_o``
``wd_rel_mi_*``              in        slot release from the memory interface (data copied)
``wd_rel_trk_*``             in        slot release from the tracker (stale Put, ERR)
``op_wd_port_i``,            in        second write-data slot select (the atomic unit's
``op_wd_slot_i``                       operand capture, ``doc/units/atomic.rst``)
``op_wd_data_o``,            out       the selected slot: 512 data bits and poison (no byte
``op_wd_poison_o``                     enables); combinational from the select
``op_rel_*``                 in        slot release from the atomic unit (operand copied):
                                       ``op_rel_valid_i``, ``op_rel_port_i``,
                                       ``op_rel_slot_i``, an event
``cfg_*``                    in        configuration, above
``flt_parity_o``,            out       one-cycle fault events, OR over ports, registered
``flt_illegal_o``                      (HN_FLT_STATUS)
``flt_req_parity_o``,        out       per-port fault events, registered, bit n = port n:
``flt_req_illegal_o``,                 REQ parity; REQ illegal opcode or aop, or credit
``flt_dat_parity_o``,                  misuse; DAT parity; DAT rule break or write data that
``flt_dat_illegal_o``                  matches no request. For the safety manager.
``iso_i``                    in        [N_CCP] HN_ISO (level): the port is fenced and flushed
                                       (section "Recovery")
``port_srst_i``              in        [N_CCP] one-cycle pulse: soft reset of port n's ingress
                                       state (a register write, HN_PORTRST bit n)
``irsp_empty_i``             in        [N_CCP] registered: port n's ingress response queue
                                       is empty (from ``ehn_ccp_rsp_out``)
``ing_flt_tmo_o``            out       [N_CCP] registered pulse, source CCP_TMO (10): a head,
                                       completed line or open line of port n retired past
                                       its bound, or port n's credits reclaimed
``ing_crd_busy_o``           out       [N_CCP] registered level: port n holds credits,
                                       retried requests or entries still to give back
                                       (HN_CRD_STATUS bit n)
``ing_idle_o``               out       registered level: no ingress state held in any port
                                       (section "Recovery", Idle); for HN_STATUS.IDLE
``inj_ccp_par_i``            in        [N_CCP] HN_ERRINJ CCP_PAR (level): the port's next
                                       request is taken as a parity error
``inj_done_o``               out       [N_CCP] registered pulse: the injection was applied to a
                                       request of port n (in the cycle after its handshake)
===========================  ========  =========================================================

``ehn_ccp_rsp_in``: ``ccp_crsp_*`` in; ``comp_valid_o`` [N_CCP] and ``comp_trk_o``
[N_CCP*TRK_W] to the tracker; ``snp_rsp_valid_o`` [N_CCP], ``snp_rsp_opcode_o``
[N_CCP*3] and ``snp_rsp_trk_o`` [N_CCP*TRK_W] to snoop collection; ``flt_parity_o``,
``flt_illegal_o`` (OR over ports) and ``flt_crsp_parity_o`` [N_CCP], ``flt_crsp_illegal_o``
[N_CCP] (per port). Every output but the ready is a registered one-cycle event.

``ehn_ccp_rsp_out`` also drives ``irsp_empty_o`` [N_CCP] (registered: port n's ingress
response queue is empty) to ``ehn_ingress``.

``ehn_ccp_rsp_out``: ``rsp_*`` in from the tracker (valid/ready; ``rsp_port_i`` names the
port; opcode, txnid, hid, grant, ack count) and ``rsp_crd_ret_o`` [N_CCP] back to it (a
registered pulse per response that left port n's tracker queue); ``rly_*`` in from snoop
collection (valid/ready; ``rly_port_i``, ``rly_txnid_i``, ``rly_hid_i``: a relayed Inv-Ack,
sent as RSPH_INV_ACK with that txnid, hid 0, grant 0 and ack count 0; ``rly_hid_i`` is not
sent) and ``rly_crd_ret_o``
[N_CCP] back to it (a registered pulse per relay that left port n's relay queue); ``irsp_*`` in from
``ehn_ingress`` (per port, above; sent with hid 0, ack count 0 and the class as ``grant``);
``ccp_hrsp_*`` out to every port.

Pipelining and Latency
----------------------

Cycle 0 is the cycle of a REQ handshake. The admitted-request path has exactly these stages
(doc/architecture.rst, pipeline of a request, cycles 0 to 2); no stage may be added to it.

=====  =====================================================================================
Cycle  Admitted-request path
=====  =====================================================================================
0      REQ handshake. Parity over {opcode, txnid, addr, aop, asize, crd}, the opcode, the
       aop of an ATOMIC and a credit (``crd`` = 1) against the port's outstanding credits are
       checked on the link. The request is written into the port's queue with ``has_data``
       (PutM, PutO, PutV, Atomic), ``is_put`` (Put class), ``crd`` (a credit was used) and
       ``err`` (dropped: bad parity, illegal opcode, ATOMIC with an illegal aop, or no
       credit).
1      The request is the queue head (``ehn_ing_head``). It is eligible when it is not
       ``err``, its data is paired (requests with data, below) and it is credited or its
       port may take an entry for its class (``ehn_ing_crd``, below). The weighted
       round-robin arbiter (``ehn_wrr_arb``) grants one of the N_CCP eligible heads and the
       I/O bridge request; an AND-OR select over the one-hot grant forms the payload, which
       is loaded into the output register (``ehn_pipe_reg``). The granted head, and its
       completed slot if it has data, are popped. A head that may not be admitted is retired
       instead, beside the arbiter: RETRY (or ERR for an ``err`` head) is written into the
       port's ingress response queue and the head is popped without a grant.
2      ``req_valid_o`` is high with the payload; it stays, unchanged, until ``req_ready_i``.
=====  =====================================================================================

When the output register is full and its request is not taken, the request offered to it is
held: a registered hold flag and grant make the held requester the arbiter's only requester
until it is taken, so the offer (valid and every payload field, ``req_wslot`` included) does
not change while stalled and the arbiter's turn stays with it (a higher-priority head arriving
meanwhile waits). The held head cannot leave its queue and is not retired, so it stays
eligible. ``req_wslot`` is the paired slot for a request with data and 0 for one without, so
it does not follow the completed-slot queue while a request without data is held.

Parity is checked in cycle 0, before the queue write, rather than at the queue head; the
latency is the same.

Throughput: the output register loads in every cycle in which it is empty or its request
leaves (``in_ready = !req_valid_o | req_ready_i``), so with ``req_ready_i`` high one request
is admitted per cycle while any port has an eligible head, with one port or several active.
Each port's queue takes one request per cycle while it is not full; its ``in_ready`` is the
registered "not full", so a full queue takes nothing in the cycle its head leaves and takes
the next request one cycle later (the queue then settles at three entries and still moves
one request per cycle). Each port retires at most one head per cycle (RETRY or ERR), in
parallel with other ports and with the admission.

Other latencies:

- Write-data pairing: a request with data is eligible (or retired) from the cycle after both
  it is the queue head and its line is the oldest completed one of the port (the id compare
  is registered), so a PutM whose data is complete is admitted one cycle later than a request
  without data (REQ in cycle 0, output register in cycle 3).
- DAT: a WR_DATA beat 1 taken in cycle t completes its slot; the slot index is at the head of
  the completed-slot queue in t+1.
- RETRY or ERR: retired in cycle 1, in the port's ingress queue at the end of it, on
  ``ccp_hrsp_valid_o`` from cycle 2 when that port's output has nothing else to send.
- CREDIT: a tracker free event in cycle f changes the counts at the end of f; the flags of
  f+1 show the entry, the credit is decided in f+1, written into the ingress queue in f+2 and
  on the link from f+3. A client that resends in the next cycle has its request in the
  REQ queue in f+4 and in the tracker (T1) in f+6: the freed entry (free event two cycles after
  the entry frees) is idle for about eight cycles.
- Snoop data: a beat taken in t is on ``snp_dat_valid_o`` in t+1.
- Slot read: combinational from ``wd_rd_port_i`` / ``wd_rd_slot_i`` (AND-OR over the ports,
  2:1 per port). The memory interface registers the select. The second read port
  (``op_wd_*``) is the same structure with its own select, which the atomic unit takes from the
  tracker's registered capture event; both ports may read any slots in one cycle.
- Slot release: a release in cycle t frees the slot for a beat 0 from cycle t+1.
- ``ehn_ccp_rsp_in``: handshake in t, ``comp_valid_o`` / ``snp_rsp_valid_o`` in t+1.
- ``ehn_ccp_rsp_out``: a response, relay or ingress response written in t is on
  ``ccp_hrsp_valid_o`` in t+1 when that port's output sends nothing else then; its parity bit
  is computed after the merge (an XOR tree of 24 bits).
- RSPH_ERR from the tracker: one that becomes the tracker queue's head in cycle h with R
  relays ahead of it (Response output) is offered to the merge from the cycle after the last
  of them leaves, in h when R = 0. On a link that is always ready and with the ingress queue
  empty it is on the link in h+R; otherwise it waits at most 2R + 2 transfers of the port
  (each relay ahead may alternate with an ingress response, and once offered it waits for at
  most two other transfers of the round robin), and longer only while the link stalls.
- Fault outputs: one cycle after the handshake of the offending transfer (after the pairing
  compare for write data that matches no request).

Timing: the longest stage is cycle 1 (queue-head read select, eligibility with the registered
admission flags and pairing, the arbiter's prefix select, the 62-bit AND-OR payload select over
N_CCP + 1 requesters, the output register's load enable), and the ``req_ready_i`` path into the
queue and arbiter pointer updates. A generic gate-level depth count (Yosys ``synth``, ABC to
two-input gates and multiplexers, ``ltp``; N_CCP = 16, REQ_ENTRIES = 112) gives 38 levels for
the longest path of ``ehn_ingress``, from a pending-consumption register of ``ehn_ing_crd``
through the eligibility and the weighted round-robin arbiter into the arbiter's turn counter;
the same count gives 33 for the ingress before retry (from a queue read pointer, same end). The
accounting's own next-state paths are shorter (the free event arrives as a register, the
give-back choice reads registers, the pool count changes through one adder with a delta of -1 to
+2, its flags are compares with constants). None of it has been timed in ASAP7.

Admission, retry and credit
---------------------------

``ehn_ing_crd`` counts, per port, the entries ``cnt[n]`` the port holds: its requests in the
tracker (from the admission to the tracker's free event), credits granted to it and not yet
used, and entries of dropped credited requests not yet given back. The shared-pool use is
``shr = sum over n of max(0, cnt[n] - RSV_PORT)``, kept as a counter updated by the same events.
A request of port n may take an entry when

- its port has no retried request still waiting for a credit (``rty_get[n]`` and
  ``rty_put[n]`` zero), and
- ``cnt[n] < RSV_PORT`` (one of its reserved entries), or the pool has an entry for its class
  and no port is a live waiter of that class: ``shr < SHR`` for a Put-class request,
  ``shr < SHR - RSV_PUT`` for a Get-class one.

A port is a live waiter of a class (``live_get[n]``, ``live_put[n]``, registered) when it has
retried requests of that class waiting and could be granted a credit soon: it holds fewer
than ``CRD_OUT_MAX`` unused credits, its ingress response queue has two free entries, and it
is neither reclaiming credits nor being cleared (section "Recovery"). Only live waiters hold
off the other ports' pool admissions, so a port whose client stopped resending (its credits
at the cap), stopped taking RSP (no room for a CREDIT) or is isolated never blocks direct pool
admission of the others. A credit candidate of a class is always a live waiter of it (the
candidate condition below reads the same registers), so a pool admission and a pool credit
of one class are still never decided in one cycle.

Gets therefore never take the last RSV_PUT pool entries: when every entry is held by Gets that
wait (for example for a silent snoop target), the Put reserve is still free, and Puts, which
complete on their own, keep flowing. Per-port reserves mean no port starves: a port below its
reservation is always admitted or credited next.

Stall detection. Per port a saturating timer counts the cycles since the tracker last freed
one of the port's entries (9 bits: it saturates at 511; reset by the port's free event and at
reset). A port whose timer is saturated and that holds at least its reservation
(``cnt[n] >= RSV_PORT``) is stalled. A stalled port is not a candidate for a Get-class credit
from the pool while some port that is not stalled has a retried Get-class request waiting
(a registered flag); its reserved entries, its Put-class requests and the admission rule
above are not affected. So a client that stops taking DAT, RSP or SNP, whose entries
therefore stop freeing, does not take the pool entries that the other ports' traffic frees:
it keeps its reservation and what it held when it stopped. When every waiting port is
stalled (for example all ports starting from idle), the credit grant is as without the rule.
The flags are registers (from the next-state timer and count) and only remove candidates,
so the exact-admission argument below is unchanged. Measured in edge-pair dat_stall_stream:
without the rule the stopped port's fourth read took a pool entry by credit and the streaming
port kept 9 entries for its 10 threads (by reasoning; rate ratio 0.882 measured); with it the
stopped port keeps 3 (by reasoning) and the measured ratio is 0.976.

Events and their effect on the counters:

==========================  ===============================================================
Event                       Effect
==========================  ===============================================================
admission offer (the first  ``cnt[n]`` + 1 (not for a credited request: its credit was
cycle a head of port n is   counted at the grant); the I/O bridge's requests are not
offered to the output       counted (see below)
register)
RETRY of a head             ``rty_get[n]`` or ``rty_put[n]`` + 1
credit grant to port n      ``cnt[n]`` + 1, ``rty_<class>[n]`` - 1, ``crd_<class>[n]`` + 1
credited request taken      ``crd_<class>[n]`` - 1
(cycle 0)
credited request dropped    ``crd_<class>[n]`` - 1 (the class its received opcode names)
at ingress                  and the entry is given back: ``rel[n]`` + 1, later ``cnt[n]`` - 1
credited head retired       the entry is given back: ``rel[n]`` + 1 (its credit was used
without admission (ERR by   in cycle 0)
the bound or the clear)
credit reclaimed (window    ``crd_<class>[n]`` - 1 and ``rel[n]`` + 1, one credit per cycle,
or clear)                   Put class first, in a cycle without a credited request of the
                            port in cycle 0
port cleared (isolation or  ``rty_get[n]`` and ``rty_put[n]`` set to 0 (the retried
soft reset)                 requests are not entries)
tracker free event          ``cnt[src]`` - 1 in the cycle of the event (a register at the
                            tracker); in a cycle without one, the lowest port with
                            ``rel[n]`` > 0 gives one entry back
==========================  ===============================================================

Credit grant: a live waiter of a class with an entry it may take for that class (its
reservation, or the pool rule above) is a candidate; ``ehn_wrr_arb`` with the ports'
HN_PORTCFGn.WEIGHT weights picks one per cycle, Put class before Get class within the port. A
candidate also needs two free entries in its ingress response queue and fewer than
``CRD_OUT_MAX`` (4) credits granted and not yet used, and a port that was granted a credit in the
previous cycle is not a candidate (its counts are not yet updated). The cap bounds what a client
that stops resending can hold: its reservation and four credits, not the pool. The grant is
registered; in the next cycle the CREDIT is written into the port's ingress queue (it takes
priority over that port's retirement in that cycle) and the counters are updated.

Registered accounting, exact admission. Every counter and every flag the eligibility reads is a
register; the events of a cycle change the counters one cycle later (the admission offer and the
credit grant are registered first, so the arbiter's grant does not run into the counters). In
any cycle at most two consumptions are not yet in the counters: the offer and the credit of the
previous cycle. The flags are registered in variants for zero, one and two such pending
consumptions (``shr`` against ``LIMIT - 1 - k``; ``cnt[n]`` against ``RSV_PORT - 1`` and
``RSV_PORT - 2``), and the pending registers select the variant. Two consumptions decided in one
cycle never share a last entry: an offer and a credit never go to one port (an offer needs the
port to have no retried request waiting, a credit needs one), and never take pool entries of
one class (a pool admission of a class needs no port to wait for a credit of that class); a
Get-class and a Put-class consumption together fit because ``RSV_PUT >= 1``. Frees are applied a
cycle late, which only delays an admission. So the ingress never admits more than REQ_ENTRIES
coherent requests and a credited request is always admitted once the tracker has an entry.

The I/O bridge's requests are outside this accounting: the bridge cannot take RETRY, so its
request is granted whenever it is valid (and HN_CTRL.EN is 1), and its entries are not
counted in ``cnt`` or ``shr``. The tracker's ``in_ready`` (a free request entry) is what stops
it and, while I/O requests hold entries the accounting believes free, also stops an admitted
coherent request in the output register, and with it all ports' admissions, until an entry
frees. Nothing is lost or overcommitted (the tracker never takes a request without a free
entry, and I/O entries complete without any AXI master's help: a GetV when its line is in the
bridge, a PutV when its data is in the write-back buffer), but the per-port reserves no longer
guarantee a coherent port an entry while the bridge holds many: a bridge port can hold up to
IOB_RD_SLOTS + IOB_WR_SLOTS entries (40 by default), more than edge-pair's 14 request entries.
Counting the bridge as one more requester with its own reserve is not built.

A request sent with a credit is eligible without the admission check. A head that is neither
eligible nor ``err`` (no entry for it) is retired with RETRY once its data, if any, is paired
(the data is discarded), while the port's ingress response queue has room, the head is not
held, and no CREDIT is written to that port in the cycle.

Write-data pairing
------------------

``ehn_ing_wdata`` records the id of each line at its beat 0. The completed-slot queue keeps the
completion order; its head's slot index and id are offered to ``ehn_ing_head``. In every cycle
the head compares the id with the txnid of its queue head when that request has data, and
registers the result (pair match or mismatch) when neither head moves in that cycle:

- match: the request is eligible (or is retired: RETRY or ERR, the slot released unwritten);
- mismatch: the completed line belongs to no request the port holds (ordering rule 5 of
  ``doc/coherent_port.rst``); it is popped and released unwritten and the port's
  ``flt_dat_illegal`` pulses. The request waits for its own line.

The pairing is by the client's order and checked by id, so a dropped request's line (which
reaches the queue head as an ``err`` entry and is paired like any other) is discarded by id,
and a line whose request was lost is discarded when the next request with data reaches the
head. A line that is never followed by a request with data is retired by the pairing bound
(section "Recovery"). A head whose request failed its parity check (its txnid is not
trusted) is paired by order alone: the oldest completed line is taken as its line whatever
its id, so a corrupt txnid does not turn the port's later lines into orphans.

Recovery
--------

Every piece of ingress state that a link error or a silent client can leave behind has a
path back to its reset value without a reset of the block: a bound on each wait for a
partner, a window on each credit, and a per-port clear.

Time base. One prescaler in ``ehn_ingress`` counts core cycles and pulses a tick every
``P`` = ``cfg_tmo_ing_i`` (HN_TMO_ING.PERIOD, reset value 1024) cycles; P = 0 gives no tick.
Each timed wait below has a 2-bit age that is cleared when the wait starts or ends, advances
by one on each tick while the wait goes on and is not on hold, and retires the waiter when it
reaches 3. So a waiter is retired after between 2P and 3P counted cycles (2,048 to 3,072 at the
reset value), plus at most the cycles its answer waits for room in the port's ingress response
queue. Each retirement pulses ``ing_flt_tmo_o[n]`` once (source CCP_TMO, PORT = n; no other
field of the record is supplied).

===========================  ==============================  ================================
Wait (per port)              Hold (age not advanced)         Retirement
===========================  ==============================  ================================
Queue head with data whose   a beat waits on the port's DAT  ERR with the head's txnid,
line has not completed       link (valid and not ready)      without its line; a credited
(``hd_age``)                                                 head's entry given back
Completed line with no       the port's REQ link offers a    line released unwritten; ERR
request: the port's request  request                         with its id when its beat 0
queue is empty                                               had good control parity,
(``cs_age``)                                                 otherwise no answer
Open line: beat 0 taken,     a beat waits on the port's DAT  slot released, fill state
beat 1 not (``wd_fill_age``) link                            cleared; no answer (the head
                                                             it belongs to has its own
                                                             bound)
Unused credits: the port     the port's ingress response     every credit of the port
holds at least one credit    queue is not empty (a CREDIT    reclaimed, one per cycle, its
and has used none since the  may not have reached the        entry given back; the port is
age was cleared              client yet)                     no credit candidate until done
(``crd_age``)
===========================  ==============================  ================================

The credit age is cleared when the port uses a credit (a resend taken in cycle 0) or holds
none; a steady stream of resends keeps it at zero. After the reclaim the port is a credit
candidate again and its remaining retried requests are credited anew; a client that never
resends has its retried-request count worked down by the grants (each CREDIT takes one), so
its ingress accounting returns to zero within 64 / CRD_OUT_MAX windows. A resend that arrives
after its credit was reclaimed carries ``crd`` = 1 without a credit: it is answered ERR and
reported CCP_ILLEGAL (``doc/coherent_port.rst``, Retry and credit, gives the client its
window).

The holds keep a wait from being timed while its partner is on its way but held up by the
home itself: snoop data ahead of a WR_DATA beat on the DAT link waits for the direct-transfer
unit, and a request stays on the REQ link while the port's queue is full. Neither hold lasts
without bound unless another unit's own timeout fails.

Port clear. ``iso_i[n]`` (a level) and ``port_srst_i[n]`` (a pulse, which sets a per-port
soft-reset flag) clear port n. While the port is cleared:

- REQ: under isolation every request taken is fenced (answered ERR at the queue head, no
  fault event); under the soft reset ``ccp_req_ready_o[n]`` is low.
- Queue heads: retired with ERR (their txnid), one per cycle, without waiting for their line;
  a credited head's entry is given back. The head held at the output register is not retired:
  it is admitted, and the tracker answers it (``doc/units/tracker.rst``, Isolation).
- Write data: completed lines are released unwritten, one per cycle, without an answer; an
  open line is abandoned (its slot freed); WR_DATA beats taken meanwhile are dropped without
  a fault event. Slots of admitted requests stay busy until their unit releases them.
- Credits: reclaimed one per cycle (entries given back); retried-request counts set to zero;
  the port is no credit candidate and no live waiter. The pairing and credit ages are
  cleared.
- Snoop data and the home-to-client response queues keep flowing.

The soft-reset flag falls in the first cycle in which the port holds no head, no completed or
open line and no credit, retried request or entry to give back (``ing_crd_busy_o[n]`` low):
with four queue entries, four lines and four credits this takes at most about 12 cycles while
the port's ingress response queue takes the ERR answers. Requests of the port in the tracker are
not the ingress's: they complete, or the tracker's isolation answers them, and their entries
return through the free events. The soft reset alone clears only the port's ingress state: it
ends no tracker wait for the port's COMP_ACKs and leaves the port in the directory. A client
that has itself been reset is recovered by isolation and release (``doc/units/safety.rst``,
Leaving isolation), which clears the ingress too.

ERR answers. The ingress answers ERR only with a txnid it received on a REQ (the head's) or
with the id of a line whose beat 0 passed its control parity. A REQ that failed its parity
check is answered with its received txnid (``doc/coherent_port.rst``, Error response, says
what that means for a corrupt txnid).

Idle. ``ing_idle_o`` is high (registered) when no port holds a queue head, a completed or open
line, a soft-reset flag, an entry count, a credit, a retried request or an entry to give back,
and neither the admitted-request register nor a registered offer or credit grant is pending.
It is one cycle behind the queue and line state it reads and two behind the credit
accounting (whose own idle flag is a register). ``ing_crd_busy_o[n]`` is high (registered)
while port n holds a credit, a retried request or an entry to give back. At the end of a test
that leaves every transaction answered, ``ing_idle_o`` reads 1 and ``ing_crd_busy_o`` 0.

Atomics. An ATOMIC whose address is not aligned to its size (``addr[1:0]`` not zero for
ASIZE_32, ``addr[2:0]`` not zero for ASIZE_64) is dropped in cycle 0 like one with an
illegal aop: queued as ``err``, answered ERR after its two WR_DATA beats (discarded),
FLT_CCP_ILLEGAL for the port; it never reaches the atomic unit. Every value of the 1-bit
``asize`` field names a size (ASIZE_32, ASIZE_64), so no size is illegal at this width.

Response output
---------------

Each port has three queues in ``ehn_ccp_rsp_port``: the tracker's responses, the relayed
Inv-Acks and the ingress responses (RETRY, CREDIT, ERR). A round-robin arbiter over their heads
drives the link; while the link stalls the grant is held (a registered hold flag and grant, as
at the ingress output), so valid and payload do not change until the transfer. Parity is
generated over the merged payload.

A tracker response whose opcode is RSPH_ERR is not offered to the merge while relays ahead
of it remain. The relays ahead are those in the port's relay queue in the cycle the RSPH_ERR
becomes the tracker queue's head: in that cycle, the relay queue's registered count; in each
later cycle, that count less the relays that have left since (the relay queue is first in,
first out, so every relay that leaves while some are ahead is one of them). Relays written
into the relay queue in that cycle or later are behind the RSPH_ERR and are not waited for.
The snoop unit writes every relay it makes for a request at least one cycle before the
request's RSPH_ERR can be the tracker queue's head and makes none once it has decided on the
RSPH_ERR, so no INV_ACK with the request's txnid follows its RSPH_ERR on the link (ordering
rule 10). The wait needs no other port or unit: it lasts at most ``CCP_HRSP_Q_DEPTH`` relay
transfers, relays are always offered, and the round robin serves the relay queue at least
every second transfer; the tracker responses behind the RSPH_ERR wait with it. Other tracker
responses, relays and ingress responses (RETRY, CREDIT and the ingress ERR) are offered as
soon as they are queue heads. An RSPH_ERR, once offered, stays offered (the count falls only
while it is the head), so a grant held on a stalled link is never withdrawn. The hold costs
a 3-bit count and a new-head flag per port; its condition is a few gate levels from registers
(the head's opcode compare, beside a 2:1 select of two registered counts and their OR, then
one AND) in front of the arbiter. A synthesis of ``ehn_ccp_rsp_out`` alone at N_CCP = 2
through the stock ASAP7 flow (before placement, WC corner, the project's SDC: a 2 ns clock,
port delays of 30 % of it) gave 2,012 cells and a worst setup slack of 693.4 ps (an
input-to-output ready path); its longest path from a register, 13 levels from the new-head
flag to ``ccp_hrsp_par_o``, has 731.7 ps of slack.

The tracker's response register never waits on one port: the tracker keeps a response credit
count per port (``doc/units/tracker.rst``), initialised to ``CCP_HRSP_Q_DEPTH``, decremented
when its ``rsp_*`` register loads a response for the port and incremented by ``rsp_crd_ret_o``;
its response selector only takes entries whose port has at least two credits (one selection may
be in flight between the selector and the count). So ``rsp_ready_o``, which stays "the tracker
queue of ``rsp_port_i`` is not full", is high whenever ``rsp_valid_i`` is: a client that stops
taking RSP holds only its own responses in the tracker's entries, whose response waits, and
other ports' responses pass.

``rly_ready_o`` is "the relay queue of ``rly_port_i`` is not full" (registered, selected by the
port field only). ``rly_crd_ret_o[n]`` pulses (registered) for each relay that leaves port n's
relay queue: the snoop unit keeps a relay credit count per port from it and selects only relays
whose port has room (``doc/units/snoop.rst``, Relays), so its relay register never waits on one
port.

The ingress response queue's ready is its registered "not full"; ``irsp_room2_i`` ("at least two
free") lets the credit grant, registered one cycle before its write, never meet a full queue.

Ordering and Stalls
-------------------

- Requests of one port leave in arrival order (one queue, one head): admitted, retried or
  answered ERR. Requests of different ports are ordered by the arbiter only; the tracker
  serializes same-line requests.
- A head with data whose line is not yet complete blocks the requests behind it on the same
  port; other ports are not affected.
- REQ is stalled only while the port's queue is full or HN_CTRL.EN is 0. The queue fills while
  ``req_ready_i`` is low, while its head waits for data, or while the port's ingress response
  queue is full (a client that stops taking RSP stops its own retirements).
- DAT is never stalled for WR_DATA (nor for the illegal opcode 3): snoop data shares the
  link and must not wait behind a request's data. SNP_CLEAN / SNP_DIRTY beats wait for the
  port's snoop-data register, whose ready follows ``snp_dat_ready_i`` (``ehn_pipe_reg``:
  ``in_ready = !valid | snp_dat_ready_i``), so ``ccp_cdat_ready_o`` is combinational from
  the cdat opcode and from ``snp_dat_ready_i``.
- crsp is never stalled: ``ccp_crsp_ready_o`` is a register that is low in reset and high
  from the first cycle after it.
- hrsp: each port's queues drain at its client's pace; a stalled client holds up only
  responses to itself.
- A tracker RSPH_ERR follows every relay that was in its port's relay queue when it became
  the tracker queue's head (Response output), so no INV_ACK with its txnid comes after it.
  Any other tracker response and a relay for the same requester are ordered only by the
  merge, so a relayed Inv-Ack can reach the requester before its GRANT (or its DATA, which
  comes on DAT); ordering rule 6 has the requester wait for both without ordering them.
  A port's RETRY and the CREDIT that later answers it pass through the same ingress queue, a
  FIFO, and the credit is decided only after the RETRY has been written, so the RETRY always
  arrives first.

Storage
-------

Flops per coherent port of ``ehn_ingress`` (PA_W = 40):

==============================  ================================  =========
Item                            Bits                              Total
==============================  ================================  =========
Request queue entries           4 x (opcode 4, txnid 6, addr 40,  236
                                aop 4, asize 1, has_data 1,
                                is_put 1, crd 1, err 1)
Request queue control           one-hot pointers 4 + 4, count 3,  13
                                full, not-empty
Write-data slots                4 x (data 512, byte enables 64,   2336
                                poison per beat 2, id 6)
Slot control                    busy 4, fill active, fill drop,   15
                                fill slot 2, fill id 7
Completed-slot queue            entries 4 x 2, control about 8    about 16
Pairing                         match, mismatch                   2
Snoop-data register             opcode 2, hid 7, beat 1, data     268
                                256, poison 1, valid 1
Accounting                      cnt 7 to 8, rty 2 x 7, crd 2 x 7, about 45
                                rel 7, flags
==============================  ================================  =========

Shared: the admitted-request register (62 data + 1 valid), the arbiter state
(2 x (N_CCP + 1) + 4), the pool count and its flags, the credit arbiter, the registered offer
and credit, and the fault registers (two OR flops, four N_CCP-bit vectors).

Recovery, per port: four 2-bit ages (head, completed line, open line, credits), a reclaim
flag, a soft-reset flag, an id-trusted bit per slot (4) and the txnid-trusted bit in each
request queue entry (4); shared: the 16-bit prescaler and its tick, the registered idle,
busy and timeout outputs (2 x N_CCP + 1). No array of the unit exceeds 2,048 bits in one
memory: the write-data slots (2,336 bits per port) are four separately enabled line
registers with a combinational read, not an array. A generic Yosys synthesis of
``ehn_ingress`` alone at N_CCP = 2 and REQ_ENTRIES = 14 (``synth -flatten``, ABC to two-input
gates and multiplexers; not the ASAP7 flow) gave 28,556 cells against 27,947 before the
recovery (+2.2 %).

``ehn_ccp_rsp_in``: per port 2 event flops, 2 x TRK_W entry bits and 3 opcode bits, plus one
ready flop and 2 + 2 x N_CCP fault flops. ``ehn_ccp_rsp_out``: 340 flops per port (its
``ehn_ccp_rsp_port``): three queues of four 24-bit entries (288; the relay entries vary only
in their 6-bit txnid and the ingress entries in opcode, txnid and credit class, 10 bits; the
other bits are written as constants), each queue's control (one-hot pointers 4 + 4, count 3,
full, not-empty: 39), the merge's hold flag, held grant 3 and round-robin mask 3 (7), two
credit-return flops, and the RSPH_ERR hold's relays-ahead count 3 and new-head flag (4). The
slots are flops, not RAM, because the read port is combinational.

Parity and illegal messages
---------------------------

Every check runs on the transfer's handshake cycle. Faults are one-cycle pulses, registered,
both per port (``flt_req_*``, ``flt_dat_*``, ``flt_crsp_*``: the bit is the port number) and
ORed over ports and sources (``flt_parity_o`` = FLT_CCP_PARITY, ``flt_illegal_o`` =
FLT_CCP_ILLEGAL). A rule break is reported as illegal only when the parity over its control
fields is good; with bad parity the fields are not trusted and the transfer reports a parity
fault only.

========================================  ===================================================
Case                                      Action
========================================  ===================================================
REQ with bad parity                       taken, queued as ``err`` (txnid not trusted),
                                          answered ERR with the received txnid (after its
                                          data, paired by order, if the received opcode has
                                          data), flt_req_parity
REQ opcode 9 to 15                        taken, queued as ``err``, answered ERR, no data,
                                          flt_req_illegal
REQ ATOMIC with aop 10 to 15              taken, queued as ``err`` (Get class, with data),
                                          answered ERR after its two WR_DATA beats, which
                                          are discarded; flt_req_illegal
REQ ATOMIC with an address not aligned    taken, queued as ``err``, answered ERR after its
to its size                               two WR_DATA beats (discarded), flt_req_illegal
REQ with crd = 1 and no credit of its     taken, queued as ``err``, answered ERR (after its
class outstanding (also a resend after    data), flt_req_illegal
its credit was reclaimed)
cdat beat with bad dpar or cpar           kept, marked poisoned, flt_dat_parity; a line
                                          whose beat 0 had bad cpar keeps an untrusted id
                                          (never answered ERR by its bound)
cdat opcode 3                             taken, dropped, flt_dat_illegal
WR_DATA beat 0 with id bit 6 set          taken, dropped with its beat 1, flt_dat_illegal
WR_DATA beat 0 with every slot busy      taken, dropped with its beat 1, flt_dat_illegal
                                          (client broke ordering rule 5)
WR_DATA beat 0 while beat 1 is expected,  taken, dropped, flt_dat_illegal; the open line
beat 1 with no line open, or beat 1 whose keeps waiting for its beat 1, at most until
id differs from its beat 0                its bound (Recovery)
completed line whose id is not the txnid  discarded (slot released), flt_dat_illegal
of the port's head request with data
head with data, no line within the bound  retired ERR (its txnid), ing_flt_tmo
completed line, no request within bound   released; ERR with its id if intact; ing_flt_tmo
open line, no beat 1 within the bound     slot freed, no answer, ing_flt_tmo
credit unused within the window           reclaimed, entry given back, ing_flt_tmo
crsp with bad parity over {opcode, hid}   taken, dropped, flt_crsp_parity
crsp opcode 3 to 7, or hid >= TRK_DEPTH   taken, dropped, flt_crsp_illegal
========================================  ===================================================

The home-to-client RSP parity bit is generated after each port's merge, over {opcode, txnid,
hid, grant, ack_cnt}. The snoop data stream carries the beat's poison ORed with its parity
result, so a corrupt forwarded line reaches the requester poisoned.

Safety
------

The safety manager's controls act in cycle 0, on the REQ transfer's handshake
(``doc/units/safety.rst``, Error injection and Port isolation):

- Fence (``iso_i[n]``): every request taken on port n is marked err: retired at the queue
  head with ERR (RSPH_ERR with its txnid), a credit it used given back. It raises no fault
  event: the port's fault has been reported already. Requests queued before the fence are
  retired with ERR too, and the port's lines and credits are cleared (Recovery, Port clear);
  the tracker answers the port's requests it holds (``doc/units/tracker.rst``).
- Injection (``inj_ccp_par_i[n]``): the next request taken on port n while the port is not
  fenced is handled exactly as one with a REQ parity error (dropped, RSPH_ERR, ``flt_req_parity_o``
  for port n), whatever its parity bit. ``inj_done_o[n]`` pulses in the cycle after that
  handshake; a wait bit per port keeps a second request from taking the same injection until
  the level falls (the safety manager clears it in the cycle after ``inj_done_o``). Only REQ
  messages take the injection; DAT and RSP parity are not injected.

Hazards
-------

- Slot claim against release: a beat 0 claims only a slot that was free at the start of the
  cycle, so a claim and a release never meet on one slot. A slot released in cycle t is free
  from t+1. A legal client cannot need it sooner: it counts a request with data as
  outstanding until the home's PUT_ACK, COMP, DATA, RETRY or ERR arrives, and the releasing
  unit queues that answer no earlier than the release (the ingress releases a retried or
  dropped request's slot in the cycle it writes the RETRY or ERR).
- The four release sources (memory interface, tracker, atomic unit, the port's own discard)
  may pulse in one cycle for different slots; they never name the same slot: the discard names
  a slot still in the completed-slot queue, the others slots whose request was admitted. The
  atomic unit releases an ATOMIC's slot one cycle after the tracker's capture event for it (the
  operand is then in its record); the memory interface never releases an ATOMIC's slot (no row
  writes an ATOMIC's data). The tracker still releases the slot of an ATOMIC that its action
  answers ERR (AT4, an uncorrectable lookup), a second release of a slot the unit has freed
  (a known weakness, ``doc/units/atomic.rst``).
- Completed-slot queue: an index is queued only while its slot is busy, so the two-entry
  queue is never full when a slot completes.
- A REQ with bad parity whose opcode field was the corrupt one: a request with data read as
  one without leaves its line to be discarded by the next request with data (or by the
  pairing bound); a request without data read as one with pairs, by order, with the next
  request's line, and that request is retired by the pairing bound (ERR, CCP_TMO). Both follow
  a reported parity fault, after which the safety manager may isolate the port.
- A line retired by its bound is answered ERR with its id; if its request was itself retired
  by the head bound before the line arrived, that txnid gets two ERR answers (both follow a
  CCP_TMO fault of the port). A client that keeps its data within the bound never meets this.
- Credit reclaim against a resend: the reclaim of a class is skipped in a cycle in which the
  port's REQ handshake uses a credit, so the count never goes below zero; a resend taken after
  the reclaim is a credit misuse (ERR, CCP_ILLEGAL).
- ``wd_rd_port_i`` >= N_CCP reads zeros; a response to ``rsp_port_i`` >= N_CCP, or a relay to
  ``rly_port_i`` >= N_CCP, is taken and dropped (no unit sends any of these).

Cycle budget
------------

The idle-home budgets (``ar_latency_idle`` 6 cycles to ARVALID, ``fwd_gets_latency_idle`` 8
cycles to Fwd-GetS) count from the REQ handshake; the ingress uses cycles 0 and 1 and presents
the request in cycle 2, as the pipeline table of ``doc/architecture.rst`` allots. At an idle
home every port is below its reservation, so a request without data is eligible in cycle 1 from
the registered flags; retirement and the credit grant sit beside the queue head, not in series
with it.

Assertions
----------

The common cells (``ehn_fifo``, ``ehn_pipe_reg``, ``ehn_wrr_arb``, ``ehn_rr_arb``,
``ehn_prio_enc``) carry their own bound checkers; the pipe register's input checker holds the
whole admitted-request payload stable while it is offered and not taken. Bound checkers of
this unit, in ``dv/assertions/ingress/`` (``ehn_ing_bind.sv``):

- ``ehn_ing_crd_chk`` on ``ehn_ing_crd``: the sum of ``cnt[n]`` never exceeds REQ_ENTRIES; the
  pool count equals the sum over ports of ``cnt[n]`` above RSV_PORT and never exceeds ``SHR``;
  no port's count is decremented at zero and no retried-request or credit count leaves 0 to 64;
  no port holds more than ``CRD_OUT_MAX`` unused credits; the admission offer and the credit
  grant are one-hot or zero and never name one port (decided or pending); a credit names a port
  with a retried request of its class;
- ``ehn_ing_head_chk`` on ``ehn_ing_head``: a head is never both taken and retired; the held
  offer is never retired; a credited request is never retried; a retirement is written only
  with room and without a CREDIT to the same port; the pairing match and mismatch exclude
  each other;
- ``ehn_ing_rspo_chk`` on ``ehn_ccp_rsp_out``: a tracker response is never offered to a full
  queue (``rsp_valid_i`` implies ``rsp_ready_o``);
- ``ehn_ing_crd_chk`` (recovery): a reclaim never names a class with no credit outstanding and
  never coincides with a credited resend of the port; a cleared or reclaiming port is never
  granted a credit; a credit grant names a live waiter of its class; ``busy_o[n]`` low
  implies the port's credit, retried-request and give-back counts are zero;
- ``ehn_ing_head_chk`` (recovery): a head retired by its bound or by the clear is answered ERR,
  never RETRY, and never with its line unless paired; a completed line is never retired by its
  bound while a head with data is present; a line answer is never written beside a head
  answer or a CREDIT.

Not yet written as checkers: the completed-slot queue never full when a slot completes; a
release names a busy slot and no two release sources name one slot; ``ccp_crsp_ready_o`` stays
high once risen. The ``crd_pool_sum`` and ``crd_out_max`` properties were seen to fail in the
smoke run when the checker was given a wrong reservation size or credit cap, so they are not
vacuous.

What was run for this version: Verilator -Wall and slang lint and Yosys elaboration (no latch,
no combinational loop) of both shipped configurations, and Verilator -Wall lint of
``ehn_ingress`` alone for N_CCP = 1, 2 and 16; the edge-pair top-level tests read_miss,
write_back, random_mix, share_mesi, rc_getv_putv, reset_traffic, reg_bringup, ar_latency_idle
and fwd_gets_latency_idle (none of them reaches the point where the home retries). A smoke
simulation of ``ehn_ingress`` with ``ehn_ccp_rsp_out`` (Verilator ``--assert`` with the common
FIFO, handshake and arbiter checkers and the three checkers above bound; not part of the
repository) ran N_CCP = 2 and 4, REQ_ENTRIES = 14, 600 requests per port (GetS, PutE, PutM with
data) against a tracker model that frees entries after 3 to 30 cycles, or 200 to 400 in
alternating phases, and a client model that resends retried requests with their credit: every
request admitted once, at most 14 entries held at any time (the limit was reached), as many
CREDITs as RETRYs, no credited request retried; and the same with 5% of the requests sent with
bad REQ parity (credited ones included) or a credit the client does not hold: each answered ERR
with its txnid, one fault each, no write-data fault, all other requests admitted. A scratch
top-level probe in edge-pair (not part of the repository) held port 1's hrsp ready low while
both ports ran traffic: port 0's 200 operations took 1.11 times as long as with port 1 idle. The
unit's tests are written from this page and ``doc/coherent_port.rst`` by the verification
engineers.

For the recovery (section "Recovery") and the misaligned-atomic drop: Verilator -Wall and slang
lint of both configurations (``make lint``), Yosys elaboration of both (``make elab``: no latch,
no combinational loop); a smoke simulation of ``ehn_ingress`` alone (N_CCP = 2, REQ_ENTRIES =
14, HN_TMO_ING.PERIOD = 16, Verilator ``--assert`` with the common checkers and this unit's
checkers bound; not part of the repository) in which a PutM without data was answered ERR with
its txnid and CCP_TMO about 40 cycles after its handshake, a line without a request ERR with its
id and CCP_TMO, an open line abandoned with CCP_TMO and no answer, the port's next PutM admitted
normally; two misaligned ATOMICs answered ERR with FLT_CCP_ILLEGAL and an aligned one admitted;
retried requests of a client that never resends credited and reclaimed window by window (14
retried requests, four windows) until ``ing_crd_busy_o`` fell; an isolated port's queued PutM
answered ERR; a soft reset that cleared two retried requests in a few cycles; a PutM with bad
REQ parity paired by order with its line (ERR with the received txnid, no orphan fault) and the
next PutM admitted; ``ing_idle_o`` high at the end once every entry was freed and every slot
released. A bounded model check (SymbiYosys, smtbmc with yices, steps 0 to 18 checked before its
900 s limit stopped it in step 19, on a copy of the credit-accounting harness at 6 entries with
``tick_i``, ``clr_i`` and ``irsp_empty_i`` free, ``gb_i`` tied to 0 and the added assumption
that a credit is used only while the home holds one) found no counterexample to the checker's
properties; it is not a proof. Edge-pair top-level tests run on this version, all passed:
ingress_errors, fault_ccp_parity, fault_ccp_illegal, fault_inj_ccp_par, stalled_client (ratio
0.99), dat_stall_stream (0.976), read_miss, write_back, random_mix, atomic_illegal_aop,
safety_isolation, reset_traffic, atomic_hammer, atomic_poison, atomic_held_mesi,
atomic_throughput, share_mesi, rc_getv_putv, fault_req_tmo, fault_snp_tmo, safety_tmo_race,
set_pressure, iob_random, deep_outstanding, read_miss_throughput, write_back_throughput,
reg_bringup, race_putm_fwd_getm, race_inv_upgrade, read_after_write_back, litmus_mesi,
many_lines_mesi, iob_throughput, fault_mem_tmo, ar_latency_idle (5 cycles) and
fwd_gets_latency_idle (7 cycles); ``atomic_alu`` fails by design (it expects misaligned atomics
to be executed; README, Known issues), and fault_iso_auto fails as before, for its listed reason
(HN_FLT_STATUS 0x21: SNP_TMO beside CCP_PARITY). None of these tests is written to reach a
pairing bound or a credit window (the period is 1024 cycles) or to issue a soft reset, and
whether one did is not recorded (``ing_flt_tmo_o`` is not yet connected to the fault collector);
no soc-cluster simulation was run.

For the atomic unit's read port, release input and the illegal-aop drop: lint and elaboration
as above, and in edge-pair with the atomic unit wired ``atomic_illegal_aop`` (every port, every
aop 10 to 15, both sizes: each answered ERR, the line unchanged, a legal ADD after it on the
same line correct) and ``atomic_alu`` (operands read through ``op_wd_*``) passed.
``atomic_illegal_aop`` does not read HN_FLT_STATUS: the FLT_CCP_ILLEGAL event of an illegal aop
is not checked by a test.
