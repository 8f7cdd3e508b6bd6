Memory interface
================

The memory interface (``rtl/memif``) turns the tracker's line reads and writes into AXI4
bursts on ``N_MEM`` memory master ports, interleaved by line address. It holds every written
line in a write-back buffer until the memory has answered its B response, answers later reads
of such a line from the buffer, and converts read response errors into poison on the read-data
streams. Interfaces are fixed in ``doc/architecture.rst`` (tracker to memory interface,
write-data slot read port, memory interface to direct transfer).

====================  ========================================================================
Module                Function
====================  ========================================================================
``ehn_memif``         Parameter checks, interleave, read routing at acceptance (AR, forward,
                      or AR with overlay), overlay table, per-port instances, fault event.
``ehn_memif_wbb``     Write-back buffer: slot copy and merge at write acceptance, entry state,
                      line compare for writes and reads, pins, same-line ordering, freeing.
``ehn_memif_rdq``     One port's read queue and AR register.
``ehn_memif_wch``     One port's AW, W and B channels, fed from the buffer in acceptance order.
``ehn_memif_rret``    One port's read-data return: forward queue, line-granular arbitration of
                      R and forwarded lines, overlay of buffered bytes, the md stream register.
====================  ========================================================================

Signal prefixes: ``mi_`` (``ehn_memif``), ``wbb_``, ``rdq_``, ``wch_``, ``rr_`` (the
submodules); ``_q`` / ``_d`` a register and its next value.

Configuration
-------------

=============  ===============================================================================
Parameter      Meaning
=============  ===============================================================================
``N_CCP``      coherent ports, 1 to 16 (range check only; slots are addressed by
               ``CCP_PORT_W``-bit port numbers)
``N_MEM``      memory ports, 1, 2 or 4; ``MEM_SEL_W = clog2(N_MEM)``
``TRK_DEPTH``  tracker entries, power of 2 from 8 to 128; ``TRK_W = clog2(TRK_DEPTH)`` must be
               below ``MEM_ID_W`` (8) so that ARID bit ``TRK_W`` is clear
``PA_W``       physical address width, 32 to 52; ``LINE_W = PA_W - 6``
=============  ===============================================================================

Sizes are localparams of ``ehn_memif`` (not overridable): ``WBB_DEPTH`` = 8 buffer entries
shared by all ports, ``RDQ_DEPTH`` = 4 read-queue entries per port behind the AR register,
``FWDQ_DEPTH`` = 4 forward-queue entries per port. All parameters are checked at elaboration.

Ports
-----

=====================  ======  =================================================================
Signal                 Dir     Meaning
=====================  ======  =================================================================
``clk``, ``rst_n``     in      core clock, active-low asynchronous reset
``rd_*``               in/out  read request (valid/ready): ``rd_trk_i`` (becomes ARID),
                               ``rd_line_i``
``wr_*``               in/out  write request (valid/ready): ``wr_trk_i``, ``wr_line_i``, and the
                               write-data slot ``wr_port_i`` / ``wr_slot_i``
``wd_rd_*``            out/in  slot read port: ``wd_rd_port_o`` / ``wd_rd_slot_o`` equal
                               ``wr_port_i`` / ``wr_slot_i`` (combinational); the slot's line
                               (512), byte enables (64) and poison come back in the same cycle
``wd_rel_*``           out     slot release pulse (port, slot), one cycle after the write
                               handshake
``wr_done_*``          out     write-done pulse (trk), one cycle after the write handshake: the
                               line is in the buffer and visible to later reads
``swb_*``              in/out  write-back of a forwarded line from direct transfer
                               (valid/ready): ``swb_trk_i``, ``swb_line_i``, ``swb_data_i``
                               (512, beat 0 in bits 255:0, all bytes enabled),
                               ``swb_poison_i``; no pulse comes back for it
``md_*``               out/in  read-data stream per memory port (N_MEM side by side):
                               ``md_valid_o``, ``md_ready_i``, ``md_trk_o``, ``md_beat_o``,
                               ``md_data_o`` (256), ``md_poison_o``
``mem_*``              out/in  AXI4 master per memory port (AW, W, B, AR, R; N_MEM side by side)
``flt_mem_resp_o``     out     registered pulse: an RRESP or BRESP of SLVERR or DECERR
=====================  ======  =================================================================

