Direct transfer
===============

Direct transfer (``rtl/dtx``) sends memory read data and data forwarded by an owning client to
the requester's home-to-client DAT link, drops the data of speculative reads that the protocol
engine did not use, and hands dirty forwarded lines that must reach memory to the memory
interface (``swb_*``). Data routes itself: a memory beat carries its tracker entry (the AXI read
ID), a forwarded beat the hid of the snoop it answers, and the entry's routing record, written
by the protocol-engine action (or by a back-invalidation recall, ``vic_*``), names the
destination. Every line is assembled before it is routed, so beats of different entries may
interleave on any input, and every destination port has its own line slot. Interfaces are fixed in
``doc/architecture.rst`` (sections "Interfaces between units" and "Snoop path interfaces"); the
DAT links in ``doc/coherent_port.rst``.

=====================  ===================================================================
Module                 Function
=====================  ===================================================================
``ehn_dtx``            Record writes from the action and the recall input, N_MEM memory
                       streams, the forwarded-data lane, N_CCP destination slots, done
                       events.
``ehn_dtx_tbl``        Routing table: per tracker entry a memory record, a forward record and
                       the destination fields (flops); the forwarded line's address in two
                       1R1W RAMs (one written by actions, one by recalls).
``ehn_dtx_mstrm``      One memory stream: beat-0 park RAM indexed by entry, line register,
                       record lookup and decision register.
``ehn_dtx_fwd``        Forwarded data: per answering port a beat-0 register, one lane merged
                       from all ports (round-robin, whole lines), record lookup, decided-line
                       register that also drives ``swb_*``, done and stray events.
``ehn_dtx_dec``        Decided-line register of the lane: the line with its record,
                       formatted as it will appear on the link (parities computed).
``ehn_dtx_fmt``        Formatting of a decision (combinational): destination one-hot, hid,
                       control parity of both beats; used by the streams and the lane.
``ehn_dtx_dq``         One destination: round-robin arbiter over the N_MEM + 1 line sources,
                       one line slot, DAT link beat select.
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
``N_MEM``      memory read-data streams, 1, 2 or 4
``TRK_DEPTH``  tracker entries, power of 2 from 8 to 128: routing-table entries and the depth
               of each memory stream's park RAM; the hid sent is the entry index, zero-extended
               to ``CCP_HID_W``
``PA_W``       physical address width, 32 to 52: ``act_line``, ``vic_line`` and ``swb_line``
               are ``LINE_W = PA_W - 6`` bits
=============  ===============================================================================

All are checked at elaboration. No run-time configuration. Each destination holds one line
in its slot; each line source holds one more.

Storage per configuration (RAMs behind ``ehn_ram_1p`` / ``ehn_ram_2p``, which map an array of
more than 4,096 bits to ASAP7 macros and keep smaller ones in flops):

============================  ================================  ============================
Array                         soc-cluster                       edge-pair
============================  ================================  ============================
park RAM per memory stream    128 x 256 (macros), 2 streams     16 x 256 (flops), 1 stream
line RAMs (action, recall)    2 x 128 x 34 (macros)             2 x 16 x 34 (flops)
============================  ================================  ============================

Ports
-----

=========================  ======  =============================================================
Signal                     Dir     Meaning
=========================  ======  =============================================================
``clk``, ``rst_n``         in      core clock, active-low asynchronous reset
``act_valid_i``,           in      protocol-engine action (event, no ready): entry, requester,
``act_trk_i`` ..                   txnid, data source, speculative read issued, memory read
``act_ack_cnt_i``                  needed, line (``act_line_i``), forward kind (``act_fwd_i``),
                                   ``act_snp_wb_i``, response kind, grant, ack count
``vic_valid_i``,           in      back-invalidation recall (event): the owner's answer to the
``vic_trk_i``,                     snoop with hid ``vic_trk`` is written to memory at line
``vic_line_i``,                    ``vic_line`` if SNP_DIRTY, dropped if SNP_CLEAN, delivered to
``vic_fwd_port_i``                 no requester; ``vic_fwd_port`` is not used (the answering
                                   port is the input the answer arrives on)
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
                                   decided-line register (the line address from the line RAM's
                                   output register in its first cycle): entry, line, 512 data
                                   bits (beat 0 in bits 255:0), poison
