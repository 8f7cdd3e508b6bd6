Snoop issue and collection
==========================

The snoop unit (``rtl/snoop``) turns each protocol-engine action's forward and invalidations
into snoops on the SNP links of the target ports, matches the Inv-Acks and forwarded-data
completions to their tracker entries, relays Inv-Acks to requesters that count them, and
tells the tracker when an entry's snoops are all answered. Interfaces are fixed in
``doc/architecture.rst`` (section Snoop path interfaces); the SNP link and the ordering rules
in ``doc/coherent_port.rst``; the client behaviour on snoops in ``doc/protocol.rst``.

=====================  ===================================================================
Module                 Function
=====================  ===================================================================
``ehn_snp``            Issue (one snoop per target port), isolation masks, instances.
``ehn_snp_q``          One port's snoop queue (TRK_DEPTH snoops: ``ehn_ram_2p`` behind a
                       three-entry ``ehn_fifo``) and SNP link, parity.
``ehn_snp_col``        Collection state of every tracker entry, event decode, ``done``,
                       illegal-answer detection.
``ehn_snp_rly``        Relay selection (round robin over the entries), relay pipeline and
                       the ``rly_*`` output register.
``snoop.f``            File list.
=====================  ===================================================================

Signal prefixes: ``snp_`` (unit), ``sq_`` (queue), ``col_`` (collection), ``rsel_`` (relay
selection); ``_q`` / ``_d`` a register and its next value; ``_s1`` / ``_s2`` the relay stages.

Configuration
-------------

=============  ===============================================================================
Parameter      Meaning
=============  ===============================================================================
``N_CCP``      coherent ports, 1 to 16: one snoop queue and SNP link each
``TRK_DEPTH``  tracker entries, power of 2 from 8 to 128: collection entries; the hid sent is
               the entry index, zero-extended to ``CCP_HID_W``
``PA_W``       physical address width, 32 to 52
=============  ===============================================================================

All are checked at elaboration. Localparams of ``ehn_snp``:

================  =====  =========================================================================
Name              Value  Meaning
================  =====  =========================================================================
``DEPTH``         TRK_   snoops per port's queue (``ehn_snp_q``): one per tracker entry
                  DEPTH
``OUTQ_DEPTH``    3      words of the queue's output FIFO (``ehn_snp_q``)
================  =====  =========================================================================

No run-time configuration.

Ports
-----

==========================  ======  ==========================================================
Signal                      Dir     Meaning
==========================  ======  ==========================================================
``clk``, ``rst_n``          in      core clock, active-low asynchronous reset
``act_valid_i``,            in      protocol-engine action (event, no ready): entry,
``act_trk_i`` ..                    requester, txnid, line, forward kind and port,
``act_rsp_i``                       invalidation mask, response kind
``ccp_snp_*``               out/in  SNP link of every port: valid/ready, opcode, hid, addr,
                                    par
``snp_rsp_valid_i``,        in      per port, INV_ACK or SNP_ACK from the client-to-home RSP
``snp_rsp_opcode_i``,               intake (event, registered there), with the entry
``snp_rsp_trk_i``
``fwd_done_valid_i``,       in      per answering port, a forwarded line delivered (and, where
``fwd_done_trk_i``                  needed, taken by the memory interface), from direct
                                    transfer (event)
``ans_port_i``,             in      a forwarded line of port n naming an entry left direct
``ans_trk_i``                       transfer's lane register, taken or dropped (registered
                                    event, one-hot or zero): an answer of n naming the entry
                                    (Unanswered snoops)
``ans_ok_o``                out     [TRK_DEPTH x N_CCP] registered: bit k*N_CCP+n, an answer
                                    of port n naming entry k now is the answer of k's
                                    collection's snoop (*cur* set, *stale* zero); direct
                                    transfer takes a forwarded line only with it
``rly_*``                   out/in  relayed Inv-Ack: valid/ready, requester's port and txnid,
                                    hid; registered; ``rly_ready_i`` may depend on
                                    ``rly_port_o``
``rly_crd_ret_i``           in      [N_CCP] event: a relayed Inv-Ack left port n's relay
                                    queue in the RSP output (a relay credit returns)
``rly_crd_ok_o``            out     [N_CCP] registered: port n has two relay credits or more
                                    (to the tracker's stop timer)
``rly_stop_i``              in      [N_CCP] from the tracker (registered): port n has
                                    stopped taking RSP (``doc/units/tracker.rst``, Isolation)
``rly_kill_i``              in      [TRK_DEPTH] from the tracker (registered level): entry
                                    k's requester was answered RSPH_ERR, whatever the
                                    cause (a timeout, the isolation, the directory); k's
                                    relays are dropped from then on (Relays)
``done_o``                  out     TRK_DEPTH registered pulses: entry k's collection is
                                    finished
``busy_o``                  out     TRK_DEPTH registered levels: entry k's ``active`` flag (its
                                    collection is loaded and not finished); direct transfer
                                    holds an ATOMIC's line while it is high