Address interleave
------------------

The memory port of a line is ``line[MEM_SEL_W-1:0]`` (port 0 when ``N_MEM`` is 1), for reads
and writes alike. Every AXI address is the full line address ``{line, 6'b0}``: the
interleave bits are not removed, so each memory sees the block's address map unchanged.

Reads
-----

Read queue and AR (``ehn_memif_rdq``). Each port has an AR output register that drives the
AXI AR channel directly (only constant fields are added) and a ``RDQ_DEPTH``-entry
``ehn_fifo`` behind it. A read accepted while the port's FIFO is empty and its AR register is
empty or leaving is written straight into the AR register; otherwise it enters the FIFO, whose
head refills the AR register. So a new AR leaves every cycle while ARREADY is high, and a read
never overtakes an older one of its port. Fields: ARID = ``rd_trk`` zero-extended to
``MEM_ID_W`` (bit ``TRK_W`` clear, reserved for other requesters), ARLEN 1 (two beats),
ARSIZE 5 (32 bytes), ARBURST INCR, ARCACHE 4'b0011, ARPROT 0, ARQOS 0, ARLOCK 0. The
interface sets no limit on reads outstanding at the memory: the tracker's entries bound them.

Routing at acceptance (``ehn_memif``). In the read's handshake cycle its line is compared
with every buffer entry (``ehn_memif_wbb``, `Write-back buffer`_); the hit is the newest entry
of that line. Then:

- no hit: the read goes to the port's read queue;
- hit on an entry whose 64 byte enables are all set: the read goes to the port's forward queue
  as {trk, entry} and never reaches AXI;
- hit on a partially written entry: the read goes to the read queue and the overlay table
  records {entry} for ``rd_trk``, so its R beats take that entry's enabled bytes.

A hit pins the entry (a count per entry) until the forwarded line or the overlaid R beats have
entered the md stream register; an entry is never freed or reused while pinned.

``rd_ready_o`` = the addressed port's read FIFO not full and its forward queue not full, both
registered flags, selected by ``rd_line_i[MEM_SEL_W-1:0]``; it does not depend on the buffer
lookup.

Writes and the write-back buffer
--------------------------------

.. _Write-back buffer:

Intake (``ehn_memif_wbb``). Two write inputs share it, one write accepted per cycle: the
tracker's ``wr_*`` (data from an ingress write-data slot) and direct transfer's ``swb_*`` (a
forwarded dirty line, all 64 byte enables set). A two-way ``ehn_rr_arb`` picks one when both
are valid and alternates while both wait; ``wr_ready_o`` = some entry free (an OR of the
registered valid flags) and the forwarded line not granted, ``swb_ready_o`` likewise. Each
ready therefore depends on the other input's valid (a register in the tracker and in direct
transfer). In the handshake cycle the accepted line and its byte enables (from the ingress
slot for ``wr_*``, all ones for ``swb_*``) are merged over the newest buffered entry of the same
line (if any) and written into the lowest free entry; both inputs' lines are compared with the
entries in parallel and the grant selects the match vector after the compare. From the next
cycle the entry answers read lookups. The entry's index is pushed into the write channel of
the line's port. ``wd_rel_*`` and ``wr_done_*`` pulse in the next cycle for a tracker write
only: a forwarded line holds no slot, and its completion is reported by direct transfer
(``fwd_done``, after the ``swb`` handshake). ``swb_trk_i`` is not used by the logic; it names
the entry for checkers and waveforms. A forwarded line is ordered with the older writes of its
line, forwarded to later reads and written to memory exactly like a tracker write.