``fwd_done_valid_o``,      out     per answering port n, a registered pulse when port n's
``fwd_done_trk_o``                 answer has been delivered (or dropped) and, where needed,
                                   taken on ``swb_*``
``rd_done_valid_o``,       out     per memory stream, a registered pulse when a read's line has
``rd_done_trk_o``                  been written into its destination slot or dropped
``stray_valid_o``,         out     a registered pulse when a forwarded line names an entry with
``stray_port_o``                   no pending forward record (the line is dropped); the
                                   answering port. ``ehn_top`` ORs it into FLT_CCP_ILLEGAL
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
                    N_CCP); DROP otherwise (owner data, no data, an error, uncorrectable or
                    full-set outcome: the speculative read's data is consumed and discarded).
forward record      an action with ``act_fwd`` not SNPK_NONE: pending, with flags *route* when
                    ``act_data_src`` is DSRC_OWNER, ``act_rsp`` is RSPK_DATA and the requester
                    is a coherent port; *write back if dirty* when ``act_snp_wb`` is set or no
                    DATA goes to the requester; the line (``act_line``) into the action line
                    RAM.
                    A recall (``vic_valid``): pending, *route* clear, *write back if dirty*
                    set, *recall* set; ``vic_line`` into the recall line RAM.
destination fields  an action that writes either record: requester port, txnid, grant, ack
                    count (an entry has one action per allocation)
==================  ===========================================================================

Forwarded-data routing, as the rule table of ``doc/protocol.rst`` makes it (every forward row
has data source ``owner``):

=====================  =======================  =========================  ===================
Rows                   Requester receives       SNP_CLEAN answer           SNP_DIRTY answer
=====================  =======================  =========================  ===================
GS6, GS8, GV3 (``wb``) DATA                     DATA                       DATA and memory
GS7, GS10, GS13, GM5,  DATA                     DATA                       DATA
GM7, GV2, GV4, AT3
PV3                    COMP (no DATA)           dropped                    memory
recall (``vic_*``)     nothing                  dropped                    memory
=====================  =======================  =========================  ===================

A SNP_DIRTY answer is written to memory when the record's *write back if dirty* flag is set;
the opcode of the answer's last beat decides (the client sends one opcode for both beats).
For PV3 this writes the owner's dirty line before the PutV's bytes (the tracker issues the
PutV's write only after the snoop unit's done, which waits for ``fwd_done``, which waits for the
``swb`` handshake).

Bits per entry: memory record 2 reset flops (decided, route); forward record 4 reset flops
(pending, route, write back if dirty, recall); destination fields 18 flops (port 4, txnid 6,
grant 3, ack count 5) with a write enable; line 2 x 34 RAM bits. A record returns to empty one
cycle after its done pulse (the clear ports take the registered ``rd_done`` of every stream and
the registered forward done); a write and a clear of one record in the same cycle leave it
written; a write is visible to lookups from the next cycle. An action and a recall may arrive in
the same cycle (for different entries). Entry write enables are ``valid & (trk == i)`` compares;
no indexed part-select or shift decoder.

Lookup ports: one per memory stream (decided, route, 18 destination bits) and one for the
forwarded-data lane (pending, route, write back if dirty, recall, 18 destination bits), each a
TRK_DEPTH:1 one-hot AND-OR select of flops, the one-hot decoded from a registered index (the
memory interface's ``md_trk`` register or the stream's line register; the lane register). The
line RAMs are read by the lane register's entry in the cycle the lane register moves on; the
word arrives with the decided-line register.

The tracker guarantees that an entry has at most one memory read and one forward outstanding
and is written again only after its ``rd_done`` and its snoop unit's done. A write to an entry
whose data is still arriving would reroute that data; it is not detected here.

Memory streams
--------------

Per memory port (``ehn_dtx_mstrm``), routed by ``md_trk`` and ``md_beat`` only:

- Beat 0 is written at the handshake into the stream's park RAM at address ``md_trk`` (256
  data bits; its poison into a flop of the entry, ``TRK_DEPTH`` flops per stream). ``md_ready``
  is always high for beat 0: the entry's word is its own.