``iso_i``                   in      [N_CCP] HN_ISO from the safety manager (level)
``tmo_err_valid_i``,        in      the safety manager's timeout report (pulse): entry and kind;
``tmo_err_kind_i``,                 only kind TMO_SNP acts here
``tmo_err_trk_i``
``tmo_start_o``             out     TRK_DEPTH registered pulses: the entry starts waiting for
                                    snoop answers (the snoop timer's start)
``tmo_stop_o``              out     TRK_DEPTH registered pulses: the entry's last expected
                                    answer was counted (the snoop timer's stop)
``tmo_now_o``               out     TRK_DEPTH levels: the entry waits for a forward answer
                                    from an isolated port (its snoop timer is due at once)
``ent_port_o``              out     TRK_DEPTH x SRC_W, registered: per entry the lowest port
                                    it still waits for (the forwarded port included)
``flt_illegal_o``,          out     registered record: an answer that matches nothing
``flt_illegal_port_o``,             expected, a late one, or SNP_ACK (``FLT_CCP_ILLEGAL``);
``flt_illegal_trk_o``               lowest such port and the entry its answer named
==========================  ======  ==========================================================

Issue
-----

An action with ``act_fwd_i`` SNPK_FWD_GETS or SNPK_FWD_GETM, or a non-zero ``act_inv_mask_i``,
pushes in its own cycle one snoop into the queue of every target port: Fwd-GetS or Fwd-GetM
into the queue of ``act_fwd_port_i``, Inv into the queue of every port of the mask. Each snoop
stores its opcode, the entry (``TRK_W`` bits) and the line (``LINE_W`` bits); the hid is the
entry zero-extended to ``CCP_HID_W`` and the address ``{line, 6'b0}``, both formed at the queue
output. A port takes one snoop per cycle: the rule table never sends an Inv to the port that it
forwards to (``Inv others`` excludes the forwarded owner); if an action did, the port gets the
forward only and the collection does not expect an Inv-Ack from it, and the bound checker fires.

Parity: ``ccp_snp_par_o`` is the even parity of {opcode, hid, addr}, one XOR tree per port
at the queue output, computed from the fields that are sent.

Pipelining and Latency
----------------------

- Snoop issue: the action in cycle ``t`` (the protocol engine's output register) writes the
  queue at the end of ``t``; the snoop is valid on an idle SNP link in ``t+1``. Counted from a
  read's REQ handshake into an idle home, the action is registered in cycle ``3+L`` = 6 and
  Fwd-GetS is valid in cycle ``4+L`` = 7 (``L`` = ``SF_LAT`` = 3), inside the budget of 8
  (``fwd_gets_latency_idle``). Between the action register and the link there is the queue's
  write (decode of the target ports, 2 levels, the registered ``push_ready`` and the write
  enable of the output FIFO) and, on the output side, the output FIFO's read select (AND-OR
  over 3 words) followed by the parity tree (6 XOR levels for 49 bits at PA_W = 40). A snoop
  that queues behind others goes through the RAM: pushed in ``t``, read in ``t+1`` at the
  earliest, in the output FIFO in ``t+2``, valid on the link in ``t+3`` when it is the head.
- Collection: an answer event in cycle ``e`` (``snp_rsp_valid_i`` or ``fwd_done_valid_i``)
  updates its entry at the end of ``e``: one TRK_W-bit decoder per port and event kind (``2 *
  N_CCP`` decoders of 7 bits for soc-cluster; 3 levels each) and a clear of one state bit, about
  6 levels. No counter, adder or popcount is in the path (see Collection state).
- ``done_o[k]`` pulses in ``e+2`` after the last answer of an entry without relays: the state
  is clear at ``e+1``, where the "finished" AND is registered into ``done_o``.
- Relays: an INV_ACK event in ``e`` sets the entry's relay bit at the end of ``e``; the round-
  robin arbiter takes it in ``e+1`` (S1 register loaded at the end of ``e+1``); the destination
  is selected in ``e+2`` and registered; ``rly_valid_o`` is high in ``e+3`` when nothing waits
  ahead of it. One relay per cycle. The last relay's handshake in cycle ``h`` frees its entry's
  relay pipeline slot at the end of ``h``; ``done_o`` pulses in ``h+2``.
- ``flt_illegal_o`` pulses in ``e+2`` for an illegal answer in ``e``: per port the
  unexpected-answer bits of every entry (TRK_DEPTH = 128 for soc-cluster) are OR-reduced (7
  levels) and registered with the entry the answer named; the lowest such port and its entry
  are then picked (first-one over N_CCP and an AND-OR) into the record register.

Depth, as measured: Yosys ``synth -flatten`` and ``ltp -noff`` on soc-cluster parameters
(Yosys's internal gate cells, inverters included; a relative measure, not ASAP7 timing): the
longest path of ``ehn_snp`` is 34 cells, from a relay bit through the round-robin arbiter over
128 entries into the S1 register; the arbiter alone (``ehn_rr_arb``, N = 128, priority mask to
grant) measures 28 on the same scale. ``ehn_snp_col`` alone: 18 (answer opcode to the
``flt_illegal_o`` register); ``ehn_snp_q`` alone: 11. These figures and the flop count
(10,445) are of the revision before the TRK_DEPTH-deep queues and the safety additions and
were not measured again. Not timed in the ASAP7 flow.

Ordering and Stalls
-------------------

- Per port, snoops leave in action order: one queue per port, written in the action's cycle;
  a push goes straight to the output FIFO only when nothing older waits in the RAM or on its
  way from it. Actions leave the protocol engine in serialization order (the tracker
  serializes requests per line; the engine produces one action per cycle in lookup order), so
  an Inv sent for an earlier transaction is always ahead of a forward sent for a later one on
  the same link, as the SNP ordering rule of ``doc/coherent_port.rst`` requires. No port's
  queue waits for another's.
- Snoop space per port: each queue holds TRK_DEPTH snoops, and every snoop it holds belongs to
  a different tracker entry while that entry's collection is active (an entry's collection
  is loaded by one action at a time, with at most one snoop per port, and the tracker does
  not reuse the entry before its ``done_o``). So an action never meets a full queue, the
  tracker takes lookups without any snoop-space condition (``ehn_top``: the lookup ready is
  the snoop filter's), and a client that stalls its SNP link holds only its own snoops: the
  lookups, actions and snoops of every other port go on; the stalled port's own entries wait
  for their answers (and for the snoop timeout).
- The one exception: an entry completed by a snoop timeout or by isolation leaves its snoop in
  the port's queue; after its reuse the port may hold more than one snoop of that entry. When
  such stale snoops fill a queue, ``push_ready`` is low (the RAM holds TRK_DEPTH words): the
  action's snoop for that port is not queued, its answer stays expected, and the entry's
  snoop timer is made due at once (``tmo_now_o``), so the entry is completed by a snoop
  timeout (SNP_TMO naming that port). Nothing else waits.
- Unanswered snoops: the late answer of a snoop whose collection a timeout or an isolation
  ended names the entry's index, which a later transaction may hold (the hid has no
  generation). Per entry and port the collection keeps *cur* (the snoop of the collection
  now loaded was queued and is not answered; it outlives the collection) and *stale* (how
  many snoops of earlier collections of the entry are still unanswered at the port: 0 to 2,
  or 3 = saturated). A load moves an unanswered *cur* into *stale* (+1, saturating) and sets
  *cur* for the snoops it queues. A port answers its snoops in the order received
  (``doc/coherent_port.rst``, Ordering rules), so its next answers naming the entry are
  those of the stale snoops first: an answer of the port naming the entry (an INV_ACK, an
  SNP_ACK, an isolated port's too, or a forwarded line that direct transfer's lane saw,
  ``ans_port_i``) counts one stale snoop off while *stale* is non-zero and is reported,
  never counted; with *stale* zero it ends *cur* and is counted only when the collection
  expects it. Saturated is sticky: the count is lost, so no answer of that port for that
  entry is counted any more (each later collection that needs it times out). *stale* and
  *cur* end while the port is isolated and its queue is empty (``empty_o`` of ``ehn_snp_q``:
  the RAM, the word in flight and the output FIFO hold nothing): the client is reset before
  it leaves isolation. ``ans_ok_o`` (*cur* and *stale* zero) tells direct transfer which
  forwarded lines answer the snoop now in collection.
- The queue's RAM is read ahead into the output FIFO while the FIFO holds at most two words
  counting the one arriving from the RAM, so a word read always finds room
  (``sq_outq_room``) and a link that takes a snoop every cycle gets one every cycle.
- A stalled SNP link holds its snoop (valid and payload stable; the output FIFO does not move)
  and its queue fills. Answers, forward completions and relays never wait for a snoop queue.
- Relays: one per cycle, round robin over the entries with a relay to send, so an entry with
  many Inv-Acks does not hold the others back (one entry alone: one relay every other cycle).
  ``rly_ready_i`` low holds the output register and, one cycle later, S1; entries keep their
  relay bits meanwhile.

Storage
-------

Per entry of the collection state, ``N_CCP`` is ``n``:

=================  ==========  ==================================================================
Field              Bits        Meaning
=================  ==========  ==================================================================
active             1           snoops were issued and the collection is not finished
inv                n           port i's Inv-Ack is still expected
fwd                1           the forward's data is still expected
rly_en             1           Inv-Acks are relayed to the requester
rly                n           port i's Inv-Ack was received and its relay not yet taken
cur                n           this collection's snoop to port i was queued and is not
                               answered (reset; outlives the collection)
stale              2n          per port i, earlier collections' snoops of the entry not
                               answered there: 0 to 2, 3 saturated (reset)
fwd_port           4           port the forward was sent to (datapath, no reset)
rly port, txnid    4 + 6       relay destination (datapath, no reset)
=================  ==========  ==================================================================

Queue storage (control flops reset; datapath without reset):

==========================================  ==================================  ===========
Storage per port                            soc-cluster                         edge-pair
==========================================  ==================================  ===========
Queue RAM: TRK_DEPTH x (2 + TRK_W + LINE_W)  128 x 43 (``ehn_ram_2p`` macro      16 x 41
                                            tiles: above 4,096 bits)            (flops)
Output FIFO: 3 x (2 + TRK_W + LINE_W)       129 flops                           123 flops
Pointers, RAM count, read flag              23 flops                            14 flops
==========================================  ==================================  ===========

Collection, per entry: the fields above plus ``fwd_tmo`` and ``lost`` (1 each), the registered
``ent_port`` (5, datapath) and the ``tmo_start`` / ``tmo_stop`` / ``done`` registers (1 each).
The totals of this revision were not counted with Yosys.

Collection state
----------------

The collection state of an entry is a set of independent bits, one per expected answer, rather
than counters. An action with snoops loads it: ``active`` set, ``inv`` = the ports sent an Inv,
``fwd`` = a forward was sent (with its port), ``rly_en`` = the requester counts the Inv-Acks
itself, ``rly`` clear. Then, in any cycle:

- INV_ACK from port i for entry k: clears ``inv[i]``; when ``rly_en`` is set it sets
  ``rly[i]`` (an Inv-Ack to relay). One with ``inv[i]`` already clear changes nothing and is
  illegal.
- Forward done from port i for entry k: clears ``fwd`` when ``fwd`` is set and i is the port
  the forward was sent to; any other is illegal and changes nothing.
- SNP_ACK from port i for entry k (``snp_rsp_*``): the forward's answer without data, from a
  client that holds nothing when the directory-error recovery's Fwd-GetM reaches it
  (``doc/protocol.rst``, Directory errors): clears ``fwd`` exactly as a forward done from i
  does; any other SNP_ACK is illegal and changes nothing.
- Relay taken for entry k: clears the lowest set bit of ``rly``.
- Finished: ``active`` with ``inv``, ``fwd`` and ``rly`` all clear and no relay of k in the relay
  pipeline (S1 or the output register): ``active`` and ``rly_en`` clear and ``done_o[k]``
  pulses in the next cycle. The entry is then free for the next action.

States of an entry (``done`` is the one cycle in which the finished condition holds):

=============  ===================================================  ==========================
State          Bits                                                 Leaves on
=============  ===================================================  ==========================
idle           active clear, everything clear                       action with snoops
collecting     active; ``inv`` or ``fwd`` non-zero                  last expected answer
relaying       active; ``inv``, ``fwd`` clear; ``rly`` non-zero or  last relay leaves
               a relay of the entry in S1 or S2
done           active; all clear, no relay in flight                next cycle: idle,
                                                                    ``done_o[k]`` pulse
=============  ===================================================  ==========================

Because each port's answer to an entry has its own bit, the up to ``N_CCP`` INV_ACKs, the up to
``N_CCP`` forward completions and the relay take of one cycle never update the same bit, so none
is lost even when all target one entry, and no popcount or adder is needed: the number of
Inv-Acks still expected is the number of set bits of ``inv``. The per-port bits also detect an
INV_ACK from a port that was not sent an Inv, and they tell the later snoop timeout which port
has not answered (see Not built).

Relaying: ``rly_en`` is set when ``act_rsp_i`` is RSPK_DATA or RSPK_GRANT and the requester is
a coherent port (``act_src_i`` with SRC_IO_B clear and port below N_CCP); the relay destination
is ``{act_src_i[3:0], act_txnid_i}``. For RSPK_COMP and RSPK_PUT_ACK and for I/O requesters the
home only collects.

An action for an entry that is still active is a design error (the tracker holds an entry with
a snoop wait until its ``done``): the load overwrites the state, and the bound checker fires
(``col_load_inactive``).

Relays
------

``ehn_snp_rly``: an ``ehn_rr_arb`` over the TRK_DEPTH entries whose ``rly`` is non-zero grants
one per cycle, and the one-hot grant is registered (S1, TRK_DEPTH flops), so neither the
arbiter's index encoder nor the collection state is behind the arbiter in that cycle. In the
next cycle the new S1 one-hot (``take``) clears the entry's lowest relay bit, from registers
only; in that cycle the entry is left out of the arbitration, because its request still shows
the bit being cleared. An entry with several Inv-Acks to relay is therefore taken at most every
other cycle; with two or more entries relaying, one relay leaves per cycle.

In S2 the registered one-hot selects the entry's destination, kill flag and index (one AND-OR
over the entries: one AND level and a 7-level OR tree for 128 entries, 18 bits; the index is a
constant per entry, so the same tree encodes the one-hot); they are registered into the output
register:
``rly_port_o``, ``rly_txnid_o``, ``rly_hid_o`` (the index zero-extended). S1 moves to S2 when
S2 is empty or its relay leaves; the arbiter takes when S1 is empty or moves, so
``rly_ready_i`` reaches the arbiter's take and the S1 and S2 enables through about three gates.
``busy`` (S1's one-hot and a decoder of S2's index) keeps an entry from finishing while its
relay is in flight, so ``done_o`` follows the last relay.

A relay is dropped (taken at the output register without ``rly_valid_o``, no credit) when its
entry's requester was answered RSPH_ERR (``rly_kill_i``: the tracker wrote RSPH_ERR into the
entry's response, for a timeout, the isolation, the directory or the request itself,
``doc/units/tracker.rst``, Relays after an RSPH_ERR), or for the isolation's stop flag
(Safety). The choice is made once per relay, as it enters S1 (the kill flag of S1's entry
through the S2 select), and kept with it; such relays take part in the arbitration whatever
their port's credits. ``rly_kill_i`` rises in the cycle after the tracker's RSPH_ERR decision;
a relay that entered S1 before that is sent: S1 moves to S2 in the cycle it is loaded (S2 is
empty or its relay leaves, as every relay sent finds room in its queue) and the output register
leaves in the next cycle, so the relay is in the port's relay queue at least one cycle before
the entry's RSPH_ERR can be at the head of the port's tracker response queue (the cycle count
is on the tracker's page). Every relay of a request answered RSPH_ERR that is sent is thus
queued before the RSPH_ERR, and every later one is dropped: no INV_ACK with the txnid follows
the RSPH_ERR that closed the request (``doc/coherent_port.rst``, Error response). The entry's
collection goes on as usual (the Inv-Acks are counted, ``done_o`` follows the last relay taken
or dropped).

Relay credits, per port: a counter starts at ``CCP_HRSP_Q_DEPTH`` (4, the depth of the port's
relay queue in ``ehn_ccp_rsp_port``), falls by one when a relay for the port enters S1 (the
cycle after its grant, port from the S2 select of the S1 one-hot) and is sent, and rises by
one for each ``rly_crd_ret_i`` pulse of the port (a dropped relay is never counted, Safety).
Its eligibility bit is registered: the counter's next value is at least 2, because when it is
read the relay granted in the previous cycle (in S1, counted at the end of this cycle) and the
one granted now are not yet counted. An entry takes part in the arbitration only while its
destination port is eligible (an AND-OR of the eligibility bits with the entry's stored port
decoded; the isolation terms of Safety widen it). So every relay that leaves the output
register finds room in its port's relay queue, ``rly_ready_i`` stays high, and a requester that
stops taking RSP holds only its own relays, in their entries' relay bits; the others' relays go
on. (The relay queue takes 4; a port whose client keeps up gets a relay at least every other
cycle.) Timing: the eligibility adds, before the 128-entry arbiter that was already the unit's
longest path, a decode of the entry's stored 4-bit port and a 16-input AND-OR of registered
bits (about 6 levels, in parallel with the OR of the entry's relay bits), then one OR with
the entry's kill flag; not measured.

Safety
------

Snoop timer (the safety manager's ``tmo_snp_*``, ``doc/units/safety.rst`` Timeouts), per entry:

- ``tmo_start_o[k]`` pulses in the cycle after a load of entry k that leaves something to wait
  for (an Inv-Ack from a port that is not isolated, or a forward answer). A load whose only
  targets are isolated ports with Invs starts no timer.
- ``tmo_stop_o[k]`` pulses in the cycle after the cycle in which entry k's last expected
  answer is counted (``inv`` and ``fwd`` both become clear), whatever counted it: the clients'
  answers, isolation or a snoop timeout. Relays still pending do not hold the timer.
- ``ent_port_o[k]`` is registered every cycle the entry is active from its state registers: the
  lowest port whose ``inv`` bit is set or that holds the expected forward, as {0, port}; so it
  is one cycle behind the state.

Snoop timeout (``tmo_err_valid_i`` with kind TMO_SNP for entry k), in that cycle:

- Every Inv-Ack still expected (``inv``) counts as given: the bit clears and, when the entry
  relays, the relay bit is set, so the requester gets every Inv-Ack it counts, once.
- *cur* and *stale* stay: nothing of this collection is expected any more, so a late answer
  ends *cur* (or counts a stale snoop off) and is reported; if the entry is loaded again
  first, the unanswered *cur* becomes one more stale snoop.
- A forward answer still expected stays expected, and a flag ``fwd_tmo`` is set: from now on
  only direct transfer's forward done from the forwarded port ends it. Direct transfer
  completes that forward's record after the timeout with a poisoned write of the line and then
  exactly one forward done (``doc/units/direct_transfer.rst``, Timeouts), so ``done_o`` follows
  that write and the entry cannot be reused while the done is on its way. An SNP_ACK after the
  timeout is late (reported, no change).
- Any answer to entry k in the timeout's own cycle is late and reported (``flt_illegal_o``): an
  INV_ACK changes nothing more; a forward done in that cycle still ends the forward (direct
  transfer sends nothing more for it); an SNP_ACK changes nothing. Inv-Acks after it are
  reported too, as their bits are clear.
- A timeout for an entry that no longer waits (its last answer was counted in the cycle
  before, see the safety page) changes nothing here.
- The entry then finishes as any other (``done_o`` after its last relay); the tracker answers
  the requester RSPH_ERR (``doc/units/tracker.rst``).

Isolation (``iso_i[p]``):

- An action's snoop to port p is not queued. An Inv to p counts as answered at the load (a
  relay bit is set at once when the entry relays); a forward to p is loaded as expected.
- Every cycle, every Inv-Ack still expected from p counts as answered (relayed when the entry
  relays), so entries loaded before the isolation finish too.
- ``tmo_now_o[k]`` is high while entry k expects a forward answer from an isolated port; the
  safety manager makes its snoop timer due at once, and the snoop timeout above completes it.
- INV_ACK and SNP_ACK from p are ignored (neither counted nor reported); they only count as
  answers for p's unanswered snoops of the entry they name. Forward dones are not masked
  (direct transfer decides on forwarded data). While p is isolated and its queue is empty,
  p's *cur* and *stale* of every entry clear (the client is reset before it leaves
  isolation, ``doc/units/safety.rst``).
- Relays to an isolated requester p are sent as its other responses are, on p's relay credits,
  while its client takes RSP: they complete the DATA or GRANT that the client already has. A
  relay whose request the isolation answered RSPH_ERR is dropped as any such relay is
  (``rly_kill_i``, Relays); a relay is also dropped when it is granted while p is isolated
  and has stopped taking RSP (``rly_stop_i``, the flag by which the tracker drops p's
  responses); such relays take part in the arbitration whatever p's credits, so a dead client
  holds its entries no longer than the tracker's bound. The stop flag is taken as registered
  in the relay's grant cycle and, with the kill flag, decided once as the relay enters S1;
  only a relay that is sent is counted: the credit count is exact whatever the isolation does
  meanwhile (a release with a dropped relay on its way included). ``rly_kill_i`` follows
  ``iso_i`` by two cycles, so no relay of p is granted in the first cycle of p's isolation;
  every relay granted later enters S1 with its entry's kill flag known. Relays decided before
  that (at most the one in S1 and the one in the output register) are sent.
- Relays already in p's relay queue stay there until the client takes them: a client that
  stops taking RSP and is reset receives them after its reset, as it does its tracker
  responses still queued.
- p's queue takes no pushes. Snoops it held before the isolation stay in it and are still offered on p's SNP link: the link's valid is never
  withdrawn while a snoop is offered.

Faults
------

``flt_illegal_o`` (to ``FLT_CCP_ILLEGAL``) pulses once for a cycle with any of the following,
two cycles after the answer (a per-port register of "port n's answer was bad" and the entry it
named, then the lowest such port and its entry into ``flt_illegal_port_o`` /
``flt_illegal_trk_o``):

- an INV_ACK for an entry that expects none from that port (an idle entry, a port that was not
  sent an Inv, or a second INV_ACK from the same port), one that is not the answer of this
  collection's snoop (the late answer of an earlier collection's snoop, Unanswered snoops),
  or one in the cycle of the entry's snoop timeout;
- a forward done for an entry that expects none, or from a port other than the forwarded one,
  or one in the cycle of the entry's snoop timeout (it still ends the forward; the one that
  comes after the timeout is the expected completion);
