Atomic unit
===========

The atomic unit (``rtl/atomic``) performs far atomics at the home. An ATOMIC request carries an
operation ``aop`` (ADD, AND, OR, XOR, SWAP, CAS, SMIN, SMAX, UMIN, UMAX) and a size ``asize``
(32 or 64 bits); its operand arrives on DAT as two WR_DATA beats (``doc/coherent_port.rst``,
messages). The protocol engine's rows AT1 to AT3 (``doc/protocol.rst``) empty the directory
entry: an owner is sent Fwd-GetM, every other holder (the requester included) Inv, and the
directory goes to I, so the home holds the only copy of the line. The unit then computes on the
freshest line (memory's, or the owner's forwarded data), writes the result line to the memory
interface's write-back buffer, and returns the whole old line to the requester as DATA with
GRANT_NONE and ack count 0; the requester answers COMP_ACK.

Status: the unit is wired into ``ehn_top``: the tracker's capture event (``op_*``) and its
done input (``done_*``, with the tracker's ``at_en_i`` tied to 1), the ingress's second slot
read port and its release input (``op_wd_*``, ``op_rel_*``), direct transfer's line output and
old-line input (``ln_*``, ``rt_*``) and the memory interface's third write intake (``wb_*``).
What was run on it is under `Verification`_.

Where it sits::

   ingress write-data slot --(op_wd_*)--+
   tracker (admission) ----(op_*)-------+--> record store (per entry)
                                                 |
   direct transfer ------(ln_*: line)-------> operand stage -> ALU (2) -> two buffers
   (memory data, AT1 and AT2; owner data, AT3)                            |          |
                                             memory interface <--(wb_*)--+          |
                                             (write-back buffer)   (write-back buf)  |
                                             direct transfer <--(rt_*: old line)----+
                                                                   (return buffer)
                                             (requester's DAT link, DATA GRANT_NONE)
                                             tracker <--(done_*)

====================  ========================================================================
Module                Function
====================  ========================================================================
``ehn_atomic``        Line input, operand stage (old-word select, operand formatting, byte
                      mask), pipeline control, result merge, write-back buffer and return
                      buffer with their outputs, done event.
``ehn_atomic_rec``    Record store: operand capture from the write-data slot, the per-entry
                      record RAM, the hold register of the record read.
``ehn_atomic_alu``    The ALU: input register, add / compare / logic stage, output register,
                      result select.
``ehn_atomic_wsel``   One-hot select of one 64-bit word of a line (combinational); used for
                      the operand, the swap value and the old value.
====================  ========================================================================

Signal prefixes: ``at_`` (``ehn_atomic``), ``rec_`` (record store), ``alu_`` (ALU); ``_q`` /
``_d`` a register and its next value; stage suffixes ``_p1`` (operand stage), ``_p2`` (ALU input
register), ``_p3`` (ALU output register).

Operations
----------

Bytes are little-endian: byte ``k`` of the line is ``data[8k+7:8k]``, beat 0 holds bytes 0-31.
The word is the naturally aligned 4 bytes (ASIZE_32) or 8 bytes (ASIZE_64) that hold ``addr``:
bytes ``addr[5:2]*4`` to ``+3``, or ``addr[5:3]*8`` to ``+7``. The ingress answers an ATOMIC
not aligned to its size RSPH_ERR with CCP_ILLEGAL (``doc/coherent_port.rst``, Error response);
the unit never sees one.

Operand layout on WR_DATA (as the coherent port fixes it): the operand ``B`` is at the word's
byte lanes of beat ``addr[5]``; for CAS that is the compare value, and the swap value ``C`` is at
the same lanes of the other beat. Byte enables of WR_DATA are not used by the unit.

With ``A`` the old word of the line, the result ``R`` written at the word's bytes is:

==========  ==================================================================================
aop         R
==========  ==================================================================================
ADD         ``A + B`` modulo 2^32 or 2^64
AND         ``A & B``
OR          ``A | B``
XOR         ``A ^ B``
SWAP        ``B``
CAS         ``C`` when ``A == B``; otherwise no change (``R = A``)
SMIN        the smaller of ``A`` and ``B`` as two's-complement numbers of the size
SMAX        the larger, signed
UMIN        the smaller, unsigned
UMAX        the larger, unsigned
10 to 15    answered RSPH_ERR at the ingress and never admitted; should one reach the
            unit: no change, the returned line poisoned (below)
==========  ==================================================================================

Every other byte of the line is unchanged. The unit always writes the whole line (all 64
bytes) back, also when the word did not change (a CAS that did not match, or an illegal aop):
after AT3 the line the unit holds may be the owner's dirty copy, which exists nowhere else, and
the unit does not know whether its line is clean (the line input carries no dirty flag).

The requester receives the whole old line (before the operation), both beats, with GRANT_NONE
and ack count 0. It learns whether a CAS matched by comparing the old word with its compare
value.

Poison
~~~~~~

A line beat arriving poisoned (memory error, or a poisoned forward), or an operand slot marked
poisoned (the client's poison or a parity error at the ingress), makes the result unknown. The
unit then computes nothing: the line is written back unchanged with poison set (AWUSER[0] on the
memory port), and the old line is returned with ``poison`` set on both beats. A poisoned result
is never written without the poison flag, and no operation is applied to poisoned data.

An illegal aop (10 to 15) is dropped at the ingress like an illegal opcode: its two WR_DATA
beats are discarded, the requester gets RSPH_ERR and FLT_CCP_ILLEGAL is raised for its port
(``doc/units/ingress.rst``); such an ATOMIC is never admitted, so the tracker never sends its
``op_*``. The unit still handles one safely, should a record carry it: it is not the data's
fault, so the line is written back unchanged and without poison, and the old line is returned
poisoned so that the requester does not take it as a completed atomic.

Configuration
-------------

=============  ===============================================================================
Parameter      Meaning
=============  ===============================================================================
``TRK_DEPTH``  tracker entries, power of 2 from 8 to 128: record-store depth; ``TRK_W =
               clog2(TRK_DEPTH)``
``PA_W``       physical address width, 32 to 52; ``LINE_W = PA_W - 6``
=============  ===============================================================================

Both are checked at elaboration. No run-time configuration.

Storage (``ehn_ram_2p`` maps an array of more than 4,096 bits to ASAP7 macros and keeps smaller
ones in flops):

Flops per structure (soc-cluster, TRK_DEPTH 128, PA_W 40; edge-pair differs only in the
entry fields, TRK_W 4 instead of 7, and in the record RAM, which is 16 x 182 = 2,912 bits and so
kept in flops):

============================  ================================================================
Structure                     Bits
============================  ================================================================
record RAM                    128 x 182 = 23,296 in ``ehn_ram_2p`` (RAM macros)
capture register              182 record + 7 entry + 4 port + 1 slot, and 1 valid
record hold register          182
operand stage (P1)            512 line + 1 poison + 7 entry, and 1 valid
side fields (P2, P3)          2 x (512 line + 118 fields), and 2 valid; fields: byte mask 64,
                              asize, two poison flags, txnid 6, port 4, entry 7, line 34
ALU input register            3 x 64 + 10 operation
ALU output register           32 + 1 + 2 x 32 sums, 4 compare bits, 3 x 64 logic and
                              candidates, 4 select flags
write-back buffer (skid)      2 x (512 result line + 1 poison + 7 entry + 34 line), 2 valid
return buffer (skid)          2 x (512 old line + 1 poison + 6 txnid + 4 port + 7 entry), 2
                              valid
done event                    1 + 7 done
============================  ================================================================

The record (182 bits at PA_W 40): line address (LINE_W), word position ``addr[5:2]`` (4),
aop (4), asize (1), requester port (CCP_PORT_W), txnid (CCP_TXN_W), operand ``B`` word (64),
swap ``C`` word (64), operand poison (1). Operand and swap are kept as the 64-bit lanes
``addr[4:3]`` of their beats; the 32-bit half is chosen in the operand stage.

Ports
-----

Clock and reset: ``clk`` (core clock), ``rst_n`` (active-low asynchronous reset).

Operand capture, from the tracker at the ATOMIC's admission (an event, no ready):

=========================  ======  =============================================================
Signal                     Dir     Meaning
=========================  ======  =============================================================
``op_valid_i``             in      capture the operand of the ATOMIC in entry ``op_trk_i``
``op_trk_i``               in      TRK_W: the tracker entry allocated to it
``op_port_i``              in      CCP_PORT_W: requester (ATOMIC comes only from coherent ports)
``op_txnid_i``             in      CCP_TXN_W: requester's transaction ID
``op_addr_i``              in      PA_W: byte address of the request
``op_aop_i``               in      CCP_AOP_W: operation
``op_asize_i``             in      CCP_ASIZE_W: operand size
``op_slot_i``              in      CCP_WD_SLOT_W: the port's write-data slot with the operand
=========================  ======  =============================================================

Write-data slot read and release, to the ingress (as the memory interface's ``wd_rd_*`` and
``wd_rel_*``):

=========================  ======  =============================================================
Signal                     Dir     Meaning
=========================  ======  =============================================================
``op_wd_port_o``           out     equal to ``op_port_i`` (combinational)
``op_wd_slot_o``           out     equal to ``op_slot_i`` (combinational)
``op_wd_data_i``           in      512: the slot's line, in the same cycle
``op_wd_poison_i``         in      1: the slot's poison flag
``op_rel_valid_o``         out     registered pulse one cycle after ``op_valid_i``: release the
                                   slot; the operand is in the record
``op_rel_port_o``          out     CCP_PORT_W: the slot's port
``op_rel_slot_o``          out     CCP_WD_SLOT_W: the slot
=========================  ======  =============================================================

Line input, from direct transfer (valid/ready, one whole line per handshake: the ATOMIC's line
after every holder was invalidated, that is once the entry's snoop collection is finished,
every Inv-Ack counted, so the old line and the write-back follow every invalidation; memory
data for AT1 and AT2, the owner's SNP_CLEAN or SNP_DIRTY answer for AT3):

=========================  ======  =============================================================
Signal                     Dir     Meaning
=========================  ======  =============================================================
``ln_valid_i``             in      a line
``ln_ready_o``             out     the unit takes it (the pipeline advances)
``ln_trk_i``               in      TRK_W: the entry (the ARID, or the snoop's hid)
``ln_data_i``              in      512, beat 0 in bits 255:0
``ln_poison_i``            in      1: the OR of both beats' poison
=========================  ======  =============================================================

Write-back, to the memory interface (valid/ready; the form of direct transfer's ``swb_*``, all 64
bytes written):

=========================  ======  =============================================================
Signal                     Dir     Meaning
=========================  ======  =============================================================
``wb_valid_o``             out     the result line
``wb_ready_i``             in      the memory interface takes it
``wb_trk_o``               out     TRK_W: the entry
``wb_line_o``              out     LINE_W: line address
``wb_data_o``              out     512, beat 0 in bits 255:0
``wb_poison_o``            out     1: write the line poisoned
=========================  ======  =============================================================

Old-line return, to direct transfer (valid/ready; direct transfer sends it on the requester's
DAT link as DATA with GRANT_NONE and ack count 0, computing the parities):

=========================  ======  =============================================================
Signal                     Dir     Meaning
=========================  ======  =============================================================
``rt_valid_o``             out     the old line
``rt_ready_i``             in      the requester's destination slot takes it
``rt_trk_o``               out     TRK_W: the entry (the DATA's hid)
``rt_port_o``              out     CCP_PORT_W: requester port
``rt_txnid_o``             out     CCP_TXN_W: requester's txnid
``rt_data_o``              out     512, beat 0 in bits 255:0
``rt_poison_o``            out     1: set ``poison`` on both beats
=========================  ======  =============================================================

Done, to the tracker:

=========================  ======  =============================================================
Signal                     Dir     Meaning
=========================  ======  =============================================================
``done_valid_o``           out     registered pulse one cycle after the ``wb`` handshake: the
                                   result is in the write-back buffer and visible to later reads
``done_trk_o``             out     TRK_W: the entry
=========================  ======  =============================================================

Output timing: ``op_rel_*``, ``done_*``, ``wb_*`` and ``rt_*`` come from registers (the
result word is merged into the old line at P3, before the write-back buffer). ``ln_ready_o``
is a gate of three registers.
``op_wd_port_o`` / ``op_wd_slot_o`` are ``op_port_i`` / ``op_slot_i``.

What the other units do for it (``doc/units/tracker.rst``, ``doc/units/direct_transfer.rst``,
``doc/units/ingress.rst``, ``doc/units/memory_interface.rst`` state it exactly):

- Tracker: ``op_*`` with the entry, requester, address, aop, asize and write-data slot, a
  registered pulse one cycle after the cycle in which the ATOMIC's first lookup is taken, so the
  record is written before any action of that lookup. The entry is done when both the
  requester's COMP_ACK and ``done_*`` have arrived (and, as for every request, its read's
  ``rd_done`` or forward's done); only then is the line released to a waiting request.
- Ingress (built): a second write-data slot read port (``op_wd_port_i``, ``op_wd_slot_i`` in;
  ``op_wd_data_o``, ``op_wd_poison_o`` out, combinational) and a slot release input
  (``op_rel_*``) beside those of the memory interface and the tracker. The tracker releases no
  ATOMIC's slot: the unit has done so one cycle after the capture.
- Direct transfer: a record whose response is DATA with grant GRANT_NONE (an ATOMIC) routes its
  line to ``ln_*`` instead of the requester's slot: one more destination, handing over a whole
  line per handshake from a register (AT3's owner line, clean or dirty, is not written back by
  direct transfer: the unit writes it). ``rd_done`` / ``fwd_done`` pulse when the line enters
  that register. ``rt_*`` is one more line source for the requester's DAT link (DATA, grant
  GRANT_NONE, ack count 0, hid ``rt_trk_o``). Direct transfer uses the atomic destination once
  it has seen ``ln_ready_o`` high after reset (the unit's ready is high whenever its pipeline
  is empty).
- Memory interface (built): ``wb_*`` is a third write intake beside ``wr_*`` and ``swb_*``
  (``doc/units/memory_interface.rst``, Intake): it and ``swb_*`` share the intake's full-line
  input through a round-robin pre-arbiter; all bytes enabled, the write visible to reads from
  the cycle after the handshake, as a tracker write.

Pipelining and Latency
----------------------

Operand capture. In the cycle of ``op_valid_i`` (t) the ingress returns the slot's line; the
unit selects the operand word (beat ``addr[5]``, 64-bit lane ``addr[4:3]``) and the swap word
(the other beat, same lane) with one-hot AND-OR selects (one-hot from ``op_addr_i``) and
registers them with the record fields (capture register). In t+1 the record is written into
the record RAM at ``op_trk`` and ``op_rel`` pulses. A capture takes one cycle; one capture per
cycle.

Line path, cycle t the ``ln_*`` handshake:

=========  ===================================================================================
Cycle      Stage
=========  ===================================================================================
t          ``ln_*`` handshake; the record RAM reads ``ln_trk_i``
t+1        operand stage (P1): line register; record from the RAM output (or from the hold
           register, when P1 waited). The old word is selected from the line (one-hot AND-OR of
           the eight 64-bit lanes by ``addr[5:3]``, then the 32-bit half by ``addr[2]``);
           ``A`` and ``B`` are sign-extended (SMIN, SMAX) or zero-extended (others) to 64 bits
           for ASIZE_32; the aop is decoded one-hot; the 64-bit byte mask of the word is
           formed by constant compares; poison is the line's OR the operand's
t+2        ALU input register (P2): the add and the compare in 32-bit halves side by side: low
           sum and carry, high sum with carry-in 0 and with carry-in 1, high compare (signed
           operations: bit 63 inverted) and low unsigned compare, both halves' equality; AND /
           OR / XOR / SWAP; the two candidates of the compare-selected operations (CAS: ``C``
           or ``A``; min / max: the value taken when ``A < B`` and the other one)
t+3        ALU output register (P3): halves joined (carry select; ``lt = lt_hi | eq_hi &
           lt_lo``; ``eq = eq_hi & eq_lo``), result select (2:1 by the compare or the
           equality, then a one-hot AND-OR of three groups: sum, logic, compare-selected), the
           write flag (clear for a CAS that did not match, an illegal aop or poison), the result
           word replicated to 64 bits for ASIZE_32, merged into the old line at the word's
           bytes (a 2:1 byte select); into both buffers in one cycle
t+4        write-back buffer and return buffer (``ehn_skid``, 2 entries each): ``wb_valid_o``
           and ``rt_valid_o``
t+5        ``done_valid_o`` when ``wb_ready_i`` was high in t+4
=========  ===================================================================================

So **4 cycles** from the line handshake to ``wb_valid`` and ``rt_valid``; with direct transfer's
latency this adds to the ATOMIC's end-to-end time (not measured as a separate figure; the
top-level throughput test prints ``METRIC atomic_throughput``).

Throughput: one line per cycle into the unit and one operation per cycle through it, on
different lines (entries), while both outputs are taken in the cycle they are offered. Up to
five lines are in the unit at once (P1, P2, P3 and two in each buffer). There is no
per-operation state machine: every stage takes a new line each cycle.

Timing. The add and the compare sit alone in their stage between the ALU's input and output
registers, as 32-bit halves: no carry chain there is longer than 33 bits. A 32-bit add stage
takes about 1.1 ns at the ASAP7 slow corner; a 64-bit chain mapped as ripple carry would take
about twice that, more than the 2 ns cycle. The operand
stage is the RAM's output (or the hold register) through a 2:1 select, the 8:1 lane select (4
levels) and the half select and extension (2 levels). The join and result select are about 7 levels
from the ALU's output register, and the byte merge one more 2:1 select, into the buffers. The record
RAM is read by ``ln_trk_i`` (a register in direct transfer): no TRK_DEPTH:1 select of flops sits in
the line path. Not timed in the ASAP7 flow yet.

Ordering and Stalls
-------------------

- Atomics to one line are serialized by the tracker: the next request to the line (atomic or
  not) is looked up only after this one's entry is done (COMP_ACK and ``done``), so it sees the
  result in the write-back buffer. The unit relies on this and does not compare lines.
- Atomics to different lines are pipelined; each output (``wb_*``, ``rt_*``) leaves in the
  order the lines arrived.
- A record is written (t+1 after ``op_valid_i``) before any data of the entry can arrive: the
  tracker sends ``op_*`` one cycle after the entry's first lookup is taken, and the entry's line
  comes from a memory read or a forward that the lookup's action starts, several cycles later
  (``ehn_at_ln_chk`` checks at least two). A record is rewritten only by the entry's next
  ATOMIC.
- ``wb_*`` and ``rt_*`` leave independently, each from its own two-entry buffer: a write-back
  never waits for a return, nor a return for a write-back. The DATA may thus reach the
  requester before the write is in the buffer, or the write long before the DATA; the tracker
  keeps the line until ``done`` and COMP_ACK.
- The pipeline moves as one: P1 to P3 advance in a cycle unless P3 holds a line and either
  buffer's registered "room" flag is low (a line enters both buffers in one cycle). ``ln_ready_o``
  is that advance signal, so nothing combinational runs from ``wb_ready_i`` or ``rt_ready_i`` to
  ``ln_ready_o`` or the stage enables. While P1 waits its record is kept in the hold register; the
  RAM is not read again.
- ``op_*`` is never stalled (an event; the record RAM's write port is the capture's own).
- The unit waits only for the memory interface's intake (``wb_ready``) and for the requester's
  return register in direct transfer (``rt_ready``: one register per coherent port there). A
  requester that stops taking DAT holds one return in its register; a second return to it
  waits at the head of the return buffer, and once that buffer is full (two more) the
  pipeline stops for every requester. So a stopped requester with up to two atomics in flight
  stops no one else; with more, it stops the unit (a weakness, see Known weaknesses).

Not built yet
-------------

- Checkers of the unit's internal one-hot selects (the interface checkers are built, below).
- A unit bench with backpressure on both outputs (the top-level tests do not stall
  ``wb_*`` or ``rt_*`` on purpose).

Known weaknesses
----------------

- The return buffer is shared by every requester: the write-backs leave independently of the
  returns and direct transfer holds one return per coherent port, but a requester that stops
  taking DAT with a second return in flight holds that return at the head of the return
  buffer; two more returns fill it, ``ln_ready_o`` falls, which holds direct transfer's atomic
  line register, so the atomics of every port wait. Found by reasoning; no test stops a
  requester with atomics in flight. Contained only by the coherent port's rule that a client
  stalls DAT for a bounded time (and timeouts and isolation). A legal client has at most
  ``CCP_WD_SLOTS`` ATOMICs outstanding (ordering rule 5), so per-port return storage of
  ``CCP_WD_SLOTS`` lines in direct transfer would remove it (direct transfer's shared line
  store with per-destination lists, not built).
- A CAS that did not match, and an illegal aop, still write the line back (the line input does
  not say whether the line is clean): one memory write that a clean line does not need.
- Poison is per line: a poisoned 8-byte operand poisons the whole written line.
- No hardware check that a line arrives only for an entry with a record: a line for an entry
  without an ATOMIC (a routing error elsewhere) is computed with that entry's last record
  (in simulation ``ehn_at_ln_chk`` fails on it).

Assertions
----------

Bound to every ``ehn_atomic`` by ``dv/assertions/atomic/ehn_atomic_bind.sv``, one property module
per interface, each with the common valid/ready checker (``ehn_hs_chk``: valid held until ready,
payload stable while stalled, valid known out of reset):

- ``ehn_at_op_chk`` (``op_*``, ``op_wd_*``, ``op_rel_*``): in a capture cycle the slot read
  names the capture's port and slot; ``op_rel_valid_o`` pulses exactly one cycle after each
  capture and names its port and slot.
- ``ehn_at_ln_chk`` (``ln_*``): a line handshake names an entry whose record was captured
  (``op_valid_i``) at least two cycles earlier and has had no line since; so one line per
  ATOMIC, never before its record is readable.
- ``ehn_at_wb_chk`` (``wb_*``, ``done_*``): ``done_valid_o`` pulses exactly in the cycle after
  each ``wb`` handshake and names that write's entry.
- ``ehn_at_rt_chk`` (``rt_*``): while the return and the write-back are both offered they name
  the same entry (one output-buffer head).

Verification
------------

The unit's tests are top-level tests written by the verification engineers from this page
(``dv/tests/top/test_atomic_*.py``: every aop x asize x word position against the reference
model's ALU, illegal aop, poison, lines held dirty, shared and by the RC client in each directory
mode, many ports on one line, throughput); there is no unit bench. Run on the wired unit
(edge-pair, ``dv/run.py --config edge-pair --test NAME``, Verilator with every bound checker):

- Passed: ``atomic_alu``, ``atomic_illegal_aop``, ``atomic_throughput`` (``METRIC
  atomic_throughput 0.0329 atomics/cycle target >=0.0319 met``, the test's own edge-pair
  target). The whole edge-pair suite (56 tests) ran on the wired RTL: every other test passed
  or failed only as listed in the README's known issues, apart from the five below.
- With the protocol engine's AT3 mask changed to leave out the forwarded owner (a scratch copy,
  not committed): ``atomic_held_mesi``, ``atomic_held_moesi`` and ``atomic_held_mesif`` passed
  (lines held dirty, clean, shared and by the RC client, AT1 to AT3); ``atomic_hammer`` then
  failed on its first reference-model error "row AT3: snoop FGS to port 0 hid 1 is not one the
  row sends" (not analysed), and later result writes each one CAS increment off.
- Failed: ``atomic_held_mesi``, ``atomic_held_moesi``, ``atomic_held_mesif`` and
  ``atomic_hammer`` stop on the snoop unit's bound checker ``snp_act_fwd_no_inv``: the
  protocol engine's AT3 action sends the owner both Fwd-GetM and Inv (its "Inv others and r"
  mask includes the owner; ``doc/protocol.rst`` excludes the forwarded owner). Not in this
  unit; listed in the known issues until the engine is changed.
- Failed: ``atomic_poison`` with two reference-model errors, "memory write the model does not
  make", on the two lines whose memory read the test answers SLVERR. Read from the test's
  memory agent (not traced): its error range also answers the unit's write-back of that line
  SLVERR, so the memory interface retries the write and the retry is a second write of the
  line. The returned old lines were poisoned and the lines read back unchanged (the test's own
  checks passed).

Run on the unit alone, before it was wired:

- Lint of the unit alone at the soc-cluster (TRK_DEPTH 128, PA_W 40) and edge-pair (16, 40)
  parameters and at 8 / 32 and 64 / 52: no warnings::

     verilator --lint-only -Wall --top-module ehn_atomic -Irtl/include lint/verilator.vlt \
       -f rtl/common/common.f -f rtl/common/common_sim.f -f rtl/atomic/atomic.f \
       -GTRK_DEPTH=128 -GPA_W=40
     slang --quiet --top ehn_atomic -Irtl/include -f rtl/common/common.f \
       -f rtl/common/common_sim.f -f rtl/atomic/atomic.f -GTRK_DEPTH=128 -GPA_W=40

  The waivers are in the source with their reasons (address bits below the word; bit 0 of the
  carry-in add). A TRK_DEPTH of 100 stops slang with the parameter check's message.
- Elaboration of the unit alone at both parameter sets: Yosys 0.69 ``read_slang`` (same
  files and parameters, ``--top ehn_atomic``), ``hierarchy -check``, ``proc``, ``flatten``,
  ``opt_clean``, ``check -assert``, no ``$dlatch`` / ``$adlatch`` / ``$dlatchsr`` cells: passed.
- Verible format check of ``rtl/atomic``, and ``make lint`` (both configurations; the unit is
  not in ``ehn_top``'s file list, so only the format check covers it there): passed.
- Logic depth: Yosys generic synthesis at soc-cluster parameters (``synth -flatten -run
  begin:fine``, ``techmap``, ``abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX``, ``ltp -noff``; the
  record RAM as the simulation model): 10,695 cells; longest path 63 two-input gates, the
  low half's 32-bit carry in ALU stage A, mapped as ripple carry. With the 64-bit add in one
  piece it was 110. Not timed in the ASAP7 flow.
- A development bench (cocotb 2.1 and Verilator on ``ehn_atomic`` alone, not committed; a
  Python model of this page's operation and poison tables, written for the bench; random
  initial state with ``--x-assign unique --x-initial unique`` and ``+verilator+rand+reset+2``):
  per round a random set of entries gets an operand capture each (every aop, 8% of them drawn
  from 0 to 15, both sizes, random addresses, corner operand values 0, all ones, the sign bit
  alone, the largest positive), then their lines in random order with random gaps, with the
  operand copied into the line's word in 30% of them (CAS matches, equal compares) and 5%
  poisoned lines and operands; random ``wb_ready`` and ``rt_ready`` backpressure per round (0,
  30 or 70%). Checked: every ``wb_*`` (entry, line, data, poison) and ``rt_*`` (entry, port,
  txnid, data, poison) in line order against the model; payload held while waiting; one
  ``done`` per write-back in order; ``op_wd_*`` and ``op_rel_*``. A second test takes
  TRK_DEPTH lines back to back with both outputs ready: one line per cycle, each on ``wb_valid``
  4 cycles after its handshake. TRK_DEPTH 16 seeds 1 to 5 (60 rounds, about 500 operations
  each) and TRK_DEPTH 128 seeds 7 and 8 (8 rounds, about 450 to 550 operations): passed.
- Deliberate faults applied to copies of the RTL (not committed), TRK_DEPTH 16, seed 1: no
  sign-bit inversion in the signed compare; swap value from the operand's beat; the high
  half's carry select ignored; the low half's compare ignoring the high half's equality;
  32-bit old value zero-extended for signed operations; the write-back "taken" flag never
  set (double offer); poison not clearing the merge: each made the bench fail. The write
  flag forced to 1 for a CAS that did not match did not: the unit's result for such a CAS is
  the old word, so the fault does not change any output (equivalent by reasoning, not proved
  with eqy).
- Not run: soc-cluster at the top level, ASAP7 synthesis and timing of the unit.
- The bound checkers on a scratch Verilator bench of the unit (not committed): a line for an
  entry without a record stopped on ``ln_has_record``; the bench's legal sequence (a 64-bit
  ADD of 5 to 7) passed every checker, ``ehn_at_op_chk`` included, with the write-back,
  return and done the page describes. Only ``ln_has_record`` was shown to fire; the top-level
  runs above were built before ``ehn_at_op_chk`` existed.
