Direct transfer
===============

Direct transfer (``rtl/dtx``) sends memory read data and data forwarded by an owning client to
its destination: the requester's home-to-client DAT link (a coherent requester), the I/O
bridge's line stream of the requester's I/O port (``iod_*``, a requester with ``SRC_IO_B``
set), or the atomic unit's line input (``at_ln_*``, an ATOMIC). It sends the atomic unit's old
line (``at_rt_*``) to the requester's DAT link, drops the data of speculative reads that the
protocol engine did not use, and hands dirty forwarded lines that must reach memory to the
memory interface (``swb_*``). Data routes itself: a memory beat carries its tracker entry (the
AXI read ID), a forwarded beat the hid of the snoop it answers, and the entry's routing record,
written by the protocol-engine action, names the destination. Every line is assembled before it is
routed, so beats of different entries may interleave on any input, and every destination has its own
line slot. The safety manager's timeouts (``tmo_*``) drop a timed-out entry's memory line (one
that had not arrived) and complete a forward whose owner never answered. Interfaces are fixed
in ``doc/architecture.rst`` (sections "Interfaces between units" and "Snoop path interfaces");
the DAT links in ``doc/coherent_port.rst``.

=====================  ===================================================================
Module                 Function
=====================  ===================================================================
``ehn_dtx``            Record writes from the action, N_MEM memory streams, the
                       forwarded-data lane, one old-line return register per coherent port,
                       N_CCP + N_IOP destination slots and the atomic line register, done
                       events, timeout intake.
``ehn_dtx_tbl``        Routing table: per tracker entry a memory record, a forward record and
                       the destination fields (flops); the forwarded line's address in a 1R1W
                       RAM written by actions; the pick of forwards that a snoop timeout
                       completes.
``ehn_dtx_mstrm``      One memory stream: two park RAMs (one per beat) indexed by entry, the
                       complete flags, round-robin pick of a line that may leave, record
                       lookup, offer stage. A second instance is the lane's park.
``ehn_dtx_fwd``        Forwarded data: per answering port a beat-0 register, one lane merged
                       from all ports and the timeout pick (round-robin, whole lines), record
                       lookup, decided-line register, write-back register driving
                       ``swb_*``, done and stray events.
``ehn_dtx_dec``        Decided-line register of the lane: the line with its record, formatted
                       as it will appear on the link (``ehn_dtx_word``).
``ehn_dtx_word``       Queue-word formatting (combinational): ``ehn_dtx_fmt`` and the data
                       parity of both beats; used by the lane's decided-line register and the
                       old-line return.
``ehn_dtx_fmt``        Formatting of a decision (combinational): destination one-hot, hid,
                       control parity of both beats; used by the streams and the lane.
``ehn_dtx_dq``         One destination port: round-robin arbiter over its line sources (N_MEM
                       + 3 for a coherent port, N_MEM + 2 for an I/O port), one line slot, the
                       link's beat select, the registered room flag.
``ehn_dtx_at``         The atomic unit's line input: round-robin arbiter over the N_MEM + 2
                       line sources, one line register driving ``at_ln_*``.
``ehn_dtx_sel``        Source choice of one destination (used by ``ehn_dtx_dq`` and
                       ``ehn_dtx_at``): round-robin arbiter over the sources' registered
                       requests, take while the destination has room, one-hot AND-OR select of
                       the granted line.
``ehn_dtx_fields.vh``  Field layouts shared by the modules.
=====================  ===================================================================

Signal prefixes: ``dtx_`` (``ehn_dtx``), ``ent_`` (table entry), ``ms_`` (memory stream), ``fw_``
(forwarded data), ``dc_`` (decided-line register), ``fmt_`` (formatting), ``dq_`` (destination
slot); ``_q`` / ``_d`` a register and its next value.

Configuration
-------------

=============  ===============================================================================
Parameter      Meaning
=============  ===============================================================================
``N_CCP``      coherent ports, 1 to 16: one DAT link and destination slot each, one
               forwarded-data input each
``N_IOP``      I/O ports, 1 to 8: one line stream (``iod_*``) and destination slot each
``N_MEM``      memory read-data streams, 1, 2 or 4
``TRK_DEPTH``  tracker entries, power of 2 from 8 to 128: routing-table entries and the depth
               of each memory stream's park RAM; the hid sent is the entry index, zero-extended
               to ``CCP_HID_W``
``PA_W``       physical address width, 32 to 52: ``act_line`` and ``swb_line``
               are ``LINE_W = PA_W - 6`` bits
=============  ===============================================================================

All are checked at elaboration. No run-time configuration. Each destination holds one line
in its slot; the memory streams and the lane's park hold one line per tracker entry.

Storage per configuration (1R1W RAMs behind ``ehn_ram_2p``, which maps an array of more than
4,096 bits to ASAP7 fakeregfile macros and keeps smaller ones in flops):

==================================  ================================  ========================
Array                               soc-cluster                       edge-pair
==================================  ================================  ========================
park RAMs per memory stream and of  2 x 128 x 256 (macros), 2         2 x 16 x 256 (flops), 1
the lane's park (one per beat)      streams and the park              stream and the park
line RAM (action)                   128 x 34 (macros)                 16 x 34 (flops)
==================================  ================================  ========================

Ports
-----

=========================  ======  =============================================================
Signal                     Dir     Meaning
=========================  ======  =============================================================
``clk``, ``rst_n``         in      core clock, active-low asynchronous reset
``act_valid_i``,           in      protocol-engine action (event, no ready): entry, requester,
``act_trk_i`` ..                   txnid, data source, speculative read issued, memory read
``act_fwd_port_i``                 needed, line (``act_line_i``), forward kind (``act_fwd_i``)
                                   and its target port (``act_fwd_port_i``), ``act_snp_wb_i``,
                                   response kind, grant, ack count; ``act_fwd_clean_i``: the
                                   target is the MESIF forwarder (DIR_F)
``mr_valid_i``,            in      the tracker's memory read issue, observed: a handshake
``mr_ready_i``,                    (``mr_valid & mr_ready``) is a read issued for entry
``mr_trk_i``                       ``mr_trk`` (it clears a kill left by a timeout, see Timeouts)
``dtx_rd_ok_o``            out     [N_CCP], registered: bit p is 1 when coherent port p may be
                                   issued one more memory read (it has a line slot for it);
                                   the tracker masks its read choice with it. Constant 1 (see
                                   `Read admission`_)
``tmo_valid_i``,           in      the safety manager's timeout report (event, registered in
``tmo_kind_i``,                    the safety manager): TMO_MEM and TMO_SNP act here (see
``tmo_trk_i``                      Timeouts), TMO_REQ is ignored
``tmo_snp_rearm_o``        out     [TRK_DEPTH] a forwarded line of the entry decided (see
                                   Timeouts, Restart), to the safety manager's snoop timer
                                   restart input
``tmo_mem_arrived_o``      out     [TRK_DEPTH] level: the entry's memory line is complete in a
                                   memory stream (the OR of the streams' registered complete
                                   flags; from the cycle after its beat 1 until the cycle
                                   after it leaves), to the safety manager, which holds the
                                   entry's memory timer stopped (see Timeouts, Arrival)
``cmt_o``                  out     [TRK_DEPTH] registered: a line of the entry was committed in
                                   the previous cycle (a memory line taken by its destination,
                                   a forwarded line decided; no timeout drops it any more), to
                                   the tracker's ``dtx_cmt_i``
``sent_o``                 out     [TRK_DEPTH] registered: a line of the entry (its hid) had
                                   its beat 0 offered on a coherent port's DAT link for the
                                   first time in the previous cycle (it completes there,
                                   isolated or not), to the tracker's ``dtx_sent_i``