- an SNP_ACK for an entry that expects no forward answer from that port, one that is not the
  answer of this collection's snoop, or one in the cycle of the entry's snoop timeout or after
  it; any opcode on ``snp_rsp`` other than INV_ACK and SNP_ACK.

None of them changes any state but the unanswered snoop it answers.

Design errors (checked by the bound checkers, not reported in hardware): a push into a full
queue, an action into an active entry, an Inv and a forward to one port, a forward to a port
at or above N_CCP, forward kind 3.

Bound checkers
--------------

``dv/assertions/snoop/`` (listed in ``snoop_chk.f``; bound by module type in
``ehn_snp_bind.sv``):

- ``ehn_snp_chk`` on ``ehn_snp``: ``snp_push_not_full`` (a push only while the queue can take
  it), ``snp_act_fwd_legal``, ``snp_act_fwd_port``, ``snp_act_fwd_no_inv``, ``snp_rly_take_onehot``,
  ``snp_rly_take_req``.
- ``ehn_snp_q_chk`` on ``ehn_snp_q``: ``sq_outq_room`` (a word written into the output FIFO
  finds it not full: the read-ahead rule), ``sq_ram_room`` (no push into a full RAM).
- ``ehn_snp_col_chk`` on ``ehn_snp_col``: ``col_load_inactive``, ``col_load_expects``,
  ``col_inactive_clear``, ``col_rly_only_relaying``, ``col_inv_rly_exclusive``,
  ``col_done_pulse``, ``col_done_inactive``.
