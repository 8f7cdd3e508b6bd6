Direct transfer
===============

Direct transfer (``rtl/dtx``) sends memory read data and data forwarded by an owning client
straight to the requester's home-to-client DAT link, beat by beat, without staging the line;
it drops the data of speculative reads that the protocol engine did not use, and hands dirty
forwarded lines that must reach memory to the memory interface (``swb_*``). Interfaces are
fixed in ``doc/architecture.rst`` (sections "Interfaces between units" and "Snoop path
interfaces"); the DAT links in ``doc/coherent_port.rst``.

=====================  ===================================================================
Module                 Function
=====================  ===================================================================
``ehn_dtx``            Routing-table write from the action, N_MEM memory streams and N_CCP
                       forwarded-data streams, done events, one DAT stage per port.
``ehn_dtx_tbl``        Routing table: per tracker entry a memory record, a forward record,
                       shared destination fields and the line address.
``ehn_dtx_strm``       One stream: decided-beat intake, two-entry stream register
                       (``ehn_skid``), parity, offer to the destination port.
``ehn_dtx_swb``        Write-back of dirty forwarded lines: beat-0 registers, arbiter,
                       reservation and ``swb_*`` output register.
``ehn_dtx_port``       One DAT link: round-robin arbiter over N_MEM + N_CCP streams with a
                       per-line lock, registered output stage.
``ehn_dtx_fields.vh``  Field layouts shared by ``ehn_dtx`` and ``ehn_dtx_strm``.
=====================  ===================================================================

Signal prefixes: ``dtx_`` (``ehn_dtx``), ``ent_`` (table entry), ``st_`` (stream), ``wb_``
(write-back), ``prt_`` (port stage); ``_q`` / ``_d`` a register and its next value.

Configuration
-------------

=============  ===============================================================================
Parameter      Meaning
=============  ===============================================================================
``N_CCP``      coherent ports, 1 to 16: one DAT link, output stage and forwarded-data stream
               each
``N_MEM``      memory read-data streams, 1, 2 or 4
``TRK_DEPTH``  tracker entries, power of 2 from 8 to 128: routing-table entries; the hid sent
               is the entry index, zero-extended to ``CCP_HID_W``
``PA_W``       physical address width, 32 to 52: ``act_line`` and ``swb_line`` are
               ``LINE_W = PA_W - 6`` bits
=============  ===============================================================================

All are checked at elaboration. No run-time configuration. The ``u_dtx`` instance in
``ehn_top`` does not pass ``PA_W`` yet, so the default (40, the value of both shipped
configurations) applies; another ``PA_W`` needs ``.PA_W(PA_W)`` on that instance.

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
``md_*``                   in/out  memory read data, one valid/ready stream per memory port:
                                   entry, beat, 256 data bits, poison
``sd_*``                   in/out  forwarded data, one valid/ready stream per coherent port n
                                   (the answering port): opcode (DATC_SNP_CLEAN or
                                   DATC_SNP_DIRTY), hid (entry in the low ``TRK_W`` bits),
                                   beat, 256 data bits, poison; beats of one answer contiguous,
                                   beat 0 first
``swb_*``                  out/in  memory write-back, valid/ready, registered: entry, line, 512
                                   data bits (beat 0 in bits 255:0), poison
``fwd_done_valid_o``,      out     per answering port n, a registered pulse when port n's
``fwd_done_trk_o``                 answer has been delivered and, where needed, taken on
                                   ``swb_*``
``rd_done_valid_o``,       out     per memory stream, a registered pulse when a read's last
``rd_done_trk_o``                  beat has left the stream register (routed or dropped)
``ccp_hdat_*``             out/in  home-to-client DAT link of every port, registered
=========================  ======  =============================================================

Routing table
-------------

One entry per tracker entry (``ehn_dtx_tbl``), with two records that the same action writes:

==================  ===========================================================================
Record              Written by an action with ...
==================  ===========================================================================
memory record       ``act_spec_rd`` or ``act_mem_rd`` (memory data is coming). ROUTE when
                    ``act_data_src`` is DSRC_MEM, ``act_rsp`` is RSPK_DATA and the requester is
                    a coherent port (``SRC_IO_B`` clear, ``act_src[3:0]`` < N_CCP); DROP
                    otherwise (owner data, no data, an error, uncorrectable or full-set
                    outcome: the speculative read's data is consumed and discarded).
forward record      ``act_fwd`` not SNPK_NONE. Pending, with two flags: *route* when
                    ``act_data_src`` is DSRC_OWNER, ``act_rsp`` is RSPK_DATA and the requester
                    is a coherent port; *write back if dirty* when ``act_snp_wb`` is set or no
                    DATA goes to the requester (``act_data_src`` not DSRC_OWNER or ``act_rsp``
                    not RSPK_DATA).
destination fields  either record: requester port, txnid, grant, ack count (shared: an entry
                    has one action per allocation)
line                a forward record with *write back if dirty*: ``act_line``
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
=====================  =======================  =========================  ===================

The write-back rule: a SNP_DIRTY answer is written to memory when the record's *write back if
dirty* flag is set; the flag of the answer's last beat decides (the client sends one opcode
for both beats). For PV3 this writes the owner's dirty line before the PutV's bytes (the
tracker issues the PutV's write only after the snoop unit's done, which waits for
``fwd_done``).

Bit cost per entry: memory record 2 reset flops (decided, route); forward record 3 reset flops
(pending, route, write back if dirty); destination fields 18 flops (port 4, txnid 6, grant 3,
ack count 5) with a write enable; line ``LINE_W`` flops (34), written only with the forward
record when the flag is set. soc-cluster (128 entries): 640 reset flops and 6,656 data flops,
7,296 in all; edge-pair (16 entries): 912. A record returns to empty one cycle after its done
pulse (the clear ports take the registered ``rd_done`` / ``fwd_done``); a write and a clear of
one record in the same cycle leave it written. A write is visible to lookups from the next
cycle.

Lookup ports, each a TRK_DEPTH:1 select of flops (7 mux levels for 128 entries): one per
memory stream (decided, route, 18 destination bits), one per forwarded-data stream (pending,
route, write back if dirty, 18 destination bits) and one line port for the write-back.

The tracker guarantees that an entry has at most one memory read and one forward outstanding
and is reallocated (and so written again) only after its ``rd_done`` and its snoop unit's
done. A write to an entry whose data is still arriving would reroute that data; it is not
detected here.

Streams
-------

Every stream (``ehn_dtx_strm``) has the same structure. A beat at the input looks its entry's
record up; when the record is decided (memory) or pending (forward), the beat is written with
its decision, one-hot destination port, destination fields and data parity into a two-entry
stream register (``ehn_skid``). ``md_ready_o`` / ``sd_ready_o`` = the skid's registered
"room" flag AND the record flag of the entry at the head of the input stream: the readiness
depends on the stream's head (its entry index, through the table select) and on registered
state only, never on a DAT link's ready or on ``swb_ready_i``. The ingress's snoop-data stage
forwards this readiness to ``ccp_cdat_ready_o`` combinationally (``doc/units/ingress.rst``); the
path there is the 7-level table select and an AND.

At the head, a beat whose record routes it requests its destination port's arbiter until a
port takes it; a beat that is not routed needs no port. The head leaves when its DAT side is
done and the write-back side does not hold it:

- beat 0 of a line to be written leaves as soon as its DAT side is done; its data and poison
  are kept in the stream's beat-0 register (``ehn_dtx_swb``);
- beat 1 of a line to be written requests the write-back path only once its DAT side is done
  (a registered flag): DATA first, then memory; it leaves when the path loads it;
- beat 1 of any other line waits while a line of the same stream is in the write-back path,
  so that a stream never finishes two lines in one cycle (one ``fwd_done`` pulse per port per
  cycle).

Done events: a memory read is done when its last beat leaves the stream register; a forward is
done when its last beat leaves (no write-back) or at the ``swb`` handshake of its line
(write-back). Both are registered into ``rd_done`` / ``fwd_done``. "Delivered" means the last
beat was loaded into the requester's DAT output register; the link handshake may come later.

Write-back path
---------------

``ehn_dtx_swb``: a round-robin arbiter (``ehn_rr_arb``, N_CCP requesters) over the streams whose
beat 1 requests the path, from registered conditions only. The winner's stream and entry are
registered (reservation); in the next cycle in which the output register is free, the line
(beat 1 from the stream head, beat 0 from the stream's beat-0 register), the OR of both beats'
poison and the line address (table line port, selected by the registered entry) are loaded
into the ``swb_*`` output register, and beat 1 leaves its stream. ``fwd_done`` for the line's
port pulses the cycle after the ``swb`` handshake. Throughput: one line per cycle while
``swb_ready_i`` is high.

Arbitration of a DAT link
-------------------------

Per destination port (``ehn_dtx_port``), an ``ehn_rr_arb`` over N_MEM + N_CCP requesters: the
memory streams first (0 .. N_MEM-1), then the forwarded-data streams (N_MEM .. N_MEM+N_CCP-1).
Its two parallel-prefix selects give about ``clog2(N_MEM+N_CCP)+3`` levels from the requests to
the grant. When a line's first beat is taken, the port locks to that stream until the line's
last beat is taken, so the beats of a line are contiguous on the link; the arbiter's priority
moves past a stream after its last beat (fairness per line). One beat per cycle per link; all
links run in parallel. The granted beat is selected by a one-hot AND-OR and loaded into the
port's output register; the next beat is loaded in the cycle the current one is taken.

Parity is even and generated here: ``dpar[i]`` = XOR of ``data[64i+63:64i]``, computed at the
stream input; ``cpar`` = XOR of {opcode (DATH_DATA), txnid, hid, grant, ack_cnt, beat, poison,
err (0)}, computed from the stream register. The poison of a forwarded beat is the ingress's
(the client's poison ORed with its parity check).

Pipelining and Latency
----------------------

With free links and ready streams:

====================================================  ===========================================
Event                                                 Result
====================================================  ===========================================
md beat handshake in cycle c                          stream head in c+1; DAT valid in c+2;
                                                      ``rd_done`` in c+2 after the last beat
sd beat handshake in cycle c                          stream head in c+1; DAT valid in c+2
SNP_CLEAN/DIRTY beat 0 taken on the client-to-home    ``sd_valid`` in t+1 (the ingress registers
DAT link in cycle t                                   snoop data once); DATA beat 0 valid at the
                                                      requester in **t+3**, beat 1 in t+4 when
                                                      the client sent it in t+1
forward without write-back, answer beats in t, t+1    ``fwd_done`` in t+4
forward with DATA and write-back                      beat 1 on DAT in t+4; reservation in t+5;
                                                      ``swb_valid`` in t+6; ``fwd_done`` in t+7
                                                      after a handshake in t+6
forward with write-back and no DATA (PV3)             ``swb_valid`` in t+5; ``fwd_done`` in t+6
====================================================  ===========================================

The R beat to md handshake count is the memory interface's (see its page) and adds to the
memory row. Throughput: one beat per cycle per stream and per link; one write-back line per
cycle.

Depth, as measured: see Verification (20 generic cells on the take path in soc-cluster).

Ordering and Stalls
-------------------

- Undecided data waits: ``md_ready_o[m]`` is low while the entry at the head of stream ``m``
  has no memory record (its action has not arrived yet) or the stream register is full;
  ``sd_ready_o[n]`` likewise for the forward record. The sender holds the beat.
- A DROP beat, and a forwarded beat that is neither routed nor written back, leave the stream
  register without waiting for a port.
- A stream register whose head waits for a busy port or for the write-back path holds its
  stream (head of line); other streams and other ports go on.
- Beats of a line stay contiguous on a link (per-line lock); the memory interface and the
  ingress deliver a line's beats in order, beat 0 first.
- Forwarded data reaches memory only after the line's DATA has been loaded into the
  requester's link: ``fwd_done`` (and so the end of the transaction) follows both.

Not built yet
-------------

- Atomic results: one more requester of the arbiters, fed by the atomic unit; until it exists
  memory or owner data for an ATOMIC goes to the requester as DATA (GRANT_NONE).
- Data for requesters with ``SRC_IO_B`` set (the I/O bridge's read-data input): recorded as
  DROP / not routed.
- Bound checkers for the md, sd and swb streams, the DAT links, the done events and the
  one-hot grants (``dv/assertions/``, not part of this unit).

Known weaknesses
----------------

- A forwarded beat whose hid names an entry with no pending forward record waits for ever:
  its stream (and, through the ingress, that port's client-to-home DAT link for snoop data)
  stalls; no fault event is raised here. hid bits above ``TRK_W`` are ignored.
- A forward answered with SNP_ACK instead of data leaves its forward record pending until the
  entry is written again; the snoop unit reports it.
- AT3 (ATOMIC meeting a dirty owner): the owner's line goes to the requester and no row asks
  for a write-back, so with the directory going to I the dirty line is not written to memory
  until the atomic unit exists.
- Beat 1 of a line to be written waits one cycle after its DAT take before it requests the
  write-back path; a stream holds its next last beat while its previous line is in that path.
- The readiness of a stream depends on its head's entry (a TRK_DEPTH:1 select), and each of
  the N_MEM + N_CCP lookup ports is such a select of about 21 bits: most of the unit's logic in
  soc-cluster.
- The logic depth below is not a timing result.

Verification
------------

Run on this unit so far (no unit testbench exists yet; tests are written by others from the
specification):

- Verilator 5.052 ``--lint-only -Wall`` and slang, soc-cluster and edge-pair parameters (and
  N_CCP 16, N_MEM 4, TRK_DEPTH 8, PA_W 52; N_CCP 1, N_MEM 1, PA_W 32 in slang): no warnings.
  Waivers are in the source with their reasons (open write-back outputs of the memory streams,
  hid bits above the entry index, the unused grant index of the write-back arbiter).
- Yosys 0.69 ``read_slang``, ``hierarchy -check``, ``proc``, ``check -assert``, no latch
  cells: passes for both configurations.
- Verible format check with ``lint/verible_format.flags``: passes on the five files and the
  include.
- Depth: Yosys ``synth -flatten -noabc`` then ``abc -g`` with a generic gate set (AND, NAND,
  OR, NOR, XOR, XNOR, ANDNOT, ORNOT, MUX, AOI3, OAI3, AOI4, OAI4) and ``ltp -noff`` on
  soc-cluster (N_CCP 8, N_MEM 2, TRK_DEPTH 128): longest path 20 cells, from a stream
  register's head (route and destination bits) through the request, the port arbiter over 10
  requesters, the take, the stream's leave condition and the skid's load enable; about
  101,000 cells and 18,345 flops. This is at the upper end of the unit's budget of about 20
  levels and has not been timed in the ASAP7 flow. If it misses 500 MHz, the cut is to
  register each port's grant (the stream leaves one cycle after its grant, the port keeping
  the granted beat in its output stage), at the cost of one cycle of latency.
- A random smoke run (Verilator, not committed; N_CCP/N_MEM/TRK_DEPTH 4/2/16, 2/1/16, 16/4/32
  with 3,000 transactions and 8/2/128 with 20,000, five seeds each, built with
  ``--x-assign unique --x-initial unique`` and run with random initial state): memory reads
  routed and dropped, forwards with and without DATA, clean and dirty answers with and without
  ``act_snp_wb``, data arriving before its action, random DAT-link and ``swb_ready``
  backpressure. Checked: every DATA beat's data, txnid, hid, grant, ack count, poison, both
  parities and line contiguity per link; every ``swb`` line's entry, address, data and poison;
  one ``rd_done`` and one ``fwd_done`` (on the answering port) per read and forward, after the
  DATA and the ``swb`` handshake; no beat taken before its action; all passed. The smallest
  measured latency from a beat's handshake to DAT valid was 2 cycles for md and for sd. Three
  deliberate faults applied to copies of the RTL (write-back beats swapped, the per-stream
  last-beat hold removed, readiness without the record check) each made it fail.