``iso_i``                  in      [N_CCP] the safety manager's port isolation (HN_ISO, level):
                                   an isolated port's lines are dropped where they wait, its
                                   slot discards a line not yet offered at one beat per cycle,
                                   and a line already offered on its link completes there
``snp_busy_i``             in      [TRK_DEPTH] the snoop unit's collection state per entry
                                   (registered level): an ATOMIC's line waits while it is high
                                   (`Atomic lines`_)
``snp_ans_ok_i``           in      [TRK_DEPTH x N_CCP] the snoop unit's ``ans_ok_o``
                                   (registered): bit k*N_CCP+n, a line of port n naming entry
                                   k answers the snoop now in entry k's collection
``ans_port_o``,            out     a forwarded line of port n (one-hot) naming entry
``ans_trk_o``                      ``ans_trk_o`` left the lane register, taken or a stray
                                   (registered event), to the snoop unit
``md_*``                   in/out  memory read data, one valid/ready stream per memory port:
                                   entry (``md_trk``), beat (``md_beat``, the entry's own beat
                                   count), ``md_last``, 256 data bits, poison; beats of
                                   different entries may interleave beat by beat
``sd_*``                   in/out  forwarded data, one valid/ready stream per coherent port n
                                   (the answering port): opcode (DATC_SNP_CLEAN or
                                   DATC_SNP_DIRTY), hid (entry in the low ``TRK_W`` bits), beat,
                                   256 data bits, poison; beats of one answer contiguous, beat 0
                                   first
``swb_*``                  out/in  memory write-back, valid/ready, driven from the lane's
                                   write-back register: entry, line, 512 data bits (beat 0 in
                                   bits 255:0), poison
``fwd_done_valid_o``,      out     per answering port n, a registered pulse when port n's
``fwd_done_trk_o``                 answer has been delivered (or dropped) and, where needed,
                                   taken on ``swb_*``
``rd_done_valid_o``,       out     per memory stream, a registered pulse when a read's line has
``rd_done_trk_o``                  been written into its destination slot or dropped
``stray_valid_o``,         out     a registered pulse when a forwarded line names an entry with
``stray_port_o``                   no forward record waiting for an answer from its port (none
                                   written, the answer already taken, timed out, or another
                                   target port: the line is dropped);
                                   the answering port. ``ehn_top`` ORs it into FLT_CCP_ILLEGAL