- ``ehn_hs_chk`` on the ``rly_*`` channel and ``ehn_onehot_chk`` (one-hot or zero) on the S1
  grant register, at ``ehn_snp_rly``.

The queue FIFOs and the arbiter carry the common-cell checkers (``dv/assertions/common``); the
SNP links are checked at the ports of ``ehn_top``. Every property is a clocked assertion of one
expression, the form that Verilator checks and that Yosys/sby can prove; none has been run
under sby.

Not built
---------


Back-invalidation needs nothing of its own here: its snoops are the EVICT action's Inv and
recall (Fwd-GetM), issued and collected like any action's with the victim entry as hid; a
recall has ``act_rsp`` RSPK_NONE, so nothing is relayed and the home collects.

Verification
------------

The runs below up to the ``SNPQ_RESERVE`` copy were made on the previous revision of the unit
(16-entry queues behind a ``space_ok`` reserve, no safety ports) and were not repeated on this
one; what was run on this revision is listed at the end.

Run on the previous revision (a smoke driver in the build folder, not committed; tests of the
unit are written by others from the specification):

- Verilator 5.052 ``--lint-only -Wall`` and slang on ``ehn_snp`` with (N_CCP, TRK_DEPTH, PA_W)
  = (8, 128, 40), (2, 16, 40), (1, 8, 32), (16, 128, 52), (3, 32, 40): no warnings.
