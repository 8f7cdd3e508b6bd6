Memory interface
================

The memory interface (``rtl/memif``) turns the tracker's line reads and writes into AXI4
bursts on ``N_MEM`` memory master ports, interleaved by a hash of the line address. Each port
takes reads on one input per memory port, holds every written line in its own write-back
buffer until the memory has answered the write with an OKAY B response, overlays the buffered
bytes of a line on the memory data of a later read of it, issues the writes of
one line in order with one AWID instead of waiting for the older B, converts read response
errors into per-beat poison, retries a write that receives an error response once, keeps a
write lost after its retry (or ended by the memory timeout) as a line for which later reads
are poisoned (a lost-line record, not a buffer entry), and reports every error response, lost
write, timeout and response with an ID that names no outstanding transaction as a fault event
with its port, ID, buffer entry and (for writes) line address.
Interfaces are fixed in ``doc/architecture.rst`` (tracker to memory interface, write-data slot
read port, memory interface to direct transfer).

====================  ========================================================================
Module                Function
====================  ========================================================================
``ehn_memif``         Parameter checks, address interleave of writes, per-port read
                      inputs, write intake arbiter, per-port instances, fault events.
``ehn_memif_fold``    The address interleave (port of a line, binary and one-hot), for this
                      unit's writes and for the source of the per-port read inputs.
``ehn_memif_rdq``     One port's read queue (``TRK_DEPTH`` entries) and AR register.
``ehn_memif_wbb``     One port's write-back buffer: line CAM and entry state in flops, line
                      data in ``ehn_ram_2p``, merge at intake, read lookup, pins, the
                      lost-line record, the RAM read port arbiter, freeing, room.
``ehn_memif_wch``     One port's AW, W and B channels: write queue and retry queue, line
                      queue, per-AWID B matching, retry, the write timeout.
``ehn_memif_rret``    One port's read-data return: R input register, ID check, overlay read,
                      byte merge, the md output queue.
====================  ========================================================================

Signal prefixes: ``mi_`` (``ehn_memif``), ``rdq_``, ``wbb_``, ``wch_``, ``rr_`` (the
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
``WBB_DEPTH``  write-back buffer entries per memory port, power of 2 from 4 to 128; default 64
               (see `Sizing`_); ``WBB_IDX_W = clog2(WBB_DEPTH)``
=============  ===============================================================================

Fixed sizes (localparams): the read queue of each port holds ``TRK_DEPTH`` reads in RAM plus
two in its AR queue; the md output queue of each port holds 3 beats. AWID is ``MEM_ID_W`` (8) bits of the line (`Write channel`_).
All parameters are checked at elaboration.

``ehn_memif_fold`` has the parameters ``N_MEM`` and ``LINE_W``, the input ``line_i``
(``LINE_W``) and the outputs ``port_o`` (``max(1, MEM_SEL_W)`` bits) and ``port_oh_o``
(``N_MEM``, one-hot); it is combinational (`Address interleave`_).

Ports
-----

=====================  ======  =================================================================
Signal                 Dir     Meaning
=====================  ======  =================================================================
``clk``, ``rst_n``     in      core clock, active-low asynchronous reset
``rd_*``               in/out  read requests, one valid/ready input per memory port (N_MEM
                               side by side): ``rd_valid_i`` (N_MEM), ``rd_ready_o`` (N_MEM,
                               each constant 1, see `Reads`_), ``rd_trk_i`` (N_MEM x TRK_W,
                               becomes ARID), ``rd_line_i`` (N_MEM x LINE_W). Input ``p``
                               carries only lines whose port (``ehn_memif_fold``) is ``p``;
                               the unit does not fold a read again. Every input may carry a
                               read in the same cycle
``wr_room_o``          out     per memory port (N_MEM), registered: the port's buffer has at
                               least 3 free entries (`Ordering and Stalls`_)
``wr_*``               in/out  write request (valid/ready): ``wr_trk_i``, ``wr_line_i``, and the
                               write-data slot ``wr_port_i`` / ``wr_slot_i``; ``wr_io_i``: an
                               I/O PutV, whose line is in the I/O bridge (port ``wr_port_i``,
                               slot named by ``wr_txnid_i``, 6 bits)
``wd_rd_*``            out/in  slot read port: ``wd_rd_port_o`` / ``wd_rd_slot_o`` equal
                               ``wr_port_i`` / ``wr_slot_i`` (combinational); the slot's line
                               (512), byte enables (64) and poison come back in the same cycle
``io_rd_*``            out/in  I/O bridge read port, for a write with ``wr_io_i``:
                               ``io_rd_valid_o`` (the handshake), ``io_rd_port_o`` =
                               ``wr_port_i``, ``io_rd_txnid_o`` = ``wr_txnid_i`` in the
                               handshake cycle; ``io_rd_data_i`` (512) and ``io_rd_be_i`` (64)
                               in the next cycle
``wd_rel_*``           out     slot release pulse (port, slot), one cycle after the write
                               handshake
``wr_done_*``          out     write-done pulse (trk), one cycle after the write handshake: the
                               line is in the buffer and visible to later reads
``swb_*``              in/out  write-back of a forwarded line from direct transfer
                               (valid/ready): ``swb_trk_i``, ``swb_line_i``, ``swb_data_i``
                               (512, beat 0 in bits 255:0, all bytes enabled),
                               ``swb_poison_i``; no pulse comes back for it
``wb_*``               in/out  write-back of an atomic result line from the atomic unit
                               (valid/ready), the same form as ``swb_*``: ``wb_trk_i``,
                               ``wb_line_i``, ``wb_data_i`` (512, all bytes enabled),
                               ``wb_poison_i``; no pulse comes back (the atomic unit reports
                               its write to the tracker one cycle after the handshake)
``md_*``               out/in  read-data stream per memory port (N_MEM side by side):
                               ``md_valid_o``, ``md_ready_i``, ``md_trk_o``, ``md_beat_o``,
                               ``md_last_o``, ``md_data_o`` (256), ``md_poison_o``
``mem_*``              out/in  AXI4 master per memory port (AW, W, B, AR, R; N_MEM side by side)
``flt_mem_resp_o``     out     registered pulse: any port's fault event below (the
                               HN_FLT_STATUS source FLT_MEM_RESP)
``flt_r_*``            out     read-side fault event per port (N_MEM side by side), registered:
                               ``flt_r_valid_o``, ``flt_r_kind_o`` (1), ``flt_r_id_o``
                               (MEM_ID_W, the RID)
