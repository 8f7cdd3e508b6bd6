Ingress and retry
=================

The ingress unit (``rtl/ingress``) takes the coherent ports' requests and write data, admits
one request per cycle to the tracker, holds each request's write data until the memory
interface has copied it, and carries the client-to-home and home-to-client response links.
Boundaries and interface signals are fixed in ``doc/architecture.rst``; field widths,
encodings and the client rules in ``doc/coherent_port.rst``.

=======================  ================================================================
Module                   Function
=======================  ================================================================
``ehn_ingress``          Per-port request queues and DAT intake, the weighted round-robin
                         arbiter, the admitted-request register, the write-data slot read
                         port and release decode.
``ehn_ing_req_q``        One port's REQ front end: parity and opcode check, four-entry
                         request queue.
``ehn_ing_wdata``        One port's client-to-home DAT intake: two write-data slots, the
                         completed-slot queue, the snoop-data register.
``ehn_ccp_rsp_in``       Client-to-home RSP intake (completions, snoop answers).
``ehn_ccp_rsp_out``      Home-to-client RSP output: the tracker's responses and the snoop
                         unit's relayed Inv-Acks into a queue per port, parity at the
                         output.
=======================  ================================================================

Signal names carry the unit prefix of their block (``ing_``, ``wd_``, ``arb_``, ``crsp_``,
``rspo_``); ``_s0`` marks logic of the REQ or DAT handshake cycle, ``_s1`` the queue-head and
arbitration cycle, ``_q`` / ``_d`` a register and its next value.

Configuration
-------------

================  =========================================================================
Parameter         Meaning
================  =========================================================================
``N_CCP``         coherent ports, 1 to 16 (``ehn_ingress``, ``ehn_ccp_rsp_in``,
                  ``ehn_ccp_rsp_out``)
``PA_W``          physical address width, 32 to 52 (``ehn_ingress``, ``ehn_ing_req_q``)
``TRK_DEPTH``     tracker entries, power of 2 from 8 to 128 (``ehn_ccp_rsp_in``)
================  =========================================================================

Each module checks its parameters at elaboration. Fixed sizes (localparams): request queue
depth 4 per port, ``CCP_WD_SLOTS`` = 2 write-data slots per port, completed-slot queue depth 2,
response output queue depth 4 per port.

Run-time configuration, from the register block (registered there):

- ``cfg_en_i`` (HN_CTRL.EN): with 0, ``ccp_req_ready_o`` is low on every port and no new
  request enters a queue; requests stay at the client. Requests already queued still drain to
  the tracker. HN_STATUS.IDLE reflects the tracker only: a request still in an ingress queue
  (for example a PutM waiting for its data) is not seen there, so IDLE read right after
  clearing EN can be high while a queued request is still to be admitted.
  The I/O bridge request, which has no queue in the ingress, is not granted while EN is 0.
  DAT and RSP are not gated (responses and data must always drain).
- ``cfg_port_class_i`` (HN_PORTCFGn.CLASS): sent as ``req_class_o`` with each request of
  port n. The I/O bridge's requests carry ``CLASS_RC``.
- ``cfg_port_weight_i`` (HN_PORTCFGn.WEIGHT): arbitration weight of port n; 0 acts as 1. The
  I/O bridge requester has weight 1.

Ports
-----

``ehn_ingress``

===========================  ========  =========================================================
Group                        Dir       Meaning
===========================  ========  =========================================================
``ccp_req_*``                in        REQ links of all ports (``doc/coherent_port.rst``)
``ccp_cdat_*``               in        client-to-home DAT links of all ports
``snp_dat_*``                out       per-port snoop data (SNP_CLEAN / SNP_DIRTY beats),
                                       valid/ready; fields opcode, hid (the cdat id), beat,
                                       data, poison
``iob_req_*``                in        the I/O bridge request: src (bit SRC_IO_B set), opcode,
                                       txnid, addr; valid/ready