- Yosys ``read_slang``, ``hierarchy``, ``proc``, ``flatten``, ``check -assert``, no latch
  cells, for soc-cluster and edge-pair parameters.
- Verible format check with ``lint/verible_format.flags`` on every file of ``rtl/snoop`` and
  ``dv/assertions/snoop``.
- Smoke driver (Verilator ``--assert``, random initial state, all checkers of this page and the
  common-cell checkers bound): random actions from a tracker model that takes lookups only while
  ``space_ok`` is high, with forwards, invalidation masks and response kinds at random; clients
  that stall their SNP links in bursts and answer in order after random delays; random
  ``rly_ready``. Checked against the driver's own expectations: payload, parity and per-port
  order of every snoop, the number and destination of relays per entry, ``done`` only after the
  last answer and relay, every entry finished after the drain; then, directed, the idle latency
  (action in ``t``, snoop valid in ``t+1``), the three illegal-answer kinds (each pulses
  ``flt_illegal_o`` once; the legal INV_ACK that follows does not) and one relay (INV_ACK event
  in ``e``, ``rly_valid`` in ``e+3``; relay handshake in ``h``, ``done_o`` in ``h+2``). 19 runs of
  40,000 cycles per configuration (7 seeds, 3 load and stall mixes): all pass, no assertion
  fired; the most heavily stalled runs fill a queue to 16 without a refused push.