``flt_b_*``            out     write-side fault event per port (N_MEM side by side),
                               registered: ``flt_b_valid_o``, ``flt_b_kind_o`` (2),
                               ``flt_b_id_o`` (MEM_ID_W, the BID; for a timeout the entry's
                               AWID), ``flt_b_line_o`` (LINE_W, the write's line; the
                               address is ``{flt_b_line, 6'b0}``), ``flt_b_ent_o``
                               (WBB_IDX_W, the write-back buffer entry), ``flt_b_tmo_o`` (1:
                               the write was ended by the memory timeout, no B came)
``cfg_tmo_mem_i``      in      HN_TMO_MEM (REG_DATA_W, core clock domain): the memory
                               timeout in cycles, also of a write's B; 0 turns the write
                               timeout off
=====================  ======  =================================================================

Fault event kinds (``rtl/include/ehn_defs.vh``):

=======================  =====  ==============================================================
Name                     Value  Event
=======================  =====  ==============================================================
``MIF_FLT_R_RESP``       1'd0   an R beat with RRESP SLVERR or DECERR (delivered poisoned);
                                ``flt_r_id`` is its RID
``MIF_FLT_R_STRAY``      1'd1   an R beat whose RID names no read outstanding on this port, or
                                whose RLAST does not match its ID's beat count (RLAST on beat
                                0, or none on beat 1); ``flt_r_id`` is its RID
``MIF_FLT_B_RETRY``      2'd0   a write error that is recovered (correctable): a B response
                                with BRESP SLVERR or DECERR to the first attempt of the
                                newest entry of its line (the write is issued once more), or
                                an error B or a timeout (``flt_b_tmo``) of an entry that has a
                                newer entry of its line in the buffer (that newer write
                                carries every byte of it and is still to finish);
                                ``flt_b_line`` is its line
``MIF_FLT_B_LOST``       2'd1   a write lost (uncorrectable): SLVERR or DECERR to the retry of
                                the newest entry of its line, or the memory timeout of such an
                                entry (``flt_b_tmo``). Memory's copy of the line is unknown;
                                later reads of the line are poisoned (the lost-line record,
                                see `B responses, errors and freeing`_);
                                ``flt_b_line`` is its line, ``flt_b_ent`` its entry
``MIF_FLT_B_STRAY``      2'd2   a B response whose BID names no write of this port awaiting B
                                and no write ended by the timeout whose B is owed;
                                ``flt_b_line`` and ``flt_b_ent`` are zero
``MIF_FLT_B_LATE``       2'd3   the late B response of a write ended by the timeout (dropped);
                                ``flt_b_id`` is its BID, ``flt_b_line`` and ``flt_b_ent`` are
                                zero (the entry may hold another write by then)
=======================  =====  ==============================================================

An R error event names the tracker entry by its RID; the line address of a read is held by the
tracker entry (``rd_trk``) and is not repeated here. A report of a write needs
``flt_b_kind``, ``flt_b_line`` (address), ``flt_b_ent`` and ``flt_b_tmo``: a ``MIF_FLT_B_LOST``
event is to be logged uncorrectable with the address ``{flt_b_line, 6'b0}``; a
``MIF_FLT_B_RETRY`` event correctable. Each port has at most one R event and one B event per
cycle (one R beat and one B response or timeout per cycle). ``flt_mem_resp_o`` pulses one cycle
after any of them; events of several ports in one cycle give one pulse there and one event on
each port's ``flt_r_*`` / ``flt_b_*``.

Address interleave
------------------

The memory port of a line is an XOR fold of the whole line address ``line = addr[PA_W-1:6]``
in groups of ``MEM_SEL_W`` bits, for reads and writes alike:

::

   N_MEM = 1:  port = 0
   N_MEM > 1:  port = XOR over j = 0 .. G-1 of line[j*MEM_SEL_W +: MEM_SEL_W],
               G = ceil(LINE_W / MEM_SEL_W); bits of the last group at or above LINE_W are 0.

So with ``N_MEM`` = 2 the port is the parity of all ``LINE_W`` line bits; with ``N_MEM`` = 4
(two-bit groups) it is ``line[1:0] ^ line[3:2] ^ ... ^ line[LINE_W-1:LINE_W-2]`` (``LINE_W``
even) or, for odd ``LINE_W``, the last group is ``{1'b0, line[LINE_W-1]}``.
Worked values (PA_W 40, ``LINE_W`` 34, byte addresses): with ``N_MEM`` = 2, address
``0x0_0000_0000`` maps to port 0, ``0x40`` (line 1) to 1, ``0x80`` (line 2) to 1, ``0xC0``
(line 3) to 0, ``0x1000`` (line 64) to 1, ``0x1040`` (line 65) to 0. With ``N_MEM`` = 4,
lines 0, 1, 2, 3 map to ports 0, 1, 2, 3, lines 4, 5, 6, 7 to ports 1, 0, 3, 2, and line 8 to
port 2.

Any stride of ``2^k`` lines spreads evenly: write a line as ``h * 2^k + l`` with
``l < 2^k``; the ``N_MEM`` lines with ``h`` = ``N_MEM * m`` to ``N_MEM * m + N_MEM - 1`` (any
``m``, any ``l``) fall on ``N_MEM`` different ports, because they differ only in the two (or
one) bits ``k`` and ``k+1`` (or ``k``), which enter the fold as distinct values (bit ``k``
alone, or bits ``k`` and ``k+1`` in one group, or in two adjacent groups as the values 2 and
1). So a stream of strided lines puts one line on each port in every aligned group of
``N_MEM`` of them. Every AXI address is the full line address ``{line, 6'b0}``: no bits are
removed, so each memory sees the block's address map unchanged. The fold is about five XOR
levels (17 inputs per port bit in soc-cluster) on the tracker's registered line.

Reads
-----

Acceptance (``ehn_memif``). Each memory port has its own read input (``rd_*[p]``), so reads of
different ports are accepted in the same cycle and no read waits for another port's read.
The source folds the line (``ehn_memif_fold``) and offers the read on the input of its port.
Each ``rd_ready_o`` bit is constant 1: each port's read queue holds ``TRK_DEPTH`` reads and a
tracker entry has at most one memory read outstanding, so no queue is ever full and no port's
AR backpressure stops a read for another port. In the handshake cycle the port's read queue
takes the read, the read is marked outstanding for that port and its ID's beat count is set to
beat 0, and the line is looked up in that port's write-back buffer (`Write-back buffer`_). On a
hit (the newest entry of the line), the entry is pinned and the per-ID overlay record {valid,
entry} is written for ``rd_trk``. Every read goes to AXI, also one whose line is wholly in the
buffer (answering such a read from the buffer is not built, see `Not built yet`_).

A read accepted in the cycle its line is written is not seen by that write (see `Ordering and
Stalls`_).

Read queue and AR (``ehn_memif_rdq``). Each port has a two-entry AR queue (``ehn_fifo``) that
drives the AXI AR channel (only constant fields are added after its output select) and a
``TRK_DEPTH``-word ``ehn_ram_2p`` behind it (41 bits a word in soc-cluster). A read accepted
while the RAM holds no read and no RAM read is in flight goes straight into the AR queue if it
has room (ARVALID in the next cycle); otherwise it is written into the RAM. The RAM's oldest
read is read out while the AR queue is sure to have room for it a cycle later (its occupancy,
plus the read in flight, minus the AR leaving in this cycle, is below two), and enters the AR
queue in the next cycle. So a new AR leaves every cycle while ARREADY is high, also while the
RAM drains, and reads of one port reach AR in acceptance order. Fields: ARID = ``rd_trk``
zero-extended to ``MEM_ID_W`` (bit ``TRK_W`` clear, reserved for other requesters), ARLEN 1 (two
beats), ARSIZE 5 (32 bytes), ARBURST INCR,
ARCACHE 4'b0011, ARPROT 0, ARQOS 0, ARLOCK 0.

Read-data return (``ehn_memif_rret``), three stages per port:

1. R input register. RREADY is the registered "free" flag of a two-entry ``ehn_skid`` that takes
   RID, RDATA, RRESP and RLAST straight from the port; no logic sits in front of it and no path
   runs from ``md_ready_i`` to RREADY.
2. ID stage. The head beat's RID selects its ID's state
   (per-port outstanding bit, beat count, overlay record; ``TRK_DEPTH``:1 selects of flops). A
   beat whose RID bits above ``TRK_W`` are
   not zero, whose ID has no read outstanding on this port, or whose RLAST differs from
   "beat count is 1" is dropped (taken from the skid, not delivered, the ID's state unchanged)
   and reported (``MIF_FLT_R_STRAY``). Otherwise the beat's position is the ID's count; the
   count advances (beat 1 after beat 0), and the last beat clears the outstanding bit and the
   overlay record and, one cycle later, releases the pin. A beat with an overlay record reads its
   entry's row from the port's buffer RAM in this cycle (`RAM read port`_); it waits here while
   the RAM port is given to another reader. A beat leaves this stage only when the md output queue
   will have room for it in the next cycle (its occupancy plus the beat in stage 3 is below 3).
3. Merge stage. The beat's data takes every byte enabled in the RAM row's half of its beat
   (row bits 255:0 and enables 31:0 for beat 0, the upper halves for beat 1) over the memory
   byte, and enters the md output queue.

``md_poison`` is set per beat: for an R beat with RRESP SLVERR or DECERR (RRESP[1]) unless its
overlay row enables all 32 bytes of that beat (its half of the row's byte enables: then no
memory byte of the beat is used), for any beat whose overlay row is poisoned or whose
entry is lost (``MIF_FLT_B_LOST``, its flag read in the ID stage), and for every beat of a read
whose line was in the port's lost-line record (or after the record's overflow) when the read
was accepted (a per-ID flag, ``TRK_DEPTH`` bits per port). So of an
error burst whose beat 0 is wholly buffered and beat 1 is not, only beat 1 is poisoned. The
overlay is correct whatever the memory returns: a byte the
buffered writes cover comes from the newest entry, which holds every buffered byte of the line,
and a byte they do not cover is the same in memory before and after those writes.

md output queue: an ``ehn_fifo`` of 3 beats; ``md_*`` are its registered entries through its
one-hot output select. ``md_trk`` = ``RID[TRK_W-1:0]``, ``md_beat`` = the ID's beat count,
``md_last`` = RLAST. Beats of different IDs leave in the order the memory returned them: they
may interleave beat by beat, as the memory interleaved them. The two beats of one ID always
leave beat 0 first.

Writes and the write-back buffer
--------------------------------

.. _Write-back buffer:

Each memory port has its own buffer of ``WBB_DEPTH`` entries. An entry holds one line: the line
address, the entry state and the pin count in flops (the line CAM), and the line address, the
poison flag, the 64 byte enables and the 512 data bits as one 611-bit row (``{line, poison,
byte enables, data}``, soc-cluster widths) of an ``ehn_ram_2p`` (one read port, one write port;
tiled from macros when over 4,096 bits). The write channel takes AWADDR from the row.

Intake (``ehn_memif``, ``ehn_memif_wbb``). Three write inputs share it, one write accepted
per cycle for all ports together: the tracker's ``wr_*`` (data from an ingress write-data
slot), direct transfer's ``swb_*`` (a forwarded dirty line) and the atomic unit's ``wb_*`` (an
atomic result line); the last two carry whole lines (all 64 byte enables set). The two
full-line inputs first meet in a two-way ``ehn_rr_arb`` (the full-line pre-arbiter), whose
grant depends only on their two valids (registers in their units) and its own state, and which
moves on only when the intake takes the full-line input; its 2:1 select gives the full-line
offer (line, data, poison). A second two-way ``ehn_rr_arb`` picks the tracker write or the
full-line offer when both can be taken and alternates while both wait. So with all three
waiting the tracker write is taken every other cycle and the forwarded line and the atomic
result take turns in the cycles between. ``wr_ready_o`` is the addressed port's buffer having a
free entry (its registered free flag, selected by the fold of ``wr_line_i``) and the full-line
offer not granted; ``swb_ready_o`` and ``wb_ready_o`` are the full-line offer granted (the fold
of the offered line selects the free flag) and the pre-arbiter's grant naming that input. In
the handshake cycle (t) the accepted write's line is compared with the port's entries (the
tracker's line and the full-line offer are compared in parallel and the grant selects the
match vector after the compare); the newest valid entry of the line (if any) is the previous entry, and the write takes
the lowest free entry, which answers read lookups from cycle t+1. The write is registered
(stage A). In t+1 stage A reads the previous entry's row from the RAM (`RAM read port`_). In t+2
stage B writes the new row: the new write's enabled bytes over the previous entry's row, byte
enables the OR of both, poison set when the new write is poisoned, or when the previous entry
was poisoned and the new write does not enable all 64 bytes. When the previous entry is the
write one cycle ahead (in stage A at t, so its row is written in t+1, the cycle this write
would read it), the RAM read is skipped and the row stage B wrote in t+1 (held in a register)
is used instead. The entry's index is pushed into the port's write queue in t+2. ``wd_rel_*``
and ``wr_done_*`` pulse in t+1 for a tracker write only: a forwarded line holds
no slot, and its completion is reported by direct transfer (``fwd_done``, after the ``swb``
handshake); an atomic result's by the atomic unit (its ``done``, one cycle after the ``wb``
handshake).

An I/O PutV (``wr_io_i``) has its line in the I/O bridge's write-line RAM, a synchronous RAM
that answers one cycle after its address. The write is accepted like any tracker write (same
readiness, same line compare and entry choice in t); ``io_rd_valid_o`` pulses in t with the
bridge port and txnid, and the bridge's data and byte enables arrive in t+1, when the write is
in stage A (it only registers data there); stage B takes them instead of stage A's registered
copy (``in_late_i`` of ``ehn_memif_wbb``). So the row is written in t+2 as for any write, the
entry answers lookups from t+1, and ``wr_done_*`` pulses in t+1. The write is not poisoned
(AXI4 write data carries no poison) and pulses no ``wd_rel_*`` (it holds no ingress slot; the
bridge frees its slot when the tracker's COMP or ERR reaches it, after ``wr_done``).
``swb_trk_i`` and ``wb_trk_i`` are not used by the logic; they name the entry for checkers and
waveforms.

Two writes to one line. Both may be in the buffer at once. The newer entry is built as the
previous entry's row with the newer write's enabled bytes on top, so the newest entry holds
every buffered byte of the line and a read needs only that entry. Memory ordering is kept on the
AXI side, not by waiting: every write of a line carries the same AWID (``MEM_ID_W`` bits of the
line, below), and AXI4 keeps writes with one ID in order, so memory receives the writes of one
line in acceptance order and ends with the newest data (a newer write repeats the older write's
bytes with the same values). No write waits for another write's B, so a line written again and
again stalls neither the port's other writes nor its own.

.. _Write channel:

Write channel (``ehn_memif_wch``). Each port queues its entry indices in acceptance order
(``ehn_fifo``, ``WBB_DEPTH`` deep, never full) and has a retry queue of the same depth. The head
is the retry queue's head if there is one, else the write queue's. The head's row is read from
the RAM (`RAM read port`_) and the head leaves its queue; in the next cycle row and index enter
the port's two-line queue (``ehn_fifo``). A row is read only while that queue is sure to have
room for it a cycle later (its occupancy, plus the row in flight, minus the line leaving in this
cycle, is below two). The line queue's head drives AWVALID and WVALID together: AWID =
``line[MEM_ID_W-1:0]`` (the low eight bits of the line address, so two lines that share them are
ordered together too), AWADDR = ``{line, 6'b0}``, AWLEN 1, AWSIZE 5, AWBURST INCR, AWCACHE
4'b0011, AWPROT 0, AWQOS 0, AWLOCK 0, AWUSER[0] = poison, W beat 0 (bytes 0-31) then beat 1 with
WLAST, WSTRB = the row's byte enables of that beat. The head leaves when AW and both W beats are
accepted; the next line is already in the queue, so W runs back to back across lines. From its
AW handshake an entry awaits B, with a count of the older writes of its AWID that owe a B: the
entries of that AWID awaiting B and the writes of that AWID ended by the timeout whose late B
has not come (`Write timeout`_); taken from registered state in the AW cycle, less one when a B
of that AWID comes in that cycle.

B responses, errors and freeing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

BREADY is always high. AXI4 returns the B responses of one ID in AW order and bounds no
latency, so a B response belongs to the oldest write of its ID that owes one. That is the entry
that awaits B with AWID = BID and a count of zero; with no such entry, and a late B owed to
that AWID, it is the late B of the oldest write ended by the timeout: it is dropped, the AWID
owes one late B less, and ``MIF_FLT_B_LATE`` is reported; with neither it is dropped and reported
(``MIF_FLT_B_STRAY``). Either way, every entry of that AWID awaiting B with a nonzero count
counts down by one. A timeout changes no count: the ended write keeps its place in its AWID's
order until its late B, so that B is never taken for a younger write.

- OKAY or EXOKAY: the write has finished.
- SLVERR or DECERR, and the entry has a newer entry of its line in the buffer (it is not the
  newest): that newer write carries every byte of this one and is issued after it with the
  same AWID, so the entry finishes as for OKAY and ``MIF_FLT_B_RETRY`` is reported with the line.
- SLVERR or DECERR to the first attempt of the newest entry: the entry is marked retried, its
  index enters the port's retry queue (ahead of every write not yet issued), and
  ``MIF_FLT_B_RETRY`` is reported with the line. The entry keeps its data and stays visible to
  reads; the retry issues AW and W again with the same row and AWID. A later write of the line
  is accepted after the error (else the entry would not be the newest) and so issues after the
  retry.
- SLVERR or DECERR to the retry of the newest entry: the write is lost. ``MIF_FLT_B_LOST`` is
  reported with the line and entry (uncorrectable: memory's copy of the line is unknown). The
  entry's line enters the port's lost-line record (16 lines of ``{valid, line}`` in flops,
  compared like the CAM) and the entry stops being the newest of its line, so it is freed once
  unpinned: a lost line holds no buffer entry. Every later read of the line gets poisoned data
  (the record is compared with the read's line at acceptance; a read accepted before that
  overlays the lost entry, poisoned by its lost flag), so no read returns memory's stale copy
  unpoisoned. The next write of the line (any input) clears the record at its intake; it merges
  over nothing and is poisoned unless it enables all 64 bytes (then memory gets the whole line
  again), and it carries the poison to memory on AWUSER; its entry answers later reads.
  With the record full, the lost entry is kept in the buffer instead as the line's lost newest
  entry (reads overlay it poisoned, the next write merges over its row and frees it), while
  fewer than ``WBB_DEPTH - 4`` entries are kept, so at least four entries stay for writes.
  Past that (16 + ``WBB_DEPTH - 4`` lost lines not yet written again) the port can no longer
  tell its lost lines apart: an overflow flag is set and from then every read of the port is
  poisoned and every write merged poisoned unless it enables all 64 bytes, until reset. That
  loss is reported as the line's ``MIF_FLT_B_LOST``, like any other (see `Known weaknesses`_).

.. _Write timeout:

Write timeout. Each port has one time base that ticks every ``P = ceil(HN_TMO_MEM / 8)`` cycles
(none when HN_TMO_MEM is 0) and four age bits per entry, started at the entry's AW handshake and
advanced by each tick; nine ticks make it due (8P to 9P cycles after the AW handshake, plus the tick
phase), and a B response stops it. A change of HN_TMO_MEM takes effect at the next tick of the
running period; writing 0 stops the ticks at once (ages hold; an entry already due is still ended),
and a nonzero value written over 0 ticks at once, then every P cycles. In a cycle with no B response
the lowest-numbered due entry is ended with the same rule as an error to the retry: the newest entry
of its line becomes lost (``MIF_FLT_B_LOST``), any other finishes (``MIF_FLT_B_RETRY``, its newer
write covers it); the event has ``flt_b_tmo`` set, ``flt_b_id`` = the entry's AWID. The ended
write's AWID then owes a late B: each port keeps a 2-bit count of owed late B responses per AWID
(256 x 2 bits, flops), one more at each such timeout and one less at each late B (`B responses,
errors and freeing`_). A late B that never comes leaves its count set and the counts of that AWID's
younger entries one higher; AXI4 answers the later writes of that ID only after it, so they too end
by the timeout and are reported, while every other AWID's writes go on. A count returns to zero only
when the owed B responses arrive; it costs no buffer entry. A due entry whose AWID already owes
three late B responses is not ended: it is held (its age code says so), keeps its entry and answers
reads with its data until a late B of its AWID comes, and is then due again.

A finished entry is freed one cycle after it has finished with no pins (a lost entry kept while
the record is full: once it is no longer the newest of its line), and not while a read accepted
in that cycle takes it (the free flag comes from registered state); until then it stays visible
to reads and keeps answering them, so a read never misses data that is between its B response
and the memory.

RAM read port
~~~~~~~~~~~~~

Each port's buffer RAM has one read port and three readers, granted by fixed priority in the
cycle of the read: (1) intake stage A's previous-entry read (an accepted write cannot wait),
(2) the write channel's head read, (3) the read return's overlay read. Stage A's request is a
register, so the grants of the other two depend on no compare of this cycle. A reader that is
not granted retries in the next cycle; the write channel needs the port at most once per two
cycles (one line per two W beats), so the overlay read gets at least every other cycle while no
same-line write is taken.

Sizing
~~~~~~

An entry is held from intake to its final B response and one cycle more; at a W rate of one
line per two cycles a port writes at most 0.5 lines per cycle, and N_MEM ports together
``N_MEM / 2``. With a write response ``L`` cycles after the last W beat, an entry is held about
``L + 9`` cycles (intake to AWVALID 5, two W beats, B, finished, free), so a port streaming at
rate ``r`` needs about ``r * (L + 9)`` entries; for the requirement's 0.9 lines per cycle over
two ports (0.45 each) with ``L`` = 100 that is 50 entries per port. ``WBB_DEPTH`` = 64 per port
allows 64 / 109 = 0.59 lines per cycle per port against ``L`` = 100, so the W channel's 0.5 is
the limit.
edge-pair (one memory port) is limited to 0.5 lines per cycle by its W channel. Reads that pin
entries and retries hold entries longer. These figures are computed, not measured.

Pipelining and Latency
----------------------

Cycle t is the cycle of the named handshake.

===============================  ==============================================================
Event in cycle t                 Result
===============================  ==============================================================
read handshake, port idle        ARVALID in t+1 (the architecture's cycle 4 to cycle 5)
read handshake behind others     in order behind the port's waiting reads, one AR per cycle
R beat accepted (RVALID/RREADY)  ID stage in t+1, merge stage in t+2, on ``md_valid`` in t+3
                                 (when no beat waits ahead of it)
write handshake                  ``wd_rel`` (not for an I/O PutV), ``wr_done`` in t+1; an I/O
                                 PutV's ``io_rd_valid`` in t, its data in t+1; the entry answers
                                 read lookups
                                 from t+1; its row is in the RAM at the end of t+2; head of
                                 its write queue in t+3; row read in t+3 when the line queue
                                 has room (never waiting for an older write of its line);
                                 AWVALID and WVALID (beat 0) in t+5
swb or wb handshake              as a write handshake, without ``wd_rel`` and ``wr_done``
final B (OKAY, or error of an     entry finished in t+1, free in t+2 when unpinned;
entry with a newer one)          ``wr_ready`` can rise in t+2
B error on the first attempt     index in the retry queue in t+1
(newest entry)
B error on the retry, or the     line in the lost-line record in t+1, reads of the line
timeout (newest entry)           poisoned from t+1; entry free in t+2 when unpinned (kept
                                 while the record is full: freed in the cycle after a newer
                                 write's intake when unpinned)
write timeout due in t           ended in t when no B response comes in t, else in the first
                                 cycle without one (one due entry per cycle); held instead
                                 while its AWID owes three late B responses
late B of an ended write in t    dropped in t, ``MIF_FLT_B_LATE`` in t+1; the counts of its
                                 AWID's entries one lower from t+1
fault event                      ``flt_r_*`` / ``flt_b_*`` and ``flt_mem_resp_o`` in t+1
===============================  ==============================================================

Throughput per port: one AR per cycle; one W beat per cycle (a line per two cycles), also for
writes of one line back to back; one R beat per cycle through the return stages while overlay
reads get the RAM port; one md beat per cycle. Read intake: one read per
cycle on every port's input. Write intake: one line per cycle over all ports while entries are
free.

Logic depth. A Yosys 0.69 generic synthesis of ``ehn_memif`` alone at soc-cluster parameters
(``read_slang``, ``synth -flatten -run begin:fine``, ``techmap``, ``abc -g
AND,NAND,OR,NOR,XOR,XNOR,MUX``, ``ltp -noff``; RAM macros' simulation models included, so the
count is not an area figure) gives 121,702 cells and a longest topological path of 35 two-input
gates: a buffer entry's valid flag, the free flag, the intake arbiter (``swb_ready_o``), the
grant's select of the previous-entry hit and the new entry's blocking flag. Before the two-stage
intake and the registered pin release that path was 51 gates (the RAM grant in front of the pin
counters and the free flag). Not timed in the ASAP7 flow. From the structure: the fold is about 5
XOR levels; the write handshake cycle holds the ingress slot select, the fold and the intake
arbiter in parallel with a 34-bit compare against ``WBB_DEPTH`` entries, then the match select
and the newest-entry encode into registers; the merge is two cycles later (RAM output, a 2:1
bypass and the byte select); the ID stage is a ``TRK_DEPTH``:1 select by the registered RID (about 8
levels) into the RAM read arbiter (about 3 more); the merge stage is a 2:1 half select and a byte
select
after the RAM output.

Ordering and Stalls
-------------------

- A read sees every write whose handshake was in an earlier cycle (overlay), whatever order the
  memory gives to AXI transactions with different IDs. A write accepted in the same cycle as a
  read of its line is not seen by that read; the tracker never issues such a pair for a read
  whose data is used (it serializes a line's transactions, and a write-back releases the line
  only after ``wr_done``; an atomic result is written before the atomic's entry is done).
- Reads of different ports are accepted in the same cycle on their own inputs. Reads of one
  port reach AR in acceptance order. R data order is the memory's; the md stream keeps it, so
  beats of different IDs interleave on ``md_*`` as they did on R.
- Writes of one port issue in acceptance order, retries first. No write waits for another
  write's B: a line written again while its older write awaits B issues behind it at once with
  the same AWID, and stalls nothing.
- Writes of one line reach memory in acceptance order (one AWID, which AXI4 orders), a retry
  before any later write of the line; reads see the newest. This holds for forwarded lines (``swb_*``) and atomic results
  (``wb_*``) as for tracker writes: a PutV's bytes accepted after its owner's forwarded line are
  merged over that line.
- ``wr_*`` and the full-line offer alternate when both wait; ``swb_*`` and ``wb_*`` alternate
  within the full-line offer. While entries are free, a tracker write waits for at most one
  accepted full line, and a full line for at most one line of the other full-line input and
  two tracker writes.
- ``rd_ready_o`` never falls. ``wr_ready_o`` is low while the addressed port's ``WBB_DEPTH``
  entries are all in use (awaiting B, retrying, pinned, held by the write timeout, or lost and
  kept while the lost-line record is full), and in the cycle the full-line offer
  wins the intake; ``swb_ready_o`` / ``wb_ready_o`` also while the pre-arbiter names the
  other full-line input.
- A write waiting for a full buffer of one memory port does not hold the writes of the other
  ports. The tracker has one write register and the unit one write intake, so the tracker
  selects an entry's write only while the port of its line (``ehn_memif_fold`` of the entry's
  line, in ``ehn_top``) has ``wr_room_o`` set: at least three free entries, from the buffer's
  registered state of the cycle before, one flag register later. A write to a full port waits
  as a request in its tracker entry, and writes to the other ports pass it. The three entries
  cover the write being selected and the two in the tracker's select stage and write register,
  but not, in the worst case, a write taken at the intake in the cycle the flag was computed
  (the flag does not see it yet), nor full-line writes (``swb_*``, ``wb_*``), which take an
  entry whenever one is free. A tracker write selected while its port had room that then finds
  the port full waits in the tracker's write register, holding the other ports' tracker writes,
  until an entry of its port is freed (its B, or the write timeout).
- ``md_ready_i`` low holds that port's stream; when the md queue and the return stages are full,
  RREADY falls. Nothing of one port waits for another port.

Requirements on the memory
--------------------------

- RID and BID echo ARID and AWID. Two beats per read (ARLEN 1) with RLAST on the second.
  Beats of different IDs may be interleaved and bursts of different IDs returned in any order;
  B responses of different IDs in any order; writes of one AWID are done and answered in AW
  order (AXI4).
- Poison written to memory travels on AWUSER[0]. A later read of that line returns it only if
  the memory answers it with SLVERR or DECERR (there is no RUSER); while the line is in the
  write-back buffer the buffer's poison flag is used.
- EXOKAY is treated as OKAY.

Storage
-------

Counts for soc-cluster (N_MEM 2, TRK_DEPTH 128, LINE_W 34, WBB_DEPTH 64), from the RTL's
declarations:

==================================  ============================================================
Structure                           Bits
==================================  ============================================================
Write-back buffer rows, per port    64 x 611 = 39,104 in ``ehn_ram_2p`` (RAM macros)
Buffer CAM and state, per port      64 x (34 line + valid, newest, lost, awaiting B,
                                    retried, finished + 7 AWID count + 4 timeout age + 8 pin
                                    count), flops
Owed late B counts, per port        256 AWIDs x 2 = 512, flops
Lost-line record, per port          16 x (34 line + valid) = 560, + 7 kept count + overflow +
                                    room, flops
Per-ID lost flag, per port          128, flops (the read return)
Intake stage A, per port            34 line + 512 data + 64 byte enables + poison + 2 x 6 index
                                    + 64 one-hot index + 3 control, flops
Intake stage B, per port            34 line + 512 data + 64 byte enables + poison + 6 index +
                                    3 control, flops
Last written row, per port          611, flops (the merge's bypass)
Write and retry queues, per port    2 x 64 x 6, flops
Line queue, per port                2 x (611 row + 6 index) + control, flops
Read queue RAM, per port            128 x 41 = 5,248 in ``ehn_ram_2p`` (RAM macros)
AR queue, per port                  2 x 41 + control, flops
R input skid, per port              2 x 267, flops
Return stages, per port             267 + 3 x 266 md queue, flops
Per-ID read state, per port         128 outstanding, 128 beat, 128 overlay valid,
                                    128 x 6 overlay entry, flops
==================================  ============================================================

Not built yet
-------------

- A read of a line wholly in the buffer answered from the buffer without a memory read (a
  buffer-read queue beside the R input register, as a second source of the ID stage). It was
  built, but with it ``mem_read_interleave`` failed: its memory agents interleaved 16 beats where
  the test asks for at least 20 ("the test did not exercise the behaviour it names"); the test
  passes on the RTL before this revision. That fewer reads reach memory is the reason by
  reasoning, not traced, and the test was not reached on this revision's RTL (below). So it is
  not in this revision.
- ARID bit ``TRK_W`` stays reserved for other requesters; none uses it (an ATOMIC's line is read
  by the tracker like any other read). The timeout of a read is the safety manager's (per
  tracker entry); the write timeout is this unit's.
- Bound checkers for the rd, wr, swb, md and AXI channels (``dv/assertions/``). The ``wb_*``
  channel is checked at its source, the atomic unit (``ehn_at_wb_chk``).
- The tracker's per-port read outputs: until the tracker drives one read path per memory port,
  ``ehn_top`` folds its one read path with ``ehn_memif_fold`` onto the port inputs (so one read
  per cycle reaches the unit over all ports).

Known weaknesses
----------------

- Every read goes to memory, also one whose line is wholly in the write-back buffer: it spends
  memory bandwidth and memory latency on data that is then replaced.
- Lines that share the low eight line-address bits share an AWID, so their writes are ordered
  together by the memory (no error: less reordering freedom for the memory).
- The overlay read competes with the write channel for the buffer RAM's one read port: a port
  that streams writes halves the rate of its overlaid read beats.
- Lost lines beyond the record's 16 are kept as buffer entries until written again; past
  16 + ``WBB_DEPTH - 4`` of them the port's overflow flag poisons every read of the port until
  reset: a state with no way back but a reset of the block, reported only as that line's
  ``MIF_FLT_B_LOST`` (MEM_RESP, of class UNCORR unless HN_FLT_FATAL makes MEM_RESP fatal);
  nothing tells software that the record overflowed.
- A partial write of a line in the lost-line record is poisoned even where the lost write had
  enabled every byte the new write leaves out (the record keeps no data).
- A tracker write selected while its port had room can meet a port filled by full-line writes
  (or, with three entries left, by a tracker write the room flag did not see yet) and then wait
  in the tracker's write register, holding the other ports' tracker writes until
  an entry of its port frees; with HN_TMO_MEM 0 and a memory that never answers, that is for
  good. A write waiting as a request for a port without room has no timer of its own (the
  tracker's request timeout reports the transaction).
- A memory that drops one B response of an AWID but answers the later ones breaks AXI4's
  per-ID order: each later B is then taken as the owed late B of the write before it, and each
  later write of that AWID ends by the timeout (lost, so its line reads poisoned) although
  memory has it. An AWID whose late B responses never come holds every write of it past the
  third ended one in its buffer entry (held, above).
- ``wr_ready_o`` depends on ``wr_line_i`` (the fold selects the port's free flag) and on
  ``swb_valid_i`` and ``wb_valid_i``; ``swb_ready_o`` and ``wb_ready_o`` on both full-line
  inputs' valids and lines and on ``wr_valid_i``.
- A dropped stray R beat whose ID does have a read outstanding on another port is not delivered
  there: the port's own read then waits for its real data.
- A read whose data never returns (a lost burst, or one whose beat was dropped for a wrong RLAST)
  keeps its buffer entry pinned and its ID outstanding; nothing frees them until the memory
  timeout of the safety manager exists.
- The logic depth estimates above are not timed.

Verification
------------

What has been run on this design is listed here; the unit's tests are written by others from
this page. The items below, up to the last, were run on the RTL before the per-port read
inputs, the per-line AWID ordering, lost entries, the write timeout and the per-beat poison
rule; the two after them on the RTL before the owed late-B counts, the lost-line record and the
tracker's write-room mask; the last item lists what was run on the RTL this page describes.

- ``make lint`` (Verilator 5.052 ``-Wall`` and slang on both shipped configurations, Verible
  format check) and ``make elab`` (Yosys 0.69 ``read_slang``, ``hierarchy -check``, ``proc``,
  ``check -assert``, no latch cells) pass with this unit. The waivers are in the source, each
  with its reason (constants of the shared include not used by a module; output pins left open
  on purpose; a row field that is not needed by a reader).
- Top-level tests in edge-pair (``dv/run.py --config edge-pair``) against the project's memory
  agent, which returns whole bursts in AR order and B in order. On the final RTL every test of
  the suite ran (in two invocations) and passed but ``share_mesi`` (seed 2111);
  ``ar_latency_idle`` 5 cycles (target at most 6), ``fwd_gets_latency_idle`` 7 (at most 8).
  The whole suite also ran on the RTL before the two-stage intake: all passed but
  ``share_mesif`` (seed 2113). Each failure's first error is the release-consistency client
  agent's own check "store ... found state I after its request" on port 1. Read from the
  agent's code, not traced: another thread's ``acquire`` (or a drop of a clean line) may
  self-invalidate the clean line between the GetV's completion and the store, as the line is
  no longer marked busy there; later load errors follow from the dropped store. Which share
  test meets it depends on the thread timing, which the read path's length changes. Neither
  test is a known failure with the earlier memory interface; that RTL was not re-run here.
- A smoke run on ``ehn_memif`` alone (cocotb and Verilator, not committed; random initial state
  with ``--x-assign unique --x-initial unique`` and ``+verilator+rand+reset+2``). Traffic:
  random reads, partial and full tracker writes and ``swb`` lines over twelve lines on every
  port, never a write of a line while a read of it is outstanding (the tracker's
  serialization); random AR, AW, W and md backpressure. The memory model interleaves R beats of
  different IDs beat by beat and returns bursts in any order, returns B responses in any order
  with a random latency of 3 to 80 cycles, answers 3% of read bursts with SLVERR, 5% of first
  write attempts and 30% of retries with SLVERR (the write not applied), and injects stray R
  beats and B responses (IDs with nothing outstanding). Checked: ``rd_ready_o`` always high;
  the port of every AR, AW and md beat against the fold of this page (computed in the bench);
  every md beat's position, ``md_last`` and data against a byte image updated at write
  acceptance (exact data for every beat without poison; a poisoned beat only on an error
  burst); ``wr_done`` per tracker write; never both intake readies; WLAST; one
  ``MIF_FLT_R_RESP`` per error beat, one ``*_STRAY`` per injected stray, one
  ``MIF_FLT_B_RETRY`` per first-attempt error and one ``MIF_FLT_B_LOST`` per retry error;
  every buffer entry free at the end; every memory line equal to the image at the end except the
  lines of an abandoned write. Reads that hit the buffer (overlay): about a third with
  WBB_DEPTH 4, 60 to 70% with WBB_DEPTH 8, nearly all with WBB_DEPTH 64.
  On the final RTL: N_MEM 2, TRK_DEPTH 16, WBB_DEPTH 8, seeds 1, 2, 5 and 6 (6,000 cycles of
  traffic, about 1,800 reads each), passed. On the RTL before the two-stage intake (same
  checks): N_MEM 1, TRK_DEPTH 16, WBB_DEPTH 4 (seeds 21 and 22, 10,000 cycles, about 2,950 reads
  each); N_MEM 4, TRK_DEPTH 32, WBB_DEPTH 8 (seed 31); N_MEM 2, TRK_DEPTH 128, WBB_DEPTH 64 (seed
  11, 20,000 cycles, about 6,000 reads) passed; earlier still, N_MEM 2 / 128 / 64 seed 12 and
  N_MEM 4 / 32 / 8 seed 32.
- The FIFOs whose room the unit reserves ahead (the AR queue, the line queue, the md queue)
  and the write and retry queues carry the common cells' bound checkers (no write into a full
  queue, valid held until ready); they were on in the top-level runs below.
- Five deliberate faults applied to copies of the RTL (not committed; N_MEM 2, TRK_DEPTH 16,
  WBB_DEPTH 8, seeds 1 and 2) each made the smoke run fail: no overlay bytes, a beat count that
  never reaches beat 1, no same-line blocking, no retry (error finishes the write), and the
  merge of a same-line write without the bypass of the row written in the same cycle (caught on
  seed 2 only; the first four on the RTL before the read queue moved into RAM, the bypass fault
  on that RTL and again on the final two-stage intake).
- The atomic result intake (``wb_*``) and its pre-arbiter with ``swb_*``: lint and elaboration
  of both configurations; in edge-pair with the atomic unit wired, ``atomic_alu`` and
  ``atomic_throughput`` (every result line written through ``wb_*``, the model checking each
  memory write) and ``read_miss``, ``random_mix``, ``share_mesi`` passed. No test makes
  ``wb_*`` and ``swb_*`` wait in the same cycle on purpose, so the pre-arbiter's alternation is
  not shown by a test.
- Not run: soc-cluster at the top level; a memory agent that interleaves or reorders at the top
  level; synthesis, area and timing of the unit (the logic depths above are estimates).
- On the RTL before the owed late-B counts and the lost-line record: ``make lint`` and ``make
  elab`` (both configurations);
  Verilator ``-Wall`` lint of ``ehn_memif`` alone at N_MEM 1, 2 and 4. A smoke run of
  ``ehn_memif`` alone in Icarus (not committed; N_MEM 1, TRK_DEPTH 16, WBB_DEPTH 8, six lines,
  20,000 cycles, seeds 1 to 3, each also with HN_TMO_MEM 200 and one B in 50 dropped): random
  partial and full tracker writes and ``swb`` lines, reads never of a line with a write in the
  same cycle or a read outstanding, random AW, W, AR and md backpressure, B in AW order with 1
  in 12 SLVERR (the write not applied), R in AR order with 1 in 30 bursts SLVERR. Checked:
  every md beat's order, ``md_last`` and data against a byte image updated at write acceptance
  (exact for every unpoisoned beat; poison only on an error burst or a line reported lost);
  AWID equal to the line's low eight bits; WLAST; never both intake readies; no stray B; every
  read answered and every entry free at the end but lost ones. About 2,000 reads, 150 to 190
  recovered errors and 1 to 3 lost writes a run; with the timeout 42 to 53 timed-out writes and
  22 to 28 lost-write events: no error. A deliberate fault on a copy (a lost entry freed at once)
  made it fail (30 and 4 errors on two seeds). The B order of the bench is AW order over all
  IDs, so it does not exercise out-of-order B responses across IDs; the top-level
  ``mem_b_reorder`` does.
- The whole edge-pair suite with the unit benches (``dv/run.py --config edge-pair --unit
  --jobs 3``) was started on that RTL on a heavily loaded machine and had not finished when
  this page was written: the 60 unit-bench cases and 46 of the 103 top-level tests had run,
  43 passed and 3 failed with the failures the project's known issues name
  (``atomic_dir_o_sharer`` skipped, ``fault_iso_auto``, ``ingress_client_reset`` at 0.818).
  The memory interface's own tests (``mem_*``, ``fault_mem_*``, ``read_miss*``,
  ``write_back*``, ``read_after_write_back``) were not reached; they ran on the RTL with
  whole-line hits (all passed but ``mem_read_interleave``, see `Not built yet`_).
- On the RTL this page describes: ``make lint-edge-pair``, ``make lint-format`` and ``make
  elab-edge-pair`` pass (soc-cluster's lint and elaboration were not run). Top-level tests on a copy
  of the tree, at their fixed seeds: in edge-pair ``write_back``, ``write_back_throughput``,
  ``read_after_write_back``, ``wbb_read_before_b``, ``mem_bresp_lost_poison``, ``mem_b_reorder``,
  ``mem_latency_spread``, ``mem_read_error``, ``mem_read_interleave``, ``mem_read_reorder``,
  ``fault_mem_bresp``, ``fault_mem_tmo``, ``safety_mem_tmo_race``, ``inj_tmo_mem``,
  ``inj_mem_resp``, ``hot_line_write_throughput``, ``atomic_alu``, ``iob_full_line``, ``read_miss``
  and ``random_mix`` passed, with the same metrics as on the RTL before (where all twenty passed
  too). In quad-small (4 MESI ports, 2 memory ports, 32 entries; a parameter point, not a shipped
  configuration) the same list passed but two: ``write_back_throughput`` stops in its own set-up
  before any traffic ("footprint larger than the snoop filter without back-invalidation", the test's
  line choice for a 64 x 4 filter), and ``fault_mem_tmo`` fails at its fourth port (port 3's memory
  timeout not seen within its bound; the log still names port 2). Neither was run in quad-small on
  the RTL before, so whether they failed there is not known. Three scenarios written for these
  changes and not committed: a B that comes after its write's timeout while a younger write of its
  AWID (and, in a second round, of its line) waits for its own B, followed by a read of the younger
  write's line (new data, unpoisoned; on the RTL before, memory's older copy, unpoisoned); 64 lines
  of memory port 0 lost (SLVERR to each write and retry), then writes of another line of port 0 and
  of port 1 (each done in 54 cycles) and reads (lost lines poisoned, new lines and a rewritten lost
  line clean); and memory port 0's B responses held 4,000 cycles while 72 lines are written to it
  (63 reach AW, the rest wait in their tracker entries), then a write to memory port 1 (done in 54
  cycles, before any B of port 0). All three passed in edge-pair and in quad-small (the third needs
  two memory ports and ran in quad-small only); on the RTL before, in edge-pair, the first failed as
  the fault report describes and the second stopped at the testbench's cycle watchdog (the write
  after the lost lines never completed); the third was not run on the RTL before. The tracker's unit
  bench (30 cases at its two parameter sets, random initial state) passed with the tracker's write
  mask (its bench drives the mask's input to zero). Not run on this RTL: soc-cluster; the unit smoke
  run of ``ehn_memif`` alone; the rest of the suites.