``req_*``                    out       the admitted request to the tracker, registered
``wd_rd_port_i``,            in        write-data slot select (memory interface)
``wd_rd_slot_i``
``wd_rd_data_o``,            out       the selected slot: 512 data bits, 64 byte enables,
``wd_rd_be_o``,                        poison; combinational from the select
``wd_rd_poison_o``
``wd_rel_mi_*``              in        slot release from the memory interface (data copied)
``wd_rel_trk_*``             in        slot release from the tracker (stale Put)
``cfg_*``                    in        configuration, above
``flt_parity_o``,            out       one-cycle fault events, OR over ports, registered
``flt_illegal_o``
===========================  ========  =========================================================

``ehn_ccp_rsp_in``: ``ccp_crsp_*`` in; ``comp_valid_o`` [N_CCP] and ``comp_trk_o``
[N_CCP*TRK_W] to the tracker; ``snp_rsp_valid_o`` [N_CCP], ``snp_rsp_opcode_o``
[N_CCP*3] and ``snp_rsp_trk_o`` [N_CCP*TRK_W] to snoop collection; ``flt_parity_o``,
``flt_illegal_o``. Every output but the ready is a registered one-cycle event.

``ehn_ccp_rsp_out``: ``rsp_*`` in from the tracker (valid/ready; ``rsp_port_i`` names the
port; opcode, txnid, hid, grant, ack count); ``rly_*`` in from snoop collection (valid/ready;
``rly_port_i``, ``rly_txnid_i``, ``rly_hid_i``: a relayed Inv-Ack, sent as RSPH_INV_ACK with
that txnid and hid, grant 0 and ack count 0); ``ccp_hrsp_*`` out to every port.

Pipelining and Latency
----------------------

Cycle 0 is the cycle of a REQ handshake. The admitted-request path has exactly these stages
(doc/architecture.rst, pipeline of a request, cycles 0 to 2); no stage may be added to it.

=====  =====================================================================================
Cycle  Admitted-request path
=====  =====================================================================================
0      REQ handshake. Parity over {opcode, txnid, addr, aop, asize} and the opcode are
       checked on the link; a good request is written into the port's queue together with
       its ``has_data`` bit (PutM, PutO, PutV, Atomic). A bad one is dropped here.
1      The request is the queue head. Eligibility: the head is valid, and a head with
       ``has_data`` also needs the port's completed-slot queue to be non-empty. The weighted
       round-robin arbiter (``ehn_wrr_arb``) grants one of the N_CCP eligible heads and the
       I/O bridge request; an AND-OR select over the one-hot grant forms the payload, which is
       loaded into the output register (``ehn_pipe_reg``). The granted head, and its
       completed slot if it has data, are popped.
2      ``req_valid_o`` is high with the payload; it stays, unchanged, until ``req_ready_i``.
=====  =====================================================================================

When the output register is full and its request is not taken, the request offered to it is
held: a registered hold flag and grant make the held requester the arbiter's only requester
until it is taken, so the offer (valid and payload) does not change while stalled and the
arbiter's turn stays with it (a higher-priority head arriving meanwhile waits). The held head
cannot leave its queue, so it stays eligible.

Parity is checked in cycle 0, before the queue write, rather than at the queue head; the
latency is the same and a bad request never takes a queue entry or an arbitration slot.

Throughput: the output register loads in every cycle in which it is empty or its request
leaves (``in_ready = !req_valid_o | req_ready_i``), so with ``req_ready_i`` high one request
is admitted per cycle while any port has an eligible head, with one port or several active.
Each port's queue takes one request per cycle while it is not full; its ``in_ready`` is the
registered "not full", so a full queue takes nothing in the cycle its head leaves and takes
the next request one cycle later (the queue then settles at three entries and still moves
one request per cycle).

Other latencies:

- DAT: a WR_DATA beat 1 taken in cycle t completes its slot; the slot index is at the head of
  the completed-slot queue in t+1, so a PutM whose data is already complete is admitted on
  the same cycle budget as a request without data, and a PutM waiting for its data is
  eligible in the cycle after its beat 1.
- Snoop data: a beat taken in cycle t is on ``snp_dat_valid_o`` in t+1.
- Slot read: combinational from ``wd_rd_port_i`` / ``wd_rd_slot_i`` (AND-OR over the ports,
  2:1 per port). The memory interface registers the select.