- The same driver on a copy with ``SNPQ_RESERVE`` = 4, soc-cluster parameters, heaviest load:
  ``snp_push_not_full`` fires in each of 4 seeds. (On edge-pair parameters the driver's tracker
  model, limited by 16 entries, did not reach the worst case in 3 seeds: the reserve bound is
  tight only for back-to-back actions to one stalled port.)
- Not run on the previous revision: sby proofs of the checker properties, the unit inside
  ``ehn_top`` under the top-level tests, ASAP7 synthesis and timing.

Run on this revision (TRK_DEPTH-deep queues, relay credits, safety ports), all at the top
level, edge-pair, with every bound checker of this page and the common cells:

- ``make lint-edge-pair lint-soc-cluster`` (Verilator -Wall, slang), Verible format,
  ``make elab-edge-pair elab-soc-cluster``: clean.
- ``dv/run.py --config edge-pair``: read_miss, random_mix, write_back, share_mesi,
  share_moesi, share_mesif, race_putm_fwd_getm, race_inv_upgrade, race_evict_mesi,
  race_evict_moesi, set_pressure, many_lines_mesi, deep_outstanding, fwd_gets_latency_idle
  (7 cycles), reg_driver: pass, no checker fired. stalled_client: the SNP case's ratio 0.969
  and the RSP case's 1.010 meet 0.9 (the SNP case stopped all lookups before); the test fails
  on the DAT case (0.000, direct transfer). The safety tests of ``doc/test_plan.rst`` that
  need only this unit (fault_ccp_illegal) pass; those that need the tracker's error
  completion fail until it is merged (see the safety page).