Two writes to one line. Both may be in the buffer at once. The newer entry is built as the
older entry's line with the newer write's enabled bytes on top, its byte enables the OR of
both, so the newest entry holds every buffered byte of the line and a read needs only that
entry. Memory ordering is kept by waiting: at allocation an entry records the older entries of
its line that have not yet had their B response, and its AW and W wait until all of them have
(``ent_blocked``). Memory so receives the writes of one line in acceptance order and ends with
the newest data (the newer write repeats the older write's bytes with the same values).
Poison: the merged line is poisoned when the new write is poisoned, or when the older entry was
poisoned and the new write does not cover all 64 bytes.

Write channel (``ehn_memif_wch``). Each port queues its entry indices in acceptance order
(``ehn_fifo``, ``WBB_DEPTH`` deep, never full). The head, once not blocked, drives AWVALID and
WVALID together: AWID = entry index (zero-extended), AWADDR = ``{line, 6'b0}``, AWLEN 1,
AWSIZE 5, AWBURST INCR, AWCACHE 4'b0011, AWPROT 0, AWQOS 0, AWLOCK 0, AWUSER[0] = poison, W
beat 0 (bytes 0-31) then beat 1 with WLAST, WSTRB = the line's byte enables of that beat. The
head leaves when AW and both W beats are accepted; the next head drives in the next cycle, so W
runs back to back across lines. AW and W fields come from the buffer flops through a
``WBB_DEPTH``:1 select on the registered head index.

B and freeing. BREADY is always high. BID's low ``clog2(WBB_DEPTH)`` bits name the entry; the
entry is freed at the end of the B cycle if it has no pins, else when its last pin is released.
An entry stays visible to reads (and keeps answering them) until it is freed, so a read never
misses data that is between its B response and the memory.

Read-data return
----------------

Per port (``ehn_memif_rret``) two sources share the md stream, a whole line at a time: the R
channel and the forward queue. A forwarded line starts only at a line boundary (no R burst half
delivered); after each forwarded line the R channel has priority for one cycle in which the
stream register can take a beat; if an R beat arrives then, its line goes first. So under load
the stream alternates between the two sources, and neither waits for more than one line of the
other. The two beats of a line are always adjacent on the stream, beat 0 first; ``md_beat`` of
R data is the beat count within the burst, ``md_trk`` is ``RID[TRK_W-1:0]``.

Overlay: for an R beat whose ``RID`` has an overlay record, every byte enabled in the recorded
entry replaces the memory byte. This is correct whatever the memory returns: a byte the
buffered writes cover comes from the buffer, which holds the newest value, and a byte they do
not cover is the same in memory before and after those writes. The record is cleared and the
pin released when the burst's beat 1 is taken.

The stream register is an ``ehn_skid`` (two entries): ``md_*`` are registers, and
``mem_rready_o`` = the registered skid-empty flag, gated only by registered arbitration state.
No path runs from ``md_ready_i`` or ``mem_rvalid_i`` to ``mem_rready_o``. The md stream is not
staged any further here; direct transfer takes it.

Error to poison: ``md_poison`` is set for an R beat with RRESP SLVERR or DECERR (RRESP[1]),
for a forwarded beat of a poisoned entry, and for an overlaid beat of a poisoned entry.
``flt_mem_resp_o`` pulses one cycle after any port's R beat or B response with RRESP[1] or
BRESP[1]; errors of several ports in one cycle give one pulse.

Pipelining and Latency
----------------------

Cycle t is the cycle of the named handshake.

===============================  ==============================================================
Event in cycle t                 Result
===============================  ==============================================================
read handshake, port idle        ARVALID in t+1 (the architecture's cycle 4 to cycle 5)
read handshake behind others     in order behind the port's waiting reads, one AR per cycle
read handshake, full-line hit    forward queue head in t+1; beat 0 on ``md_valid`` in t+2 and
                                 beat 1 in t+3 when the stream is free and ``md_ready`` high
R beat accepted                  on ``md_valid`` in t+1 (the stream register)
write handshake                  ``wd_rel``, ``wr_done`` in t+1; the entry answers reads from
                                 t+1; AWVALID and WVALID (beat 0) in t+1 when not blocked
swb handshake                    as a write handshake, without ``wd_rel`` and ``wr_done``
B response                       entry free in t+1 (no pins); ``wr_ready`` can rise in t+1
R or B error                     ``flt_mem_resp_o`` in t+1
===============================  ==============================================================

Throughput per port: one AR per cycle; one W beat per cycle (a line per two cycles); one md
beat per cycle. Write intake: one line per cycle (from either input) while entries are free.

Logic depth, estimated from the structure (not timed in the ASAP7 flow): the write handshake
cycle holds the ingress slot select, then the byte merge with an 8:1 select of the newest
entry, driven by a 34-bit compare against 8 entries (about 16 levels with buffering of the
512-bit select); an R beat goes through the overlay-table select by RID (128:1, 7 levels), the
8:1 entry select, the byte merge and the source select into the skid register (about 15
levels).

Ordering and Stalls
-------------------

- A read sees every write whose handshake was in an earlier cycle (through forwarding or
  overlay), whatever order the memory gives to AXI transactions with different IDs. A write
  accepted in the same cycle as a read of its line is not seen by that read; the tracker
  never issues such a pair for a read whose data is used (it serializes a line's
  transactions, and a write-back releases the line only after ``wr_done``).
- Reads of one port reach AR in acceptance order. Forwarded reads of one port reach the md
  stream in acceptance order. R data order is the memory's.
- Writes of one port issue in acceptance order; a head blocked behind an older write of its
  line stalls the later writes of its port until that B response (head of line).
- Writes of one line reach memory in acceptance order; reads see the newest. This holds for
  forwarded lines (``swb_*``) as for tracker writes: a PutV's bytes accepted after its owner's
  forwarded line are merged over that line.
- ``wr_*`` and ``swb_*`` alternate when both wait; neither waits more than one accepted write
  of the other while entries are free.
- ``rd_ready_o`` is low while the addressed port's read FIFO or forward queue is full (also for
  a read that would not use the full one). ``wr_ready_o`` is low while all ``WBB_DEPTH`` entries
  are in use (waiting for B or pinned).
- ``md_ready_i`` low holds the stream; after the skid entry fills, RREADY falls and forwarded
  lines wait. Direct transfer holds ``md_ready`` low while the action for the head beat's entry
  has not arrived; a forwarded line can get there first (it needs no memory), which then holds
  that port's stream for those cycles.

Requirements on the memory
--------------------------

- The memory must not interleave R beats of different IDs: beats are counted per port (beat 0,
  beat 1), not matched by ID, and RLAST is not used. Two beats per read are expected (ARLEN 1).
- RID and BID must echo ARID and AWID. Only their low ``TRK_W`` and ``clog2(WBB_DEPTH)`` bits are
  used.
- Poison written to memory travels on AWUSER[0]. A later read of that line returns it only if
  the memory answers it with SLVERR or DECERR (there is no RUSER); while the line is in the
  write-back buffer the buffer's poison flag is used.
- EXOKAY is treated as OKAY.

Storage
-------

Counts for soc-cluster (N_MEM 2, TRK_DEPTH 128, LINE_W 34), from the RTL's declarations; the
Yosys flop count of the whole unit is given under Verification.

==================================  ============================================================
Structure                           Flops
==================================  ============================================================
Write-back buffer data              8 entries x (34 line + 512 data + 64 byte enables +
                                    1 poison) = 4,888, no reset, written at allocation only
Write-back buffer control           8 x (valid, newest, B done, full + 8 blocking bits +
                                    8-bit pin count) = 160, reset
Release / write-done pulse          1 reset + 12 data
Intake arbiter                      2 reset (priority mask)
Overlay table                       128 valid (reset) + 128 x 3 entry index = 512
Read queue and AR, per port         4 x 41 FIFO + 41 AR register + 14 control
Write channel, per port             8 x 3 index FIFO + 26 control
Read-data return, per port          4 x 10 forward FIFO + 2 x 265 skid + 17 control
Fault pulse                         1
==================================  ============================================================

The buffer entries are flops, not RAM: forwarding, merging and the write channels read any
entry in the cycle they need it, and 8 entries of 611 bits is within the size the flow takes as
logic. With ``WBB_DEPTH`` 8 shared by all ports the sustained write rate is 8 lines per write
round trip (AW to B); a write-heavy stream against a memory with a 100-cycle write response is
limited to about 0.08 lines per cycle. The performance targets name read streams only; the write
rate has not been measured.

Not built yet
-------------

- Timeouts (HN_TMO_MEM) and the atomic unit's requests (ARID bit ``TRK_W`` is reserved for
  them); no ports beyond the ``ehn_top`` instance.
- Bound checkers for the rd, wr, swb, md and AXI channels (``dv/assertions/``).

Known weaknesses
----------------

- Requires a memory that does not interleave R data of different IDs; RLAST is ignored.
- A blocked write head stalls the other writes of its port (head of line).
- ``rd_ready_o`` depends on ``rd_line_i`` (the port select) and is low for every read of a port
  whose forward queue is full.
- A forwarded line that reaches direct transfer before its action holds that port's md stream
  until the action arrives.
- After each forwarded line the stream gives R one cycle of priority; with no R beat waiting
  that cycle is idle.
- Error events of several ports in one cycle are merged into one ``flt_mem_resp_o`` pulse.
- ``wr_ready_o`` depends on ``swb_valid_i`` and ``swb_ready_o`` on ``wr_valid_i`` (the intake
  arbiter); the two select muxes in front of the merge add about two levels to the write
  handshake cycle's estimate below.
- The memory interface does not check ``swb_trk_i`` or report anything for a forwarded line.
- An RID or BID that names no outstanding transaction corrupts the buffer or stream state; it is
  not detected.
- The logic depth estimates above are not timed.

Verification
------------

Run on this unit so far (the unit's tests are written by others from the specification):

- Verilator 5.052 ``--lint-only -Wall`` and slang on ``ehn_memif`` with the soc-cluster and
  edge-pair parameters: no warnings. The waivers are in the source, each with its reason
  (constants of the shared include not used by a module; output pins left open on purpose).
- Verible format check (``lint/verible_format.flags``): passes.
- Yosys 0.69 ``read_slang``, ``hierarchy -check``, ``proc``, ``check -assert``, no ``$dlatch``:
  passes for both configurations. ``ehn_top`` elaborates in slang with this unit in both
  configurations. Flop count after Yosys ``proc``, ``flatten``, ``techmap``: 7,286 in
  soc-cluster (404 with reset), 5,922 in edge-pair (211 with reset), counted before the
  ``swb_*`` input (its intake arbiter adds 2 reset flops; not recounted); not synthesized for
  area or timed. The elaboration check was repeated with the ``swb_*`` input for both
  configurations (``hierarchy -check``, ``proc``, ``check -assert``, no latch cells): passes.
- A smoke run (Verilator, not committed; N_MEM 2 and 1 with TRK_DEPTH 16 on seven and five
  seeds, N_MEM 2 with TRK_DEPTH 128 and 30,000 requests on two seeds; built with
  ``--x-assign unique --x-initial unique`` and run with random initial state on the later seeds):
  random reads and writes over 24 lines that share low address bits, full and partial byte
  enables, a memory model with random latency that orders reads and writes of different IDs
  freely, random AW, W, AR, R and md backpressure and 3% SLVERR read bursts. Checked: every
  read's data against a byte-level reference updated in acceptance order, beat order and line
  contiguity per stream, poison on error beats, one slot release and one write done per
  write, an empty buffer at the end, and every memory line equal to the reference at the end;
  ARVALID in the cycle after an idle read's handshake. About 2,200 reads (300 to 390 forwarded,
  210 to 270 overlaid) and 1,800 writes per short run, about 18,000 reads and 12,000 writes per
  long run; all passed. One AR per cycle per port and the stated cycle counts other than the
  idle AR latency were not measured by the smoke run. Five deliberate faults applied to
  copies of the RTL (no overlay, no merge, no same-line blocking, freeing a pinned entry, a
  forward starting inside an R burst) each made it fail.
- The ``swb_*`` input, added later, was run on its own (Verilator, not committed; N_MEM 2 and
  1, N_CCP 2, TRK_DEPTH 16, three seeds each, random initial state): random reads, partial and
  full tracker writes and ``swb`` lines over six lines sharing both ports, never writing a line
  while a read of it is outstanding (the tracker's serialization), an in-order AXI memory model
  with random B and R delays, random AW, W, AR and md backpressure. Checked: never two writes
  accepted in one cycle, every read's data against a byte-level reference updated at
  acceptance, one ``wd_rel`` and one ``wr_done`` per tracker write and none for ``swb``
  writes, every memory line equal to the reference and the buffer empty at the end; about
  2,100 to 2,400 reads, 800 to 950 tracker writes and 780 to 960 ``swb`` writes per run, with
  1,700 to 3,400 cycles in which both inputs were valid; all passed. A deliberate fault (the
  tracker line's match vector used for ``swb`` writes) applied to a copy made it fail. The
  earlier random run above was not repeated with the arbiter in place.