- Slot release: a release in cycle t frees the slot for a beat 0 from cycle t+1.
- ``ehn_ccp_rsp_in``: handshake in t, ``comp_valid_o`` / ``snp_rsp_valid_o`` in t+1.
- ``ehn_ccp_rsp_out``: a response or relay taken in t is on ``ccp_hrsp_valid_o`` in t+1 (when
  the port's queue was empty); its parity bit is computed from the queue output (an XOR tree
  of 24 bits after the read select). Throughput: one write per port queue per cycle; the two
  inputs are both taken in one cycle when they name different ports whose queues have room.
- Fault outputs: one cycle after the handshake of the offending transfer.

Timing: the longest stage is cycle 1 (queue-head read select, eligibility, the arbiter's
prefix select, the 62-bit AND-OR payload select over N_CCP + 1 requesters, the output
register's load enable), and the ``req_ready_i`` path into the queue and arbiter pointer
updates. Both are estimated at 18 to 20 gate levels for N_CCP = 16 and have not been timed.

Ordering and Stalls
-------------------

- Requests of one port leave in arrival order (one queue, one head). Requests of different
  ports are ordered by the arbiter only; the tracker serializes same-line requests.
- Requests with data pair with completed write-data slots in order. The client sends WR_DATA
  in the order of its requests with data (ordering rule 5 of ``doc/coherent_port.rst``) and
  the REQ and DAT links are independent, so the n-th request with data of a port takes the
  n-th completed slot of that port, whichever link arrived first. Its slot index leaves as
  ``req_wslot_o``.
- A head with data whose slot is not yet complete blocks the requests behind it on the same
  port (the specification admits a request with data only once its data is in the slot);
  other ports are not affected.
- REQ is stalled while the port's queue is full or HN_CTRL.EN is 0; the queue fills while
  ``req_ready_i`` is low or while its head waits for data.
- DAT is never stalled for WR_DATA (nor for the illegal opcode 3): snoop data shares the
  link and must not wait behind a request's data. SNP_CLEAN / SNP_DIRTY beats wait for the
  port's snoop-data register, whose ready follows ``snp_dat_ready_i`` (``ehn_pipe_reg``:
  ``in_ready = !valid | snp_dat_ready_i``), so ``ccp_cdat_ready_o`` is combinational from
  the cdat opcode and from ``snp_dat_ready_i``; the snoop collection unit should drive that
  ready from a register. Until snoop collection exists ``ehn_top`` ties it low: after one SNP
  beat a port's SNP data stalls, its WR_DATA still flows.
- crsp is never stalled: ``ccp_crsp_ready_o`` is a register that is low in reset and high
  from the first cycle after it.
- hrsp: each port's queue drains at its client's pace; a stalled client holds up only
  responses and relays to itself.