- Not run: the unit bench smoke driver on this revision, soc-cluster simulation, sby, ASAP7
  synthesis and timing of the unit.

Run on the revision with ``busy_o`` and the unanswered-snoop counts (*cur*, *stale*,
``ans_ok_o``, ``empty_o`` of the queues); tests of them are written by others from this page:
``make lint-edge-pair``, ``lint-format`` and ``elab-edge-pair`` clean; in edge-pair the
top-level tests listed on ``doc/units/direct_transfer.rst`` (Verification, this revision)
passed or failed only as their known-issue lines say, fault_snp_tmo included (its silent owner
takes snoops and never answers them: its counts saturate and nothing of it is counted). A first
form that sent a port no new snoop of an entry with an unanswered one (an immediate timeout
instead) failed fault_snp_tmo (no snoop to the owner for a reused entry) and was replaced.
Not run: soc-cluster, sby, ASAP7.

Run on the revision with the isolated requester's relays sent while its client takes RSP
(``rly_stop_i``, ``rly_kill_i``, ``rly_crd_ok_o``; the tracker's side on its page, Isolation):
``make lint CONFIG=edge-pair`` clean; the tracker's unit bench (16-entry set, 15 tests)
passed; the whole edge-pair top-level suite (154 tests, fixed seeds, every bound checker)
passed or failed only as their known-issue lines say. In edge-pair and in a four-port
MESI-class build (N_CCP 4, TRK_DEPTH 32), before and after the change: safety_isolation,
safety_iso_sw_hw, safety_two_faults, iso_comp_ack_held, iso_rsp_burst, iso_dat_beat0_held,
iso_dat_beat1_held, iso_dat_committed, iso_atomic_held, iso_release_mesif_fwd (four-port build
only; skipped in edge-pair as listed), race_inv_upgrade, race_inv_upgrade_mesif and
stalled_client pass; fault_iso_auto and stalled_client_kinds fail with the same messages and
figures before and after. Development checks in the four-port build (not committed: the tests
of this behaviour are written by others from this page): a GetM with ack count 2 whose DATA
(from memory, MESI; from an O owner, MOESI) or GRANT (owner upgrade, MOESI) has reached the
requester, which is then isolated while one sharer stalls its SNP link for 400 cycles, gets
its second INV_ACK and sends COMP_ACK, and the home goes idle; with the requester also holding
its RSP link not ready from the isolation on, the home goes idle with the relay queued, and
the client completes when it takes RSP again; isolated right after its GetM (DATA not yet
offered), the requester gets RSPH_ERR and no INV_ACK; with its RSP link held not ready before
the isolation and eight reads of it answered RSPH_ERR (its response queue full, the port
stopped 256 cycles later, the other RSPH_ERRs dropped), the Inv-Ack that comes after that is
dropped too and the home goes idle. Before the change the first three did not complete within
3,000 cycles (one INV_ACK only). Not run: soc-cluster, sby, ASAP7, and a stop set by the
relay credits alone (four relays waiting for a stopped client: an ack count of 4 or more, five
MESI-class ports).