- Beat 1 is taken when the stream's line register is empty (``md_ready`` for beat 1 is that
  registered flag). At the handshake the park RAM reads ``md_trk``, the entry's poison flop is
  selected, the beat (with its data parity) is registered, and the entry's memory record is
  looked up by ``md_trk``; a decided record is registered in the decision register (route,
  destination one-hot, txnid, grant, ack count, both beats' control parity). An undecided
  record (the action has not been written yet) is looked up again by the line register's entry
  in every following cycle and registered when the action has written it.
- In the line register's first cycle beat 0 is the RAM's output (with its data parity computed
  there); it is kept in the register from then on.
- ``md_last`` is not used for routing (a line is two beats; ``md_beat`` names the beat).
- With a decision registered, a ROUTE line requests its destination slot and leaves when
  taken; a DROP line leaves at once. ``rd_done`` pulses (registered) the cycle after it leaves.

Forwarded data
--------------

``ehn_dtx_fwd``: per answering port n a beat-0 register (data, poison, entry from the hid).
``sd_ready[n]`` for beat 0 is the registered "beat-0 register empty"; for beat 1 it is port n's
grant on the lane. A port requests the lane when its beat-0 register is full, beat 1 is on its
input and the lane register is empty; a round-robin arbiter (``ehn_rr_arb``, N_CCP requesters,
registered requests) grants one, and the whole line (beat 0 from the register, beat 1 from the
input) is written into the lane register. A port whose client pauses between its two beats
holds only its own beat-0 register; no other port waits for it.

At the lane register the entry's forward record is looked up:

- not pending: the line is a stray answer (no forward of this entry is outstanding); it is
  dropped and ``stray_valid_o`` pulses with the port. Nothing else waits for it.
- pending: the line moves into the lane's decided-line register with its flags (route,
  write back = dirty and *write back if dirty*, recall) and the answering port; the line RAMs are
  read in the same cycle and their word is kept with it.