- The RSP output's two inputs share the port queues. For different ports both are taken in
  the same cycle (each needs only its own port's queue to have room). For the same port one is
  taken per cycle, alternately: a single round-robin bit for the whole output (not one per
  port) names the input that wins the next collision and moves to the other input whenever the
  winner is taken. Because each input holds one port until it is taken, the loser of a
  collision is at the same port at the next collision, so the single bit alternates at every
  port: with both inputs waiting for one port, they are taken one each, in turn.
- ``rsp_ready_o`` = the queue of ``rsp_port_i`` is not full (registered) and not (``rly_valid_i``
  and ``rly_port_i`` = ``rsp_port_i`` and the relay has the turn); ``rly_ready_o`` likewise with
  the roles swapped. Of its own input each ready uses only the port field (never the valid or
  another payload field); it does use the other input's valid and port field, for the
  collision. Both producers' valids are registers that do not depend on either ready, so
  there is no combinational loop between the tracker and snoop collection through this unit.
- A write is offered to a port queue only while the queue has room, so the queue's input never
  stalls with a payload that could change (the other input winning a later collision); the
  stall is held at ``rsp_*`` / ``rly_*``, whose producers hold valid and payload.
- A response and a relay for the same requester are ordered here only by their order of
  entry, so a relayed Inv-Ack can reach the requester before its GRANT (or its DATA, which
  comes on DAT). ``doc/coherent_port.rst`` (ordering rule 6) has the requester wait for DATA
  or GRANT and all ``ack_cnt`` INV_ACKs before COMP_ACK, without ordering the two.

Storage
-------

Flops per coherent port of ``ehn_ingress`` (PA_W = 40):

==============================  ================================  =========
Item                            Bits                              Total
==============================  ================================  =========
Request queue entries           4 x (opcode 4, txnid 6, addr 40,  224
                                aop 4, asize 1, has_data 1)
Request queue control           one-hot pointers 4 + 4, count 3,  13
                                full, not-empty
Write-data slots                2 x (data 512, byte enables 64,   1156
                                poison per beat 2)
Slot control                    busy 2, fill active, fill drop,   5
                                fill slot
Completed-slot queue            entries 2 x 1, control 8          10
Snoop-data register             opcode 2, hid 7, beat 1, data     268
                                256, poison 1, valid 1
Per port                                                          1676
==============================  ================================  =========

Shared: the admitted-request register (62 data + 1 valid), the arbiter state
(2 x (N_CCP + 1) + 4) and two fault flops. Totals counted by Yosys after ``proc`` and
``flatten``: 13,495 flop bits for N_CCP = 8 and 3,427 for N_CCP = 2. The request entry width
is 16 + PA_W bits.

``ehn_ccp_rsp_in``: per port 2 event flops, 2 x TRK_W entry bits and 3 opcode bits, plus one
ready flop and two fault flops. ``ehn_ccp_rsp_out``: per port 4 x 24 entry bits and 13
control bits, and one round-robin flop for the two inputs. The slots are flops, not RAM,
because the read port is combinational.

Parity and illegal messages
---------------------------

Every check runs on the transfer's handshake cycle. Faults are one-cycle pulses, ORed over
ports and registered, on ``flt_parity_o`` (FLT_CCP_PARITY) and ``flt_illegal_o``
(FLT_CCP_ILLEGAL). A rule break is reported as illegal only when the parity over its
control fields is good; with bad parity the fields are not trusted and the transfer reports
a parity fault only.

========================================  ===================================================
Case                                      Action
========================================  ===================================================
REQ with bad parity                       taken, dropped, flt_parity
REQ opcode 9 to 15                        taken, dropped, flt_illegal
cdat beat with bad dpar or cpar           kept, marked poisoned, flt_parity
cdat opcode 3                             taken, dropped, flt_illegal
WR_DATA beat 0 with both slots busy       taken, dropped with its beat 1, flt_illegal
                                          (client broke ordering rule 5)
WR_DATA beat 0 while beat 1 is expected,  taken, dropped, flt_illegal; the open line keeps
or beat 1 with no line open               waiting for its beat 1
crsp with bad parity over {opcode, hid}   taken, dropped, flt_parity
crsp opcode 3 to 7, or hid >= TRK_DEPTH   taken, dropped, flt_illegal
========================================  ===================================================

The home-to-client RSP parity bit is generated at the output of each port's queue, over
{opcode, txnid, hid, grant, ack_cnt}. The snoop data stream carries the beat's poison ORed
with its parity result, so a corrupt forwarded line reaches the requester poisoned.

Hazards
-------

- Slot claim against release: a beat 0 claims only a slot that was free at the start of the
  cycle, so a claim and a release never meet on one slot. A slot released in cycle t is free
  from t+1. A legal client cannot need it sooner: it counts a request with data as
  outstanding until the home's PUT_ACK, COMP or DATA arrives, and the releasing unit queues
  that answer no earlier than the release, so the answer reaches the client at least one
  cycle after the release. A unit that releases later than it queues the answer breaks this.
- The two release inputs may pulse in one cycle for different slots (the same or different
  ports); they must not name the same slot, and a slot is released only while busy and only
  after its request has been admitted (its index has left the completed-slot queue).
- Completed-slot queue: an index is queued only while its slot is busy, so the two-entry
  queue is never full when a slot completes.
- A request with data dropped for bad parity still has its WR_DATA arrive; that line then
  pairs with the port's next request with data, which gets the wrong data. The fault has been
  reported; the safety manager (not yet implemented) isolates the port.
- A beat 0 of a line that found no slot drops the whole line; the request it belongs to
  later takes the next completed slot, with the same pairing error as above.
- ``wd_rd_port_i`` >= N_CCP reads zeros; a response to ``rsp_port_i`` >= N_CCP, or a relay to
  ``rly_port_i`` >= N_CCP, is taken and dropped (no unit sends any of these). A response and a
  relay both to the same such index still take turns.

Cycle budget
------------

The idle-home budgets (``ar_latency_idle`` 6 cycles to ARVALID, ``fwd_gets_latency_idle`` 8
cycles to Fwd-GetS) count from the REQ handshake; the ingress uses cycles 0 and 1 and presents
the request in cycle 2, as the pipeline table of ``doc/architecture.rst`` allots. Nothing in
the ingress may add a stage to this path: the retry logic described below sits beside the
queue head, not in series with it.

Retry and credit (not yet implemented)
---------------------------------------

The requirements call for Retry with later credits when the tracker is full, with per-port
reserved tracker entries so that no port starves. Until this is built, a full tracker holds
``req_ready_i`` low and requests wait in the port queues and then at the clients (ordering
rule 4). The intended shape, which the current structure keeps open:

- The tracker reserves a number of entries per port and a shared pool. A request that finds
  neither a reserved entry of its port nor a shared one is not stalled: the ingress retires
  the head of its queue with a RETRY (RSPH_RETRY to that client with the request's txnid)
  through the same head pop that a grant uses (``ing_head_pop_s1``). The arbiter then moves
  on, so one port's retried stream does not block the others. Whether a retried request with
  data keeps its write-data slot until its credit or frees it and has the client resend the
  data depends on how the client counts that request against its two slots; that is fixed
  with the retry design.
- Each port keeps a count of retried requests. When an entry of the port's reservation (or of
  the pool) frees, the home sends RSPH_CREDIT and the client resends one retried request; a
  request sent with a credit is always accepted, so a port is never retried forever.
- RETRY and CREDIT leave through ``ehn_ccp_rsp_out`` like any response; the response input
  will then take a second source (the retry logic) beside the tracker.

Assertions
----------

The common cells (``ehn_fifo``, ``ehn_pipe_reg``, ``ehn_wrr_arb``, ``ehn_prio_enc``) carry
their own bound checkers. The internal properties of this unit not covered by them, for a
checker bound to ``ehn_ingress`` / ``ehn_ing_wdata`` / ``ehn_ccp_rsp_out``:

- the completed-slot queue is never full when a slot completes;
- a completed slot is popped only while the queue is non-empty (eligibility);
- a release names a busy slot whose index is not in the completed-slot queue, and the two
  release inputs never name the same port and slot in one cycle;
- the arbiter grant used by the payload select is one-hot or zero;
- ``rsp_port_i`` < N_CCP while ``rsp_valid_i``, ``rly_port_i`` < N_CCP while ``rly_valid_i``,
  and ``wd_rd_port_i`` < N_CCP when read;
- the RSP output never takes both inputs for one port in one cycle, and when both wait for one
  port whose queue has room exactly one is taken; ``rsp_*`` and ``rly_*`` hold valid and
  payload until ready;
- ``ccp_crsp_ready_o`` stays high once it has risen.

None of these checkers is in ``dv/assertions/`` yet; the RSP-output properties above have
been written as a checker and run in the RSP-output smoke run below. What was run: Verilator
-Wall and slang lint, Yosys elaboration for N_CCP = 8 and 2, and a smoke simulation of one
request, one PutM with its data, a poisoned beat, a bad-parity and an illegal request, eight
queued requests draining one per cycle, and the two response modules (that run was before
``ehn_ccp_rsp_out`` had its relay input and was not repeated). For the two-input
``ehn_ccp_rsp_out``: Verilator -Wall and slang lint and Yosys elaboration (no latch, no
combinational loop) for N_CCP = 8 and 2, and a smoke run (Verilator ``--assert``, N_CCP = 2,
with the common FIFO checkers and the checker above bound) of 4,000 cycles of random
responses and relays to ports 0, 1 and the missing port 2 with random client backpressure,
every beat and its parity compared with a per-port record of the handshakes, collisions
checked to alternate (823 collisions, 871 cycles with both inputs taken for different
ports), then one input alone at one response per cycle, and both inputs on one port taking
turns at one per cycle in total. A generic gate-level depth estimate of the module (Yosys
``synth``, ABC to two-input gates, ``ltp``) gives 11 levels for N_CCP = 8 and 16, from
``rsp_port_i`` to a queue's count. The unit's tests are written from this page and
``doc/coherent_port.rst``.