``at_ln_valid_o``,         out/in  line to the atomic unit (``ln_*`` of its page), valid/ready,
``at_ln_ready_i``,                 from a register: entry (``at_ln_trk``, the read's ARID or
``at_ln_trk_o``,                   the snoop's hid), 512 data bits (beat 0 in bits 255:0), the
``at_ln_data_o``,                  OR of both beats' poison. ``rd_done`` / ``fwd_done`` pulse
``at_ln_poison_o``                 when the line enters the register
``at_rt_valid_i``,         in/out  the atomic unit's old line (``rt_*`` of its page),
``at_rt_ready_o``,                 valid/ready: entry (the DATA's hid), requester port, txnid,
``at_rt_trk_i``,                   512 data bits, poison (set on both beats). Sent on the
``at_rt_port_i``,                  requester's DAT link as DATA, GRANT_NONE, ack count 0.
``at_rt_txnid_i``,                 ``at_rt_ready_o`` is the registered "empty" of the return
``at_rt_data_i``,                  register of port ``at_rt_port`` (one register per port)
``at_rt_poison_i``
``iod_valid_o`` ..         out     per I/O port a line stream to the I/O bridge (``dat_*`` of its
``iod_err_o``                      page), valid only (the bridge takes every beat): txnid, hid,
                                   beat, 256 data bits, poison, err (0: an error is an RSPH_ERR
                                   on the response path). Two beats per line, beat 0 first,
                                   contiguous; one beat per cycle
``ccp_hdat_*``             out/in  home-to-client DAT link of every port
=========================  ======  =============================================================

Routing table
-------------

One entry per tracker entry (``ehn_dtx_tbl``), with two records:

==================  ===========================================================================
Record              Written by ...
==================  ===========================================================================
memory record       an action with ``act_spec_rd`` or ``act_mem_rd`` (memory data is coming).
                    ROUTE when ``act_data_src`` is DSRC_MEM, ``act_rsp`` is RSPK_DATA and the
                    requester is a coherent port (``SRC_IO_B`` clear, ``act_src[3:0]`` <
                    N_CCP) or an I/O port (``SRC_IO_B`` set, ``act_src[3:0]`` < N_IOP); DROP
                    otherwise (owner data, no data, an error, uncorrectable or full-set
                    outcome: the speculative read's data is consumed and discarded).
                    *Kill* is set by a timeout (see Timeouts): a killed record reads as
                    decided DROP whatever was written.
forward record      an action with ``act_fwd`` not SNPK_NONE: pending, with flags *route* when
                    ``act_data_src`` is DSRC_OWNER, ``act_rsp`` is RSPK_DATA and the requester
                    is a coherent or I/O port; *write back if dirty* when ``act_snp_wb`` is set
                    or no DATA goes to the requester; *clean* when ``act_fwd_clean_i`` (the
                    target is the MESIF forwarder of a DIR_F line); the target port
                    (``act_fwd_port``); the line (``act_line``) into the action line RAM.
                    *Answered* is set when the lane takes the forward's answer, *timed out*
                    by a snoop timeout of a pending forward with no answer taken, *issued*
                    when a timed-out record is picked for completion (see Timeouts). The
                    record waits for an answer while pending and neither answered nor timed
                    out.
(empty)             every action that writes no forward record empties it (a record left
                    pending by a forward answered with SNP_ACK ends there).
destination fields  an action that writes either record: destination kind (below), requester
                    port (the low four bits of ``act_src``), txnid, grant, ack count (an entry
                    has one action per allocation)
==================  ===========================================================================

Destination kind (``DTX_KIND_*`` in ``ehn_dtx_fields.vh``) of a routed record: AT for a
coherent requester's action with grant GRANT_NONE (an ATOMIC, rows AT1 to AT3) while the atomic
destination is in use (below); IOP for an I/O requester; CCP otherwise. The one-hot
destination of a line (``ehn_dtx_fmt``) has N_CCP + N_IOP + 1 bits: the coherent ports, the I/O
ports, the atomic unit.

The atomic destination is in use once ``at_ln_ready_i`` has been high in a cycle after reset (a
registered flag that stays set until reset; the atomic unit's ``ln_ready`` is high whenever its
pipeline is empty, so from the second cycle after reset). ``ehn_top`` ties ``at_ln_ready_i``
low while the atomic unit is not wired: the flag stays clear, and an ATOMIC's memory or owner
line goes to the requester as DATA with GRANT_NONE, as an ordinary DATA.

Forwarded-data routing, as the rule table of ``doc/protocol.rst`` makes it (every forward row
has data source ``owner``):

=========================  =======================  =========================  ===============
Rows                       Requester receives       SNP_CLEAN answer           SNP_DIRTY answer
=========================  =======================  =========================  ===============
GS6, GS8, GV3 (``wb``)     DATA                     DATA                       DATA and memory
GS7, GS10, GS13, GM5,      DATA                     DATA                       DATA
GM7, GV2, GV4
AT3                        DATA (GRANT_NONE), or    the line                   the line
                           the atomic unit's line
                           input when in use
PV3                        COMP (no DATA)           dropped                    memory; dropped for
                                                                                a full-line I/O PutV
=========================  =======================  =========================  ===============

A SNP_DIRTY answer is written to memory when the record's *write back if dirty* flag is set;
the opcode of the answer's last beat decides (the client sends one opcode for both beats).
For PV3 this writes the owner's dirty line before the PutV's bytes (the tracker issues the
PutV's write only after the snoop unit's done, which waits for ``fwd_done``, which waits for the
``swb`` handshake). A full-line I/O PutV (``act_io_full_i``: the I/O bridge's full-line lookup
of the action's source and txnid, ``doc/units/iobridge.rst``) clears the flag: every byte is
replaced by the PutV, so the owner's line is dropped and no merge is needed.

Bits per entry: memory record 3 reset flops (decided, route, kill); forward record 6 reset flops
(pending, route, write back if dirty, answered, timed out, issued) and 5 flops with a write
enable (clean, target port 4); destination fields 20 flops (kind 2, port 4, txnid 6, grant 3,
ack count 5) with a write enable; line 34 RAM bits (PA_W 40). A record returns to empty one
cycle after its done pulse (the clear ports take the registered ``rd_done`` of every stream and
the registered forward done); a write and a clear of one record in the same cycle leave it
written; a write is visible to lookups from the next cycle. Entry write enables are ``valid & (trk
== i)`` compares; no indexed part-select or shift decoder.

Lookup ports: one per memory stream (decided, route, 18 destination bits) and one for the
forwarded-data lane (pending, route, write back if dirty, timed out, clean, target port, 18
destination bits), each a
TRK_DEPTH:1 one-hot AND-OR select of flops, the one-hot decoded from a registered index (the
memory interface's ``md_trk`` register or the stream's line register; the lane register). The
line RAM is read by the lane register's entry in the cycle the lane register moves on; the
word arrives with the decided-line register.

The tracker guarantees that an entry has at most one memory read and one forward outstanding
and is written again only after its ``rd_done`` and its snoop unit's done. A write to an entry
whose data is still arriving would reroute that data; it is not detected here.

Memory streams
--------------

Per memory port (``ehn_dtx_mstrm``), routed by ``md_trk`` and ``md_beat`` only. A memory line
never waits in the stream for its destination: it waits parked in its entry's own words.

- Park. Every beat is written at its handshake into the beat's park RAM (two 1R1W RAMs per
  stream, one per beat, ``TRK_DEPTH`` words of 256 bits, behind ``ehn_ram_2p``) at address
  ``md_trk``; its poison into a flop of the entry and beat (2 x ``TRK_DEPTH`` flops). Beat 1
  sets the entry's *complete* flag. ``md_ready`` is constant 1: the entry's words are its own
  (the tracker issues an entry's next read only after this one's ``rd_done``), so the stream
  never stops the memory interface's R channel. ``md_last`` is not used (a line is two beats;
  ``md_beat`` names the beat).
- Candidates. An entry may leave when it is complete, not in the pick register or the offer
  stage, and the table's *ok* flag of the entry is set: its memory record is decided and DROP,
  or ROUTE and its destination has room. *ok* is combinational from the records and the
  destinations' room flags, which are registered once, in the destination: a port's slot is
  empty, or its link took the beat offered in the previous cycle (a moving link: the held
  line leaves within two cycles, so a line offered two cycles later usually finds room); the
  atomic line register is empty and the entry's snoop collection is finished (see `Atomic
  lines`_). A line whose action has not arrived is not a candidate; it waits parked.
- Pick. In every cycle (the offer stage is free in every cycle) the pick register takes the line
  that this cycle's beat 1 completes, if that entry's *ok* flag is set; otherwise a round-robin
  arbiter (``ehn_rr_arb``, ``TRK_DEPTH`` requesters) grants one candidate. A beat 1 comes at most
  every other cycle, so the arbiter gets the register at least every other cycle. The register holds
  the entry one-hot and its index. The pick register looks up the entry's memory record (one-hot
  AND-OR select in the table), selects its poison flops and formats the decision (destination
  one-hot, hid, both beats' control parity, ``ehn_dtx_fmt``).
- Read and offer. The pick moves into the offer stage in the next cycle with its decision and
  both park RAMs read the entry; in the offer stage the beats are the RAMs' outputs (data
  parity computed there). A ROUTE line requests its destination (registered requests) for
  one cycle; a DROP line leaves at once. A ROUTE line not taken in its cycle of offer (it lost
  to another source, or the slot had no room) goes back at once: the entry stays complete and
  is picked again when its destination shows room (the arbiter has moved past it), and the
  stream's next pick is offered in the next cycle. The take commits the line (see Timeouts,
  Commit); a line given back is still the stream's and may yet be dropped by an isolation,
  never by a timeout (its memory timer was stopped when it arrived).
  ``rd_done`` pulses (registered) the cycle after a line leaves (taken or dropped) and the
  entry's complete flag clears.
- The pick register and the offer stage each hold one line, so the stream moves up to one
  line per cycle; it receives at most one line per two cycles (one beat per cycle).

Forwarded data
--------------

``ehn_dtx_fwd``: per answering port n a beat-0 register (data, poison, entry from the hid).
``sd_ready[n]`` for beat 0 is the registered "beat-0 register empty"; for beat 1 it is port n's
grant on the lane. A port requests the lane when its beat-0 register is full, beat 1 is on its
input and the lane register is empty; a round-robin arbiter (``ehn_rr_arb``, N_CCP + 1
requesters: the ports and the table's timeout pick, registered requests) grants one, and the whole
line (beat 0 from the register, beat 1 from the input) is written into the lane register. A port
whose client pauses between its two beats holds only its own beat-0 register; no other port waits
for it.

At the lane register the entry's forward record is looked up:

- not waiting for an answer from this port (no forward of this entry is outstanding, its
  answer was already taken, it timed out, the answering port is not the record's target
  port, or the snoop unit's ``snp_ans_ok_i`` bit of the entry and port is clear: the line is
  not the answer of the snoop now in collection, but a late answer of a port whose snoop of an
  earlier allocation of the entry timed out, the target port itself included, or a protocol
  error): the line is a stray answer; it is dropped and ``stray_valid_o`` pulses with the
  port. Nothing else waits for it.

Every line that leaves the lane register from an answering port (moved on or dropped as a
stray) is reported to the snoop unit (``ans_port_o`` one-hot, ``ans_trk_o``, registered): it
is that port's answer naming the entry (``doc/units/snoop.rst``, Unanswered snoops).
- waiting: the line moves into the lane's decided-line register with its flags (route,
  write back = dirty and *write back if dirty*) and the target port, the record is marked
  answered, and the line RAM is read in the same cycle and its word is kept with it.
  A snoop timeout of the entry in that cycle clears *route* (the DATA is not sent).

The decided-line register requests its destination slot (when routed); its DAT side's "done"
is a registered flag. A routed line that its destination has not taken in two cycles of offer
is written into the lane's park in the next two cycles (beat 0, then beat 1) and its DAT side
counts as done. When the DAT side is done, a line to be written back moves into the lane's
write-back register (entry, line address from the action line RAM, 512 data bits, the OR of
both beats' poison and of a snoop timeout's kill, the done port) if it is empty or its line
is taken on ``swb_*`` in that cycle, and the decided-line register leaves; a line not written
back leaves at once. The write-back register drives ``swb_*``; a snoop timeout of its entry
while it waits poisons the write. So a full write-back buffer in the memory interface holds
the write-back register and, behind it, only the next line to be written back: lines that
are not written back keep flowing through the lane. ``fwd_done`` (n = the answering port)
and the table's forward clear take the registered done event: the decided-line register's
leave for a line not written back, the ``swb`` handshake for one written back (in a cycle
with that handshake a line without write-back leaves one cycle later: one done per cycle).
A forward is thus done when its line has entered the requester's slot or the park (or needs
no DAT) and, when written back, the memory interface has taken it.

The lane's park is a second instance of the memory stream's module (``ehn_dtx_mstrm``, see
`Memory streams`_) fed by the decided-line register instead of ``md_*``: lines parked by entry
(an entry has at most one forward outstanding, so the park never overflows), picked round-robin
when the table's room flag of the entry's destination is set, looked up by the entry's
destination fields alone (routed unless the requester is an isolated coherent port; the
forward record has been cleared), and offered to the destination for one cycle at a time. A
parked line was committed when it was decided: the park takes no timeout report and its
offers restart no timer and commit nothing. It is one more line source of every
destination. A stopped destination thus holds the lane for at most four cycles per line, and
never the owners' DAT links or the other requesters' data.

Destination slots
-----------------

Per coherent port (``ehn_dtx_dq``): a round-robin arbiter over the N_MEM + 3 line sources that
request the port (the memory streams, the lane, the lane's park, the old-line return) (registered
requests: the sources' valid and destination one-hot), one line slot, and the DAT link: valid is the
slot's valid; the fields come from the slot with a registered beat index selecting beat 0, then beat
1. The slot takes a new line when it is empty or in the cycle its beat 1 is taken, so the link runs
at one beat per cycle; ``take`` thus depends combinationally on ``ccp_hdat_ready`` (through the
arbiter's grant into the sources' leave logic), never on ``md_ready`` or ``sd_ready``. A line's two
beats are always contiguous on the link.

Each slot also gives a registered room flag to the memory streams' and the park's picks:
the slot is empty, or its link took the beat offered in the previous cycle (``ready``
registered high). The table uses the flag as it is in the entries' *ok* flags (registered
once), and a line picked on it is offered two cycles after the room flag, for one cycle. A
slot holding a line on a moving link sends that line's beat 1 within two cycles and takes
the next line then; a line that finds the slot busy goes back to its stream at once and is
picked again. A stopped link lowers the flag while its slot holds a line, so no more lines
are picked for it; lines picked in the two cycles before it stopped are offered once and go
back.

While ``iso_i[p]`` is high, port p's lines are dropped where they wait: the table reads a
record of kind CCP whose port is isolated as not routed (the memory streams drop the line,
the lane moves it with no DAT side, the park's lookup reads route clear and its room flag
set), and port p's old-line return register discards its word instead of offering it. The
slot takes the lines still offered to it (picked before the isolation) and discards, beat by
beat with ``ccp_hdat_valid`` low, a line that has not been offered on the link. A line whose
beat the link has been offered (``ccp_hdat_valid`` high in an earlier cycle: a registered
*live* flag of the slot, cleared when its beat 1 leaves) completes under the link's rules:
the offered beat stays valid with its payload until it is taken, and beat 1 follows beat 0.
The first cycle of a line's beat 0 on the link (``live_o`` of the slot, ``ccp_hdat_valid``
high and the *live* flag clear) is reported to the tracker by the line's hid (``sent_o``,
registered one-hot per entry: an N_CCP-input OR of hid compares per entry): the tracker sends
no isolation RSPH_ERR for that entry, and every other line of the isolated port, committed
or not, is discarded with the RSPH_ERR as its request's answer.
So every read and forward of the port's entries finishes (``rd_done``, ``fwd_done``) without
its DAT link, except the one line already on the link, which waits for the client like any
offered beat (it holds only that port's slot).

Per I/O port the same module with the N_MEM + 2 sources that can name an I/O requester (the
streams, the lane and its park) and its link ready tied high: the I/O bridge takes every beat, so
the slot sends a line in two cycles and takes the next in the cycle of its beat 1. The DAT link
fields the bridge has no use for (grant, ack count, parities) are left unconnected.

The atomic unit's line input (``ehn_dtx_at``): a round-robin arbiter over the same N_MEM + 2
sources and one line register (entry from the word's hid, both beats' data, the OR of both
poison bits) driving ``at_ln_*``; it takes a line when empty or in the cycle ``at_ln_ready``
takes its line. The lane never offers to it (its request bit is tied 0, see `Atomic lines`_).

Atomic lines
------------

An ATOMIC's DATA (GRANT_NONE, ack count 0) is the point at which the atomic is performed for
its requester, which cannot wait for Inv-Acks; so the atomic unit gets the line only when the
entry's snoop collection is finished (``snp_busy_i[k]`` low: the snoop unit's registered
collection state, high from the cycle after the action's snoops are loaded until the cycle
after the last answer is counted): every holder's Inv-Ack counted and, for AT3, the owner's
line done. The old line and the result's write-back then follow every invalidation. The
line waits by entry, never in a structure shared by the ports:

- AT1 and AT2, memory line: the table's room of a record of kind AT includes
  ``~snp_busy_i[k]``, so the line stays in its stream's park RAMs (its entry's own words) and
  is not a candidate; the stream's other lines are picked as usual. Memory has answered: like
  every complete memory line it holds the entry's memory timer stopped
  (``tmo_mem_arrived_o``), and the wait is timed by the snoop timer. The line is committed
  when the atomic unit's line register takes it (``cmt_o``). A snoop timeout counts the
  missing Inv-Acks as given (the collection finishes), and the line then goes to the atomic
  unit (the tracker sends no RSPH_ERR for an action with invalidations only and keeps the
  atomic done wait).
- AT3, the owner's line: the lane's decided-line register holds it while the forward is not
  yet done, so the collection is never finished then; the lane's request to the atomic unit
  is tied 0 and the line goes to the lane's park in the lane's four cycles, which gives the
  forward done. The line was committed in its first cycle in the decided-line register, as
  every forwarded line is. It leaves the park when the collection is finished (the same room
  term). A snoop timeout of the entry while it is parked is a silent sharer's (the owner's
  answer has been counted): the missing Inv-Ack is counted as given, the collection
  finishes, and the parked line goes to the atomic unit; the tracker sends no RSPH_ERR (the
  line is committed, ``doc/units/tracker.rst``, Error completion) and keeps the atomic done
  wait. The unit computes on the owner's line, writes the result back (the owner's dirty data
  with it) and returns the old line as the ATOMIC's DATA.

So a client that stops its SNP link delays only the atomics whose lines it holds as a sharer
or owner; their lines wait in their entries' places, and other atomics' lines pass them.

The old-line return (``at_rt_*``) is formatted once (``ehn_dtx_word``, fields {CCP,
``at_rt_port``, ``at_rt_txnid``, GRANT_NONE, ack count 0}, poison on both beats, parities
computed there) into the return register of its requester's port (one per coherent port,
valid flag reset, word with an enable), which requests that port's slot only and leaves when
taken; ``at_rt_ready_o`` is the registered "empty" of the register that ``at_rt_port``
names. A port's register takes a return every other cycle, its link's rate; a requester that
stops taking DAT holds only its own register.

Parity is even: ``dpar[i]`` = XOR of ``data[64i+63:64i]``, computed where a beat enters
(memory beat 1 at the input, memory beat 0 at the park RAM's output, forwarded beats at the
lane's decided-line register); ``cpar`` = XOR of {opcode (DATH_DATA), txnid, hid, grant,
ack_cnt, beat, poison, err (0)}, computed for both beats with the decision (``ehn_dtx_fmt``).
The poison of a forwarded beat is the ingress's (the client's poison ORed with its parity
check); of a memory beat the memory interface's (SLVERR or DECERR).

Read admission
--------------

``dtx_rd_ok_o`` bit p tells the tracker that coherent port p may be issued one more memory read
(the tracker masks its read choice with it; I/O, atomic and victim reads are never masked).
Every memory read has its line slot here by construction: the entry's word in the stream's
park RAMs, which no other entry uses. So the output is constant 1 for every port (no port
ever runs out; a constant is a registered output in the sense of the tracker's contract).

Timeouts
--------

The safety manager reports a timed-out entry on ``tmo_*`` (doc/units/safety.rst, Timeouts);
one report per cycle at most, registered there. Kind TMO_REQ is a report only and is ignored.

- TMO_MEM (the entry's memory read had not arrived, or its write had not finished, in time):
  the entry's memory record is killed: it reads as decided DROP from the next cycle, whatever
  the action wrote or writes later, so the late line is discarded when it arrives and
  ``rd_done`` still pulses for it. A line of the entry in a memory stream's pick register is
  dropped too (the stream compares the report's entry with its pick's entry: the decision
  registered in that cycle becomes DROP); a report comes no later than the cycle in which the
  line became complete (see Arrival), so it never meets a line in the offer stage. The kill
  ends with that read's ``rd_done`` clear, or when a new read of the entry is issued (``mr_*``
  handshake), so a MEM timeout of a write (no read outstanding) leaves nothing behind for the
  entry's next allocation. The tracker keeps the
  entry until the late ``rd_done``; the requester is answered RSPH_ERR by the tracker.
- TMO_SNP (a snoop target did not answer in time): the entry's memory record is left as it is
  (a line from memory to the requester, of an action with invalidations only, is still
  delivered: the tracker sends no RSPH_ERR in its place). A forward
  record that is pending and has no answer taken is marked *timed out*: the owner is silent.
  From then on an answer of that forward is late: the lane drops it as a stray
  (``stray_valid_o``, FLT_CCP_ILLEGAL). The table picks timed-out records one at a time (the
  lowest entry, by ``ehn_first_one`` into a registered one-hot, marked *issued* when picked);
  the pick requests the lane like one more answering port and enters it as a line of zeros
  with both beats poisoned and dirty. At the lane register it needs its record still timed out
  (else it is dropped silently: the entry finished meanwhile); it moves into the decided-line
  register with *route* clear and write back set, so the memory interface takes a poisoned
  write of the line (address from the action line RAM) on ``swb_*``, and
  ``fwd_done`` pulses on the forward's target port (from the record), as the
  owner's answer would. When the record's *clean* flag is set (the action's
  ``act_fwd_clean_i``: the target held the line as the MESIF forwarder, DIR_F, whose copy
  memory holds) the completion moves with write back and dirty clear: memory is left as it
  was, and ``fwd_done`` pulses from the decided-line register. The forward record is then
  cleared as usual.
  An answer already taken by the lane when the report arrives (in the lane register's move or
  the decided-line register's first cycle; a report cannot reach it later, see Commit) is not
  marked timed out: its DATA side is counted as done without sending it (the line is not
  offered in the report's cycle, so the report wins over a take), a SNP_DIRTY answer is
  written to memory poisoned (the row's write-back, or this one: the late answer's data is not
  used, and the line is not left stale), and its ``fwd_done`` pulses as usual.
- Arrival, restart and commit (doc/units/safety.rst, Timeouts, the decision between a timeout
  and a line). Arrival: a memory line complete in its stream raises
  ``tmo_mem_arrived_o[entry]``; for beat 1 on ``md_*`` in cycle a it is high from a+1 until
  the cycle after the line leaves. The safety manager holds the entry's memory timer stopped
  while it is high and registers no MEM report of the entry from a+1 on, so a report
  (``tmo_valid_i``) comes in a+1 at the latest: the line is then in the table (killed, read
  as DROP at its pick) or in the pick register (beat 1 in a with the record decided: dropped
  there), and it is the late answer. From a+2, the first cycle in which the line can be
  offered, no memory timeout drops it, whatever it waits for (its action, its destination's
  room, an ATOMIC's snoops); a line that waits long for a stalled requester's DAT link is
  bounded by the requester's request timer (REQ_TMO, a report) and its port's isolation,
  which discards it. Restart: a routed forwarded line in the lane's decided-line register's
  first cycle with no report of its entry on ``tmo_*`` in that cycle raises
  ``tmo_snp_rearm_o[entry]`` (combinational from the registers: the line's valid,
  first-cycle and route flags and the compare of its entry with the report's); the safety
  manager restarts the entry's running snoop timer, which cancels a report it would register
  in that cycle, so no report of the entry meets a line that is taken. Commit: a line is
  committed (``cmt_o``, registered, to the tracker's ``dtx_cmt_i``) when a memory stream's
  offered line is taken by its destination (a coherent or I/O slot, the atomic line
  register; no timeout could drop it since its arrival), and a forwarded line in its first
  cycle in the decided-line register (no timeout drops it from then on: it is taken within
  two cycles or parked, and the park takes no timeout report). A memory line given back is
  not committed; it is decided again at its next offer (its requester's isolation in between
  drops it). The park's offers restart and commit nothing (the forward was done and the line
  committed when it was decided). After a report in cycle c for an entry whose
  forward record was still waiting, exactly one more ``fwd_done`` of the entry follows (the
  completion's, or the one of an answer already taken); a ``fwd_done`` of the entry in
  cycle c itself was the answer's, and none follows.
- Isolation is decided apart from the commit (`Destination slots`_): a committed line is
  still discarded when its requester's port is isolated before the line's beat 0 has been
  offered on the link; ``sent_o`` tells the tracker which lines were offered.

Latency
-------

With free slots and links:

====================================================  ===========================================
Event                                                 Result
====================================================  ===========================================
md beat 1 handshake in cycle c (beat 0 before it),    ``tmo_mem_arrived_o`` from c+1 (the memory
action written before c-1                             timer stopped), pick register c+1 (read),
                                                      offered and taken **c+2**, DATA beat 0
                                                      valid in **c+3**, beat 1 in c+4;
                                                      ``rd_done`` in c+3
parked memory line granted in cycle t                 offered t+2, DATA beat 0 valid t+3
sd beat 1 on the input in cycle t (beat 0 in its      lane register t+1, decided register t+2,
register)                                             DATA beat 0 valid in **t+3**, beat 1 t+4
SNP_CLEAN/DIRTY beats taken on the client-to-home     DATA beat 0 valid at the requester in
DAT link in cycles u, u+1                             u+5 (the ingress registers snoop data once)
forward (sd beat 1 in t), no write-back               ``fwd_done`` in t+3
forward with write-back, taken in t+2 (or not        write-back register and ``swb_valid`` in
routed), ``swb_ready`` high                           t+3; ``fwd_done`` in t+4
forwarded line not taken in t+2, t+3                  parked t+4, t+5; ``fwd_done`` t+6; offered
                                                      again from t+8 (park's pick, read, offer)
memory line not taken in its cycle of offer c         picked again from c+1 when its destination
                                                      shows room, offered two cycles after that
====================================================  ===========================================

The R beat to md handshake count is the memory interface's (see its page) and adds to the
memory row. The ``ok`` flag is combinational from the record and the registered room flags,
so an action written in cycle c-1 is seen by the pick in c. Throughput: per memory stream up to one
line per cycle out (pick register and offer stage), at most one line per two cycles in (one beat per
cycle); beats of different entries may interleave freely. The lane takes one line per two cycles;
each link sends one beat per cycle. A slot fed back to back by the streams takes a line every two
cycles while lines for it wait in either stream (its room flag stays set while its link moves; an
offered line that finds the slot busy goes back and is picked again).

Ordering and Stalls
-------------------

- Lines for one destination may leave in any order (each is a different transaction); a
  destination sends lines in the order its slot took them. Lines of one answering port enter
  the lane in answer order.
- The memory stream never stops ``md_*`` (``md_ready`` is constant 1). A line waits parked
  while its action has not been written, while its destination has no room, or after a
  destination did not take it in its cycle of offer; none of these holds any other line, and
  a lost offer costs the stream no cycle.
- A forwarded beat 0 waits only for its own port's beat-0 register; a beat 1 for the lane
  (round-robin over the ports and the timeout pick, so every port gets it within N_CCP + 1
  grants while the lane moves).
- The lane waits only while its decided-line register waits: at most four cycles for a
  destination (two of offer, two to park), or, for a line to be written back, while the
  write-back register holds an earlier line that ``swb_ready`` has not taken. Lines that are
  not written back pass a waiting write-back register.
- The atomic unit's old line waits in its requester's return register only; a requester
  that stops taking DAT holds that register and no other port's returns (the atomic unit's
  page gives what its own return buffer then does).
- A destination that stops taking lines stops nothing but its own slot: the streams and the
  park pick other entries, the lane parks its lines.
- ``fwd_done`` (and so the end of the transaction) follows both the DATA entering the
  requester's slot or the park and the ``swb`` handshake.

Line store (specified, not built)
---------------------------------

This section specifies the unit's line storage as it is to be built: one line store in SRAM
in place of the per-entry parks of the memory streams and the lane, with per-destination lists.
Nothing in it is in the RTL of this revision; the sections above describe what is built. Tests
written from it are expected to fail until it is built. The external behaviour it changes is
marked; every other port and rule above stays.

Configuration. One parameter is added, checked at elaboration:

=============  ===============================================================================
Parameter      Meaning
=============  ===============================================================================
``LS_LINES``   lines in the store, 8 to 256. Default: the latency-bandwidth product of the
               memory ports, ``min(TRK_DEPTH, N_MEM * 64)`` (a memory port delivers one line
               per two cycles; 64 lines cover a 100-cycle memory with the memory interface's
               and this unit's stages), plus ``N_CCP + 2`` lines for the forwarded lane and
               the old-line return: 138 at soc-cluster parameters, 20 at edge-pair parameters
``LS_CCP_CAP`` lines a coherent port may hold at once (reserved and complete), 4 to
               ``LS_LINES``; default ``LS_LINES / N_CCP``, at least 4
=============  ===============================================================================

Storage: one 1R1W RAM per beat (``ehn_ram_2p``), ``LS_LINES`` words of 256 data bits and one
poison bit each (beat 0 and beat 1 of a slot at the same address), so a memory beat, a whole
forwarded line or a whole old line is one write per RAM. At edge-pair parameters each RAM is
20 x 257 = 5,140 bits (macros); at soc-cluster 138 x 257. Several sources write in one cycle
(N_MEM streams, the lane, the return), more than one 1R1W RAM takes: how the writes are
spread (banks by source with one free list each, or a write arbiter with a beat of skid per
source) is not decided yet and will be stated here when built; a free list (a FIFO of slot
indices) holds the free slots.

Ports. Unchanged but for:

- ``dtx_rd_ok_o[p]`` is real: 1 while coherent port p holds at most ``LS_CCP_CAP - 3`` slots
  (reserved or complete) and the free list has at least 3 slots beyond the reserve of the
  unmasked reads (the tracker's contract: three more reads may be handed over, see the
  tracker's page, Memory-read mask). Registered.
- A slot is reserved at the read's ``mr_*`` handshake (the tracker's read issue, observed):
  popped from the free list and written into a per-entry slot register (``TRK_DEPTH`` x
  ``log2(LS_LINES)`` bits, RAM or flops). Reads that the tracker never masks (I/O requesters,
  ATOMIC, victim reads) draw from a reserve of the free list sized to their limits (the I/O
  bridge's outstanding reads, ``CCP_WD_SLOTS`` ATOMICs per coherent port, ``TRK_VIC_RES``),
  so ``md_ready_o`` stays constant 1.
- The vic_* inputs are gone (removed in this revision).

Destination lists. Per destination (each coherent port, each I/O port, the atomic unit) a
FIFO of complete slots, ``LS_CCP_CAP`` deep for a coherent port. A line is complete when its
beat 1 is written and its record is decided; its destination fields come from the table's
destination-field RAM read by the entry in the line's pipeline (no ``TRK_DEPTH``:1 select of
flops), and the slot goes into its destination's list (DROP: back to the free list). A line
complete before its action is written waits until the action's write pushes it. The
forwarded lane writes a line into a slot reserved for its answering port (one per port,
always held) and pushes it into its destination's list; the old-line return likewise into
its requester's list (one slot per coherent port for returns, plus ``CCP_WD_SLOTS``).
Each destination's slot reads the head of its own list through the store's read port,
round-robin among the destinations that have a head and room (the read port delivers one
line per cycle; every destination drains one line per two cycles).

Latency (the figures the tests are to check; the present figures are in `Latency`_):

====================================================  ===========================================
Event                                                 Result
====================================================  ===========================================
md beat 0 handshake in cycle c, its line decided,     DATA beat 0 valid in **c+1** (cut-through:
its destination's list empty and slot free            the beat goes to the slot and to the store
                                                      in the same cycle), beat 1 in the cycle
                                                      after its own handshake
md beat 1 handshake in c, destination busy            the line enters its list in c+1; read
                                                      from the store at most 2 cycles after it
                                                      reaches the list's head with the slot free
sd beat 1 in cycle t, destination free                DATA beat 0 valid in t+3 (as now)
read issue with ``dtx_rd_ok_o[p]`` 0                  not issued by the tracker; the bit returns
                                                      to 1 one cycle after a slot of port p
                                                      frees (its line's beat 1 left the slot)
====================================================  ===========================================

Ordering and Stalls:

- A destination sends its lines in the order of its list (the order they became complete);
  lines of different destinations are independent.
- A destination that stops taking DAT holds only its own list and its own slots: at most
  ``LS_CCP_CAP`` lines of a coherent port, and its reads are masked at the tracker once it
  holds that many, so the free list never runs dry for the others.
- Two memory streams can deliver to one destination in one cycle (both lines go to its list;
  nothing is given back). Room is registered once, in the destination slot.
- The old-line return waits in its requester's list; a stalled requester stops only its own
  atomics' returns, never the atomic unit's write-backs or other requesters' returns.
- ``md_*`` is never stopped; the forwarded lane waits only for ``swb_ready`` (write-backs) and
  never for a destination.

Not built yet
-------------

- The line store of `Line store (specified, not built)`_: the streams and the lane's park
  still hold one line per tracker entry each, in flops at edge-pair parameters (see
  Measured), and ``dtx_rd_ok_o`` is constant 1.
- Bound checkers for the md, sd and swb streams, the DAT links, the done events and the one-hot
  grants (``dv/assertions/``, not part of this unit).

Known weaknesses
----------------

- A destination that stops taking DAT still costs other traffic something: each of its parked
  lines is not picked while its slot is full, but a line picked in the two cycles before the
  link stopped takes its stream's offer stage for one cycle, and every forwarded line for it
  holds the lane for four cycles on its way to the park. A lane line parked while other
  sources keep its (running) destination busy is delayed by the park's round trip (about five
  cycles).
- A port whose lines wait in both streams at once may get offers from both: the slot takes
  one, and the other goes back to its stream and is picked again (two cycles or more later).
- A written-back forwarded line waits in the lane's write-back register until the memory
  interface takes it, and the next line to be written back waits behind it in the decided-line
  register, holding the lane for every port meanwhile (one register, not a queue).
- A memory line is delivered one cycle later than when it went straight from the beat-1
  handshake to the slot (the read stage); forwarded data is two cycles later than when beats
  were streamed without assembly.
- A forward answered with SNP_ACK instead of data (the snoop unit completes such a forward
  without direct transfer) leaves its forward record pending until the entry's next action,
  which empties or rewrites it; a line for the entry until then is a stray (the SNP_ACK was
  the port's answer, so the snoop unit's ``ans_ok`` is clear). hid bits above ``TRK_W`` are
  ignored.
- A beat 1 that arrives on a port with no beat 0 in its register, or a second beat 0, waits on
  that port (a protocol error of that client; only its own link stops).
- AT3 (ATOMIC meeting a dirty owner) while the atomic destination is not in use: the owner's
  line goes to the requester and no row asks for a write-back, so with the directory going to I
  the dirty line is not written to memory. With the atomic unit in use, the unit writes it.
- A forwarded line in the lane's park is delivered with the entry's destination fields as they
  are when it leaves. The tracker frees an entry only after its requester's COMP_ACK, which
  follows the DATA, so this holds the line's own fields; but an isolation that closes the
  entry's COMP_ACK wait frees the entry while its line may still be parked: the park drops it
  within a few cycles, and a new action for the entry before that would send it with the new
  allocation's fields. Not detected here.
- The round-robin picks over ``TRK_DEPTH`` entries (two per memory port in soc-cluster, one for
  the park) and the per-entry room decode in the table add area that has not been measured
  (see Measured: the figures there are of the revision before the parks).

Verification
------------

Run on this revision (a memory line committed at its take, not at its offer; the slots'
first offer on the link reported as ``sent_o``; the lane's park without timeout reports and
without the park kill; the tests were written by others from the pages):

- ``make lint-edge-pair``, ``make lint-format``, ``make elab-edge-pair``: clean.
- ``dv/run.py --config edge-pair`` at the tests' fixed seeds, on this revision: iso_dat_committed,
  iso_atomic_held, iso_dat_beat0_held, iso_dat_beat1_held, iso_comp_ack_held, iso_rsp_burst,
  atomic_held_mesi, atomic_inv_stall, litmus_mp_atomic_stall, safety_isolation, fault_snp_tmo,
  fault_mem_tmo, fault_req_tmo, every other atomic_* test that runs in edge-pair (atomic_alu,
  atomic_err_fence, atomic_err_recover, atomic_hammer, atomic_held_mesif, atomic_held_moesi,
  atomic_illegal_aop, atomic_misaligned, atomic_poison, atomic_throughput at 0.064 atomics per
  cycle), fwd_stray_other_port, fwd_stray_same_port, mem_late_b_same_awid,
  mem_late_b_same_line, mem_lost_fill, mesif_fwd_clean_tmo, tmo_holder_mem, share_mesi,
  random_mix_shared, dat_stall_stream (ratio 0.976) and safety_iso_sw_hw, safety_mem_tmo_race,
  safety_snp_tmo_example, safety_tmo_race, safety_two_faults, safety_log_clear_race passed.
  At the 4-port point (quad-small), on this revision: atomic_o_sharer_tmo, iso_dat_committed,
  iso_atomic_held, snp_tmo_inv_after_data, atomic_dir_o_sharer, tmo_holder_snp_mesi,
  tmo_holder_snp_moesi, tmo_holder_snp_mesif, iso_release_mesif_fwd, iso_rsp_burst,
  iso_dat_beat0_held, iso_dat_beat1_held, iso_comp_ack_held, atomic_held_mesi,
  atomic_held_moesi, atomic_inv_stall, litmus_mp_atomic_stall, fwd_stray_other_port,
  mesif_fwd_clean_tmo, share_mesi, random_mix_shared, fault_snp_tmo passed. On the same logic one edit earlier (the commit and sent registers in two blocks
  instead of one): every iso_*, atomic_*, fault_*, safety_*, tmo_holder_*, fwd_stray_*,
  mem_late_b_* test, mem_lost_fill, mesif_fwd_clean_tmo, snp_tmo_inv_after_data,
  litmus_mp_atomic_stall, share_mesi, random_mix_shared and dat_stall_stream (56 tests):
  passed, except fault_iso_auto (its known-issue line, the same 54 errors) and the tests
  that skip in edge-pair for want of MESI-class ports (atomic_dir_o_sharer,
  atomic_o_sharer_tmo, iso_release_mesif_fwd, snp_tmo_inv_after_data, tmo_holder_snp_*).
- The same list (less fault_ tests other than fault_snp_tmo, fault_mem_tmo and fault_req_tmo)
  on the 4-port parameter point described below (quad-small), one edit earlier: 41 of 43
  passed, atomic_o_sharer_tmo, iso_dat_committed and iso_atomic_held included;
  fault_mem_tmo (ports 2 and 3: no MEM_TMO within the bound, 9 errors) and
  safety_snp_tmo_example (RSPH_ERR for filler reads of port 3) failed, both with the same
  first errors on the revision before this one at that point (run for the comparison).
  atomic_throughput there: 0.1213 atomics per cycle (its aim is soc-cluster's).
- A scratch probe in edge-pair (not committed, written by the unit's designer, so no
  independent test): HN_TMO_MEM 256, eight GetS, DAT paced 1 in 16 then held 1,500 cycles:
  each read answered exactly once (2 DATA, 6 RSPH_ERR at their memory timeouts, Known
  weaknesses).
- Not run: soc-cluster (not built), the coverage and mutant gates.

Run on the revision before this one (the atomic lines' hold, the forward record's target port and clean flag,
the snoop unit's answer check ``snp_ans_ok_i`` and ``ans_*`` events, the isolated slot's live
line and the drop of an isolated port's lines); tests of these changes are written by others
from this page, and none is in the repository yet:

- ``make lint-edge-pair`` (Verilator -Wall, slang), ``make lint-format``, ``make
  elab-edge-pair``: clean. soc-cluster was not linted, elaborated or simulated.
- ``dv/run.py --config edge-pair`` at the tests' fixed seeds: atomic_alu, atomic_hammer,
  atomic_poison, atomic_held_mesi, atomic_throughput (0.064 atomics per cycle), safety_snp_tmo_
  example, safety_tmo_race, fault_snp_tmo, safety_isolation, safety_iso_sw_hw,
  race_putm_fwd_getm, share_mesi, iob_merge, litmus_mesi, read_miss, random_mix,
  random_mix_shared, dat_stall_stream (ratio 0.976) passed; stalled_client_kinds and
  fault_iso_auto failed as their known-issue lines say (0.000 for the atomics; the same 54
  errors), with every METRIC line equal to a run of the same tests on the revision before.
  The atomic unit's bench (``dv/tests/unit/atomic``): 4 passed.
- ``dv/run.py`` on a parameter point that is not a shipped configuration (N_CCP 4, all MESI
  class, N_MEM 2, TRK_DEPTH 32, a 64-set 4-way filter; its configuration file is not in the
  repository), where two MESI-class ports are needed: share_mesif, share_mesi, atomic_alu, atomic_hammer,
  atomic_held_mesi, atomic_poison, race_putm_fwd_getm, safety_isolation, safety_tmo_race,
  random_mix_shared passed; stalled_client_kinds missed its ratio on the atomics (0.000; reads
  1.043, forwarded lines 0.950), as in the shipped configurations' known-issue lines;
  fault_snp_tmo (4 RSPH_ERR for a GetM whose owner is silent, expected one) and
  safety_snp_tmo_example (RSPH_ERR for filler reads of port 3) failed, with the same first
  errors as on the revision before this one in the same parameter point (run for that
  comparison).
- Development scenarios in edge-pair (not committed; written by the unit's designer, so no
  independent test; not run on the revision before): an ATOMIC ADD of the RC port on a line
  the MESI port holds in S (AT2) and in E (AT3) while that port holds its SNP link 600 cycles:
  the atomic did not complete during the stall, and its DATA came 13 and 18 cycles after the
  holder's INV_ACK and SNP answer; two I/O reads with HN_TMO_SNP 200 while the owner of both
  lines holds its SNP link: the first timed out (SLVERR), the second took the same entry, and
  after the release the owner's late line of the first was dropped and the second read got its
  own line (OKAY); HN_ISO written while the client stalls DAT on beat 0, and after it took beat
  0 and stalls beat 1: no link checker fired, the line completed after the release, and the
  request also got the isolation's RSPH_ERR before it (the tracker's answer, the safety page's
  known weakness), which the scoreboard reports as a second answer.

Run two revisions back (not repeated on this one):

- Verilator 5.052 ``--lint-only -Wall`` and slang on ``ehn_top`` in edge-pair (``make
  lint-edge-pair``) and Verilator on ``ehn_dtx`` alone at N_CCP / N_IOP / N_MEM / TRK_DEPTH
  2/1/1/16: no warnings. soc-cluster was not linted or built.
- Top-level tests in edge-pair (``build/venv/bin/python dv/run.py --config edge-pair --test
  NAME``), each passed, with the same figures as on the revision before this one:
  read_miss_throughput (0.104 lines per cycle; the 0.9 target is soc-cluster's),
  read_miss_throughput_random (0.104), stalled_client (``stalled_client_rate_ratio`` 0.99),
  dat_stall_stream (``dat_stall_stream_rate_ratio`` 0.976), atomic_alu, atomic_hammer,
  atomic_held_mesi, atomic_held_mesif, atomic_held_moesi, atomic_illegal_aop,
  atomic_misaligned, atomic_poison, atomic_throughput (0.064 atomics per cycle, aim at least
  0.0637). The atomic unit's bench (``dv/tests/unit/atomic``, TRK_DEPTH 16 and 128) passed.
  None of these stops a requester with atomics in flight or fills the memory interface's
  write-back buffer during forwards, so the two decouplings of this revision (the per-port
  return registers, the lane's write-back register) are not shown by a figure.

Run on earlier revisions (not repeated on this one):

- Verilator 5.052 ``--lint-only -Wall`` and slang on ``ehn_top`` in soc-cluster and edge-pair
  (``make lint``), and Verilator on ``ehn_dtx`` alone at N_CCP / N_IOP / N_MEM / TRK_DEPTH / PA_W
  16/8/4/8/52, 1/1/1/16/32 and 8/4/2/128/40: no warnings. Waivers are in the source with their
  reasons (``md_last`` not used, hid bits above the entry index, the unused grant indexes of the
  arbiters, the old-line return's unused record fields and destination bits, the I/O slots'
  DAT-link fields, the park's done event, the wires in ``ehn_top`` that wait for their users).
- ``make elab`` (Yosys 0.69 ``read_slang``, ``check -assert``, no latch cells): edge-pair and
  soc-cluster.
- A development bench (cocotb on ``ehn_dtx`` alone at N_CCP / N_IOP / N_MEM / TRK_DEPTH 2/1/2/16,
  not committed; it was written by the unit's designer, so it is no independent test): memory
  lines to both coherent ports, the I/O port and the atomic line input with one port's DAT link
  stopped (the other port's lines, the I/O line and the atomic line arrive while it is stopped,
  the stopped port's six lines after it resumes); 40 rounds of 16 entries with random kinds
  (memory read to each destination, dropped read, forward for each port), beats of both streams
  interleaved with idle cycles, random DAT-link and ``at_ln_ready`` backpressure and one port
  stopped for 40 cycles per round; checked: each line delivered once, to the right destination,
  with its data and txnid, one ``rd_done`` per read, one ``fwd_done`` per forward on the
  answering port, no stray. TMO_MEM before the data (line dropped, ``rd_done`` pulses); a
  forward whose requester is stopped (parked, ``fwd_done`` before delivery, delivered after);
  TMO_SNP of a forward with no answer (poisoned write at the action's line, ``fwd_done`` on the
  target port, the late answer counted as a stray); TMO_SNP at 14 offsets against a dirty
  owner answer, requester running or stopped: every case gave exactly one ``fwd_done`` and one
  of DATA delivered, dirty data written back, or poisoned write with the answer a stray; the
  old-line return as DATA GRANT_NONE. All passed.
- Top-level tests in edge-pair at this revision (``build/venv/bin/python dv/run.py --config
  edge-pair --test NAME``): read_miss, write_back, random_mix, share_mesi, share_moesi,
  share_mesif, race_putm_fwd_getm, race_inv_upgrade, race_evict_mesi, mem_read_interleave,
  mem_read_error, fwd_gets_latency_idle (7 cycles, limit 8), ar_latency_idle (5 cycles, limit 6)
  and stalled_client (``stalled_client_rate_ratio`` 0.99, target at least 0.9: met) passed.
  dat_stall_stream failed: ``dat_stall_stream_rate_ratio`` 0.882 against 0.9 (the other port's
  DATA rate 0.0850 lines per cycle alone, 0.0750 with the requester stopped and none of its 4
  reads completed; the same figures at the revision before the last change). By reasoning, not
  measured: the stopped requester's 4 reads hold 4 of edge-pair's 14 request entries, so the
  streaming port has fewer entries than in its baseline; its lines do not wait in direct
  transfer (the stopped port's lines wait parked).
- Not run: soc-cluster simulation (the throughput targets' configuration); the atomic unit and
  the I/O bridge wired to these ports.

Measured
--------

This revision, edge-pair parameters (N_CCP 2, N_IOP 1, N_MEM 1, TRK_DEPTH 16, PA_W 40), the
stock flow's synthesis step alone (``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk
EHN_TOP=ehn_dtx EHN_FLIST=syn/units/dtx.f EHN_PARAMS_F=syn/units/dtx_edge-pair.f
FLOW_VARIANT=base synth``: Yosys with ``read_slang``, ASAP7, flat; no hierarchical count, no
timing), run on the revision before this one and on this one side by side on a shared
machine: **129,065** cells (18,403 um^2) before, **123,505** cells (17,800 um^2) after. The
aim of at most 25,000 cells at edge-pair parameters is **missed**: the memory stream's and
the lane's park RAMs (2 x 16 x 256 bits each, kept in flops by the RAM wrapper) are most of
the unit, and only the line store of `Line store (specified, not built)`_ removes them.
soc-cluster parameters were not synthesized on this revision.

Earlier figures:

Latest run, of commit ``83c1a61`` (figures and method in ``doc/synthesis.rst``, "Direct
transfer alone"): soc-cluster parameters 118,942 cells flat (26 macros), aim of at most 73,745
**missed**; edge-pair parameters 129,972 cells (no macros), 76% of them in the memory stream's
and the lane's park, whose 4,096-bit RAMs the RAM wrapper keeps as flops. The earlier run:

Cells: the project's synthesis flow (``syn/run_synth.sh``, the stock OpenROAD flow in ASAP7)
with ``ehn_dtx`` as the top at soc-cluster parameters (N_CCP 8, N_IOP 4 (the default), N_MEM 2,
TRK_DEPTH 128, PA_W 40), file list ``syn/units/dtx.f`` and parameters
``syn/units/dtx_soc-cluster.f``::

   EHN_TOP=ehn_dtx EHN_FLIST=syn/units/dtx.f EHN_PARAMS_F=$PWD/syn/units/dtx_soc-cluster.f \
     bash syn/run_synth.sh dtx-soc-cluster

Run on this revision before its last two changes (the memory streams' direct pick of a
completed line, and every action emptying the forward record; both add a few hundred cells by
reasoning, not measured): **115,855 cells** flat (26 of them macros: 24 fakeregfile_128x64 for
the six park RAMs of the two streams and the lane's park, 2 fakeregfile_128x64 for the line
RAMs), 23,977.2 um^2 before placement. By the hierarchical count (119,894 cells): table 28,479,
forwarded-data lane 15,724, each memory stream and the park 7,314, each coherent slot 4,481,
each I/O slot 3,197, atomic line register 2,477, old-line return 2,415. The earlier revision
measured 64,950 cells; the aim of at most 73,745 (half of 147,490 two revisions back) is
**missed**: the four I/O slots and the atomic register (about 15,000), the lane's park and the
two more line sources of every slot, and the streams' entry picks (round robin over 128
entries) and per-entry room flags add the rest. Timing of the same run before placement: WNS
+98.2 ps at WC (worst: ``sd_valid`` to ``sd_ready``, port to port, 14 levels; worst register
endpoint +615.5 ps, 18 levels, into a memory stream's offer stage), +461.0 ps at BC. Hold at BC
before placement: -42.8 ps, on paths from the unit's input ports straight to the line RAMs'
write pins (in ``ehn_top`` these inputs come from the protocol engine's action register); hold
is not fixed before placement, and this figure is the flow's report, not a signed-off result.