The decided-line register requests its destination slot (when routed) and offers the line on
``swb_*`` (when written back: entry, line address from the action or recall line RAM, 512 data
bits, the OR of both beats' poison) at the same time; each side's "done" is a registered flag,
and the register leaves when both are done. ``fwd_done`` (n = the answering port) and the
table's forward clear take the registered leave event: a forward is done when its line has
entered the requester's slot (or needs no DAT) and, when written back, the memory interface
has taken it.

Destination slots
-----------------

Per port (``ehn_dtx_dq``): a round-robin arbiter over the N_MEM + 1 line sources that request
the port (registered requests: the sources' valid and destination one-hot), one line slot, and
the DAT link: valid is the slot's valid; the fields come from the slot with a registered beat
index selecting beat 0, then beat 1. The slot takes a new line when it is empty or in the
cycle its beat 1 is taken, so the link runs at one beat per cycle; ``take`` thus depends
combinationally on ``ccp_hdat_ready`` (through the arbiter's grant into the sources' leave
logic), never on ``md_ready`` or ``sd_ready``. A line's two beats are always contiguous on the
link.

Parity is even: ``dpar[i]`` = XOR of ``data[64i+63:64i]``, computed where a beat enters
(memory beat 1 at the input, memory beat 0 at the park RAM's output, forwarded beats at the
lane's decided-line register); ``cpar`` = XOR of {opcode (DATH_DATA), txnid, hid, grant,
ack_cnt, beat, poison, err (0)}, computed for both beats with the decision (``ehn_dtx_fmt``).
The poison of a forwarded beat is the ingress's (the client's poison ORed with its parity
check); of a memory beat the memory interface's (SLVERR or DECERR).

Latency
-------

With free slots and links:

====================================================  ===========================================
Event                                                 Result
====================================================  ===========================================
md beat 1 handshake in cycle c (beat 0 before it),    line offered in c+1, DATA beat 0 valid in
action written before c                               **c+2**, beat 1 in c+3; ``rd_done`` in c+2
sd beat 1 on the input in cycle t (beat 0 in its      lane register t+1, decided register t+2,
register)                                             DATA beat 0 valid in **t+3**, beat 1 t+4
SNP_CLEAN/DIRTY beats taken on the client-to-home     DATA beat 0 valid at the requester in
DAT link in cycles u, u+1                             u+5 (the ingress registers snoop data once)
forward (sd beat 1 in t), no write-back               ``fwd_done`` in t+3
forward with write-back, ``swb_ready`` high           ``swb_valid`` in t+2; ``fwd_done`` in t+3
====================================================  ===========================================

The R beat to md handshake count is the memory interface's (see its page) and adds to the
memory row. Throughput: per memory stream one line per two cycles (one beat per cycle) when
each line's beats follow each other; two beat 1s in consecutive cycles (interleaved lines) cost
one cycle. The lane takes one line per two cycles; each link sends one beat per cycle.

Ordering and Stalls
-------------------

- Lines of one memory stream leave in the order of their beat 1; lines of one answering port
  in answer order. A destination sends lines in the order its slot took them.
- The memory stream never waits for beat 0. It waits for beat 1 only while its line register
  is full: its line waits for its action (undecided), or for its destination slot.
- A forwarded beat 0 waits only for its own port's beat-0 register; a beat 1 for the lane
  (round-robin over the ports, so every port gets it within N_CCP grants while the lane
  moves).
- The lane waits only when its decided-line register waits: for a full destination slot, or
  for ``swb_ready``.
- A full destination slot stops only the line sources whose line is for that port; other
  ports' slots and links go on.
- ``fwd_done`` (and so the end of the transaction) follows both the DATA entering the
  requester's slot and the ``swb`` handshake.

Not built yet
-------------

- Atomic results: one more requester of the destination arbiters, fed by the atomic unit; until
  it exists memory or owner data for an ATOMIC goes to the requester as DATA (GRANT_NONE).
- Data for requesters with ``SRC_IO_B`` set (the I/O bridge's read-data input): recorded as
  DROP / not routed.
- Bound checkers for the md, sd and swb streams, the DAT links, the done events and the one-hot
  grants (``dv/assertions/``, not part of this unit).

Known weaknesses
----------------

- A requester that stops taking DAT is contained only as far as its slot reaches (measured:
  dat_stall_stream and stalled_client rate ratio 0.0 in the trial above): once its
  destination slot (one line) is full, the next line for it waits in a memory stream's line
  register (or the lane's decided-line register), and that stream then stops taking beat 1
  (and so the memory interface's R channel) or the lane stops taking forwarded beat 1 from
  every port. Full
  containment needs queue space reserved for a read before it is issued (per-destination
  credit at the tracker's read issue) or an entry-indexed data buffer from which lines leave
  per destination; neither is built. The coherent port's rule that a client stalls DAT only
  for a bounded time, and the coming timeouts and isolation, bound the stall.
- A memory line whose action has not arrived holds its stream's line register (it waits; it is
  not parked). The tracker writes the memory record of every read it issues within a few
  cycles of the lookup; a read whose decision waits longer (a full-set re-lookup) stops the
  stream for that time.
- A forward answered with SNP_ACK instead of data leaves its forward record pending until the
  entry is written again; the snoop unit reports it. hid bits above ``TRK_W`` are ignored.
- A beat 1 that arrives on a port with no beat 0 in its register, or a second beat 0, waits on
  that port (a protocol error of that client; only its own link stops).
- AT3 (ATOMIC meeting a dirty owner): the owner's line goes to the requester and no row asks for
  a write-back, so with the directory going to I the dirty line is not written to memory until
  the atomic unit exists.
- Memory beat 0 waits for beat 1 before it is sent (one cycle when the beats follow each
  other); forwarded data is two cycles later than when beats were streamed without assembly.
- A written-back forwarded line holds the lane until the memory interface takes it.

Verification
------------

Run on this unit (the unit's own tests are written by others from this page; none is in the
repository yet):

- Verilator 5.052 ``--lint-only -Wall`` and slang on ``ehn_top`` in soc-cluster and edge-pair,
  and on ``ehn_dtx`` alone at N_CCP / N_MEM / TRK_DEPTH / PA_W 16/4/8/52, 1/1/16/32 and
  8/2/128/40: no warnings. Waivers are in the source with their reasons (``md_last`` and
  ``vic_fwd_port`` not used, hid bits above the entry index, the unused grant index of the
  arbiters, the formatter's hid in the memory stream, ``stray_port`` in ``ehn_top`` until the
  safety manager takes it).
- ``make elab`` (Yosys 0.69 ``read_slang``, ``check -assert``, no latch cells): edge-pair and
  soc-cluster.
- Top-level tests in edge-pair (``build/venv/bin/python dv/run.py --config edge-pair --test
  NAME``): read_miss, write_back, random_mix, share_mesi, share_moesi, share_mesif,
  race_putm_fwd_getm, race_inv_upgrade, mem_read_error, fwd_gets_latency_idle (7 cycles, limit
  8) and ar_latency_idle (5 cycles, limit 6) passed. The memory agent of these tests sends whole
  bursts, so they do not interleave lines; in this tree ``md_last`` is connected to ``md_beat``
  (the memory interface here has no RLAST output).
- A development smoke bench (cocotb on ``ehn_dtx`` alone, not committed; N_CCP / N_MEM /
  TRK_DEPTH 3/2/16, 2/1/16, 4/4/32 and 8/2/128, five seeds each, 60 rounds of one action or
  recall per entry; random initial state): memory lines interleaved beat by beat across entries
  on every stream, routed and dropped, data arriving before its action; forwards with and
  without DATA, clean and dirty, with and without ``act_snp_wb``, PV3 and recalls; stray
  answers; random DAT-link and ``swb_ready`` backpressure; in every third round one port stops
  taking DAT with at most one line for it and every other port's lines must arrive while it is
  stopped. Checked: every DATA line's data, txnid, hid, grant, ack count, poison, both parities
  and beat contiguity; every ``swb`` line's entry, address, data and poison; one ``rd_done`` and
  one ``fwd_done`` (on the answering port) per read and forward; the number of stray events.
  All passed. Three deliberate faults applied to copies of the RTL (beats swapped at the link,
  ``md_ready`` ignoring the full line register, write-back without the dirty check) each made it
  fail.
- A trial, not part of this tree: this unit merged in a scratch copy with the memory
  interface that sends interleaved beats with RLAST (``md_last`` connected) and with the
  memory agent and tests that interleave and reorder read data and stop a requester's DAT
  link, edge-pair: read_miss, mem_read_reorder, random_mix, share_mesi and mem_read_error
  passed; mem_read_interleave found no data or protocol error in 800 operations but failed its
  own evidence check (12 interleaved beats, it asks for 20); dat_stall_stream and
  stalled_client failed with a rate ratio of 0.0 for DAT (target at least 0.9): the stopped
  requester's second line waits in a memory stream's line register and stops that stream, the
  first known weakness below. read_miss_throughput, read_miss_throughput_random and
  write_back_throughput passed in edge-pair and printed 0.147, 0.147 and 0.233 lines per cycle
  against the soc-cluster target of 0.9 (by reasoning, not measured: 16 tracker entries over a
  read of about 100 cycles allow about 0.15 lines per cycle in edge-pair).
- Not run: soc-cluster simulation (the throughput target's configuration).

Measured
--------

Cells: the project's synthesis flow (``syn/run_synth.sh``, the stock OpenROAD flow in ASAP7)
with ``ehn_dtx`` as the top at soc-cluster parameters (N_CCP 8, N_MEM 2, TRK_DEPTH 128,
PA_W 40), file list ``syn/units/dtx.f`` and parameters ``syn/units/dtx_soc-cluster.f``::

   EHN_TOP=ehn_dtx EHN_FLIST=syn/units/dtx.f EHN_PARAMS_F=$PWD/syn/units/dtx_soc-cluster.f \
     bash syn/run_synth.sh dtx-soc-cluster

Result: **64,950 cells** (10 of them macros: 8 x fakeram7_128x64 for the two park RAMs, 2 x
fakeregfile_128x64 for the line RAMs), 13,085.5 um^2 before placement. The target is at most
half of 147,490 (73,745): met. Timing of the same run before placement: WNS +161.0 ps at WC
(worst: ``sd_beat`` to ``sd_ready``, port to port, 16 levels; worst register endpoint
+486.5 ps, ``md_trk`` through the memory-record lookup into the decision register), +491.5 ps
at BC. Hold at BC before placement: -42.8 ps, on paths from the unit's input ports straight to
the line RAMs' write pins (in ``ehn_top`` these inputs come from the protocol engine's action
register); hold is not fixed before placement, and this figure is the flow's report, not a
signed-off result.
