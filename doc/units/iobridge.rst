I/O coherence bridge
====================

The I/O coherence bridge (``rtl/iob``) makes each of the N_IOP I/O ports an AXI4 slave and turns
its bursts into line requests of the home: a read becomes one GetV per line piece (read-once:
the home does not track the I/O master), a write one PutV per line piece with the write strobes
as byte enables (write-unique: holders are invalidated and a dirty owner's line is forwarded and
merged under the I/O bytes before the write, rows PV1 to PV3 of ``doc/protocol.rst``). Requests
leave toward the ingress's I/O input; line data, completions and errors come back from direct
transfer and the tracker's response output. Read and write data are buffered in the bridge, so
the coherent pipeline never waits for an AXI master, and the bursts of one AXI ID never wait for
another ID's memory latency.

Status: the unit is built (``rtl/iob``) and instantiated in ``ehn_top`` as ``u_iob``: the I/O
ports of ``ehn_top`` are its AXI4 slave ports, its line requests enter the ingress's I/O
input (not counted by the ingress's admission accounting in this revision: see below), the
memory interface reads an I/O
PutV's line through ``wd_rd_*``, direct transfer asks its full-line lookup ``fl_*`` and the
tracker's responses of I/O sources are routed to ``hrsp_*``. Which of the other units'
interfaces are connected is listed under `Connection in ehn_top`_ below; what was run is
listed under "Built so far" at the end.

=======================  ================================================================
Module                   Function
=======================  ================================================================
``ehn_iob``              N_IOP ports, the round-robin merge of their line requests toward
                         the ingress, the decode of responses and line data by port, the
                         write-data read port, fault outputs.
``ehn_iob_port``         One I/O port: the read side and the write side.
``ehn_iob_dec``          One address channel (AR or AW): skid buffer, burst checks, the
                         decoded-burst register. Shared by both sides.
``ehn_iob_split``        Burst-to-line splitting: one line piece per cycle from the decoded
                         burst. Shared by both sides.
``ehn_iob_ord``          Per-ID ordering table of one side: burst entries, same-ID
                         dependency matrix, completion, the response choice.
``ehn_iob_rd``           Read side: read slots, the read-line RAM, GetV requests, line-data
                         intake, COMP_ACK events, the R sender.
``ehn_iob_wr``           Write side: write slots, W assembly, the write-line RAM, PutV
                         requests, COMP and ERR intake, the B sender.
=======================  ================================================================

Signal names carry the block prefix (``dec_``, ``spl_``, ``ord_``, ``rd_``, ``wr_``, ``mrg_``);
``_q`` / ``_d`` mark a register and its next value.

Terms
-----

- *Burst*: one AXI4 transaction (one AR or AW handshake, ARLEN/AWLEN + 1 beats).
- *Line piece*: the largest run of consecutive beats of one burst whose addresses increase
  linearly within one 64-byte line. A piece is one line request (GetV or PutV) and occupies one
  *slot* (a line-sized buffer entry) of its side from its split until its beats have been sent
  on R (read) or its COMP or ERR has arrived (write).
- Beat address: AXI4's (the first beat at AxADDR, later beats aligned to the transfer size,
  WRAP beats wrapping at the wrap boundary). A beat uses the IOP_DATA_W-bit chunk of the line
  that holds its address, ``chunk = addr[5:log2(IOP_DATA_W/8)]``.

Configuration
-------------

==================  ==============  ===========================================================
Parameter           Legal range     Meaning
==================  ==============  ===========================================================
``N_IOP``           1 to 8          I/O ports
``IOP_DATA_W``      64 or 128       AXI data width (soc-cluster 128, edge-pair 64)
``IOP_ID_W``        1 to 8          AXI ID width (4 in both shipped configurations)
``IOP_ADDR_W``      PA_W to 64      AXI address width; ``ehn_top`` passes its own IOP_ADDR_W
                                    (default 48; 48 in both shipped configurations, PA_W 40)
``PA_W``            32 to 52        physical address width
``TRK_DEPTH``       8 to 128, pow2  tracker entries (``TRK_W`` hid bits in COMP_ACK events)
``IOB_RD_SLOTS``    4 to 32, pow2   read slots per port (default 32)
``IOB_WR_SLOTS``    2 to 32, pow2   write slots per port (default 16)
``IOB_RD_BURSTS``   2 to 32, pow2   read bursts outstanding per port (default 32)
``IOB_WR_BURSTS``   2 to 32, pow2   write bursts outstanding per port (default 16)
==================  ==============  ===========================================================

Every module checks its parameters at elaboration (``$error`` in a generate block).

Sizes: a port's bandwidth aim is 0.9 of its beat rate, 0.225 lines per cycle at 128 bits
(0.1125 at 64 bits). A read holds its slot from its split until its last R beat and its row
until then too: about 120 cycles with the 100-cycle memory of the performance targets (AR
handshake to split 3 cycles, GetV through the merge, ingress and tracker to the memory AR
within 6 cycles of its arrival, 100 cycles, the line and its R beats). 0.225 x 120 = 27 slots
and, for bursts of one line each (the common DMA case), 27 rows: IOB_RD_SLOTS and
IOB_RD_BURSTS are 32. A write holds its slot from the start of its W beats until its COMP and
its row from its AW split until its B; a PutV completes without memory latency (COMP follows
the write-back buffer's acceptance), a loop of roughly 40 to 50 cycles, so 16 slots and 16 rows
cover 0.225 lines per cycle with margin. The slot index is the txnid's low five bits, so 32 is
the most of either side. The read-line RAM is IOB_RD_SLOTS x 512 bits and the write-line RAM
IOB_WR_SLOTS x 576 bits (data and byte enables) per port, each behind ``ehn_ram_2p``.
Outstanding line requests of all ports together are bounded by the ingress's admission
accounting (`Connection in ehn_top`_), not by the slots.

Transaction ID of a line request (CCP_TXN_W = 6 bits): bit 5 is 0 for GetV and 1 for PutV,
bits [4:0] are the slot index. The source is ``{1'b1, port}`` (``SRC_IO_B`` set, the port index
in the low bits); the class is CLASS_RC (set by the ingress).

Ports
-----

``ehn_iob`` (vectors over ports, port ``p`` at bits ``[p*W +: W]``):

========================  ====  ==================================================================
Group                     Dir   Meaning
========================  ====  ==================================================================
``iop_aw*``, ``iop_w*``,  in/   AXI4 slave write channels: AWID, AWADDR (IOP_ADDR_W), AWLEN,
``iop_b*``                out   AWSIZE, AWBURST, AWLOCK, AWCACHE, AWPROT, AWQOS, AWVALID/AWREADY;
                                WDATA, WSTRB, WLAST, WVALID/WREADY; BID, BRESP, BVALID/BREADY
``iop_ar*``, ``iop_r*``   in/   AXI4 slave read channels: ARID, ARADDR, ARLEN, ARSIZE, ARBURST,
                          out   ARLOCK, ARCACHE, ARPROT, ARQOS, ARVALID/ARREADY; RID, RDATA,
                                RRESP, RLAST, RVALID/RREADY
``iob_req_*``             out   line request to the ingress, valid/ready, registered: ``src``
                                (SRC_W), ``opcode`` (REQ_GETV or REQ_PUTV), ``txnid`` (6),
                                ``addr`` (PA_W, bits [5:0] zero); ``iob_req_full_o``: a PutV
                                with all 64 byte enables set (not yet taken by the ingress)
``dat_*``                 in    line data for GetV, one stream per port from direct transfer:
                                ``dat_valid_i`` [N_IOP], ``dat_ready_o`` [N_IOP] (constant 1:
                                every line has its slot), ``dat_txnid_i`` (6), ``dat_hid_i``
                                (CCP_HID_W), ``dat_beat_i`` (1), ``dat_data_i`` (256),
                                ``dat_poison_i`` (1), ``dat_err_i`` (1); two beats per line,
                                beat 0 first, the beats of one line contiguous
``cack_*``                out   COMP_ACK events to the tracker: ``cack_valid_o`` [N_IOP],
                                ``cack_trk_o`` [N_IOP*TRK_W] (from the DATA's hid), one
                                registered pulse per GetV line received whole
``hrsp_*``                in    home-to-requester responses for the I/O source from the tracker's
                                response output: ``hrsp_valid_i``, ``hrsp_ready_o`` (constant
                                1), ``hrsp_port_i`` (CCP_PORT_W: the source's low bits),
                                ``hrsp_opcode_i`` (RSPH_COMP or RSPH_ERR), ``hrsp_txnid_i`` (6)
``wd_rd_*``               in/   write-data read port for the memory interface (a PutV of an
                          out   I/O source): ``wd_rd_valid_i``, ``wd_rd_port_i`` (CCP_PORT_W),
                                ``wd_rd_txnid_i`` (6) in cycle t; ``wd_rd_data_o`` (512) and
                                ``wd_rd_be_o`` (64) valid in t+1 (synchronous RAM read)
``fl_*``                  in/   full-line lookup for direct transfer: ``fl_src_i`` (SRC_W),
                          out   ``fl_txnid_i`` (6); ``fl_full_o``, combinational (`Connection
                                in ehn_top`_)
``flt_proto_o``           out   [N_IOP] registered pulse per burst answered with an error for a
                                protocol violation or DECERR, per WLAST disagreement and
                                per stray response (`Errors and faults`_)
``flt_excl_o``            out   [N_IOP] registered pulse per exclusive access (AxLOCK = 1)
========================  ====  ==================================================================

AWCACHE, AWPROT, AWQOS, ARCACHE, ARPROT and ARQOS are accepted and not used: every I/O access is
coherent and the merge is round-robin.

Connection in ehn_top
---------------------

- Ingress: ``iob_req_*`` into the ingress's I/O request input (src, opcode, txnid, addr;
  valid/ready). The ingress gives the request CLASS_RC, arbitration weight 1, and grants it
  only while HN_CTRL.EN is 1 and the tracker has a request entry free. Specified, not in this
  revision: its admission accounting would count the I/O bridge as one requester, with its
  own reservation and a share of the pool under the same rule as a coherent port, GetV in the
  Get class and PutV in the Put class (``doc/units/ingress.rst``, Admission, retry and
  credit); a version built that way took a reservation out of the coherent ports' pool and
  lowered edge-pair's stalled_client ratio to 0.708, and was not merged. The bridge never
  gets RETRY: a request that is not granted waits in the merge register, so the ports'
  request queues and then their splitters stop. The I/O requests of all ports together never
  take a coherent port's reserved entries. ``iob_req_full_o`` is not taken by the ingress
  (the request carries no full-line bit into the tracker); the home learns it through the
  full-line lookup below.
- Direct transfer, full-line lookup: ``fl_src_i`` and ``fl_txnid_i`` are the protocol
  engine's action fields (``act_src``, ``act_txnid``); ``fl_full_o`` (combinational, an AND-OR
  over the ports and that port's write slots) is 1 when the source is an I/O port, the txnid a
  PutV's, that PutV is outstanding and its line has all 64 byte enables set. It is direct
  transfer's ``act_io_full_i``. For row PV3 (the line held EM or O: the owner is sent Fwd-GetM
  and the PutV gets COMP, no DATA) direct transfer then clears the forward record's *write
  back if dirty* flag: the owner's SNP_DIRTY line is dropped like a SNP_CLEAN one instead of
  being written to memory before the PutV's bytes, so the full-line write skips the merge (one
  memory write instead of two, and the PutV's write no longer waits for the owner's line to
  enter the write-back buffer). The owner is still invalidated through the Fwd-GetM and its
  answer still completes the forward; a partial PutV is merged as before.
- Tracker, responses: the tracker's ``rsp_*`` register carries ``rsp_io`` (the entry's
  requester has SRC_IO_B set); ``ehn_top`` gives such a response to ``hrsp_*``
  (``hrsp_port_i`` = ``rsp_port``, the I/O port) and answers the tracker's ``rsp_ready`` with
  1 for it; every other response goes to the coherent RSP output as before. An I/O response
  uses no response credit.
- Memory interface: a write with ``mw_io`` (an I/O PutV) reads its line through ``wd_rd_*``
  (port from ``mw_port``, slot from ``mw_txnid``) in the write handshake cycle; the line and
  byte enables come back one cycle later and enter the write-back buffer's intake stage B
  (``doc/units/memory_interface.rst``). The bridge frees the slot at COMP or ERR; the memory
  interface sends no release for it.
- Direct transfer: the DAT stream per I/O port (``iod_*`` in ``ehn_top``) into ``dat_*``; the
  bridge never stalls it.
- Tracker, completions: ``cack_*`` into the tracker's ``iob_cack_*`` intake beside the coherent
  ports' ``comp_*``.
- Faults: ``flt_proto_o | flt_excl_o`` per port is the safety unit's ``iop_proto_i``
  [N_IOP]; the FLT_IOP_PROTO record names the lowest I/O port with an event as the requester
  {1, port} (``doc/units/safety.rst``).
- Address width: ``ehn_top`` has the parameter IOP_ADDR_W (PA_W to 64, default 48) and its
  I/O address ports are that wide, so an address at or above 2^PA_W reaches the decoder and is
  answered DECERR (`Burst handling`_).

All of the above is connected in this revision.

Burst handling
--------------

Checks, in the decode stage, in this order; the first that applies decides the answer:

=========================================================  =========  ===========  ==========
Condition                                                  Answer     Line reqs    Fault
=========================================================  =========  ===========  ==========
AxBURST = 3 (reserved)                                     SLVERR     none         flt_proto
AxSIZE above log2(IOP_DATA_W / 8)                          SLVERR     none         flt_proto
FIXED with AxLEN > 0 (repeated access to one address is    SLVERR     none         flt_proto
not served; FIXED with AxLEN = 0 is served as INCR)
WRAP with AxLEN not 1, 3, 7 or 15, or AxADDR not aligned   SLVERR     none         flt_proto
to the transfer size
INCR crossing a 4 KiB boundary                             SLVERR     none         flt_proto
AxADDR bits at or above PA_W not zero (outside the         DECERR     none         flt_proto
physical range; IOP_ADDR_W > PA_W)
exclusive access (AxLOCK = 1)                              OKAY, as   as normal    flt_excl
                                                           a normal
                                                           access
otherwise                                                  below      per piece    none
=========================================================  =========  ===========  ==========

EXOKAY is never returned: the bridge has no exclusive monitor, and AXI4 lets a slave without one
answer OKAY, which tells the master that the exclusive access failed. An exclusive write is
performed as a normal write. A burst answered with an error returns AxLEN + 1 R beats with that
response (RDATA zero), or takes all AxLEN + 1 W beats and discards them before its B, in its ID's
order like every other burst; it occupies one slot and sends no line request.

Splitting: a burst becomes line pieces in address order. INCR: a new piece starts at each line
boundary (at most 65 pieces for a 4 KiB burst). WRAP: a new piece starts at each line boundary
and at the wrap point, so a wrap region within one line gives two pieces of that line (one when
the start is the region's start), and a 128- or 256-byte region gives up to five, the start's
line twice. Each piece carries its line address, the offset of its first beat in the line, the
transfer size, its beat count (1 to 64; an error burst's single piece 1 to 256) and whether it
is the burst's last piece.

Narrow transfers and unaligned starts: a beat's bytes are those of its address range within the
chunk (the first beat of an unaligned INCR from AxADDR to the next size boundary). R returns the
whole chunk; the lanes outside the beat's bytes carry other bytes of the same line, which AXI4
allows. W strobes outside the beat's bytes are ignored (masked).

Read flow: each piece is one GetV. The line arrives on ``dat_*`` into the piece's slot (RAM
rows ``{slot, beat}``, 256 bits); a COMP_ACK event follows beat 1 of every DATA line. Its beats
go out on R from the RAM, RRESP OKAY, or SLVERR with zero data when the DATA was poisoned
(``dat_poison_i`` on either beat) or failed (``dat_err_i``), or the request was answered
RSPH_ERR on ``hrsp_*`` (no COMP_ACK follows RSPH_ERR).

Write flow: W beats are assembled into a line register (512 data bits and 64 byte enables,
cleared per piece); with the piece's last beat the line is written into the piece's slot of the
write-line RAM, with its full-line flag (all 64 byte enables set), and its PutV is queued. A
PutV is thus requested only when its data is complete: the tracker never waits for an AXI
master. COMP frees the slot; ERR frees it and makes the
burst's BRESP SLVERR. A burst's B is sent when all its pieces are answered. W beats are framed
by AWLEN (AXI4 has no write interleaving): a WLAST that disagrees pulses ``flt_proto_o`` and
makes that burst's BRESP SLVERR; its data is still written. W beats enter a queue of 8 beats
(``ehn_fifo`` in ``ehn_iob_port``) ahead of the assembly, also before their burst's AW has been
decoded (AXI4 lets W lead AW): a master that sends a burst's AW with its first W beat, or a
little before, would otherwise lose the AW's decode and split (three cycles) on W at every
burst. The assembly takes beats from the queue only for a piece in assembly.

Ordering
--------

- Same ID, one direction: R bursts and B responses leave in request order. Each side's ordering
  table holds a row per outstanding burst; at allocation a row records, as a bit vector, the
  valid rows of the same ID (a register compare of IOB_*_BURSTS IDs). A row may answer when its
  vector, masked with the valid rows, is zero; a leaving row clears its column in every row.
- Different IDs: answered in any order; the R sender and the B sender each choose round-robin
  (``ehn_rr_arb``) among the rows that may answer and whose data or completion is ready, so one
  ID never waits for another ID's memory latency.
- R interleaving: read data of different IDs may interleave at piece boundaries (AXI4 allows
  read data of different IDs to interleave); the beats of one piece are contiguous, and the
  beats of one burst leave in order. A master that cannot take interleaved read data must not keep
  reads with different IDs outstanding together.
- Line requests of one side leave in burst and piece order. Reads and writes of one port are
  not ordered against each other (AXI4 does not order the read and write channels); the
  tracker serializes requests to one line in admission order, so a read issued after a write's
  B observes the write.
- Between ports: the merge toward the ingress is round-robin over the 2 x N_IOP request queues
  (read and write of each port), one request per cycle.

Latency
-------

Figures with no stalls, counted in core cycles, from the RTL's register stages (not yet
measured by a test):

==========================================  =================================================
Event in cycle 0                            Result
==========================================  =================================================
AR handshake                                skid register cycle 1, decoded burst cycle 2,
                                            first piece cycle 3, GetV queued, ``iob_req_valid_o``
                                            cycle 5
W beat that completes a piece (W queue       line written to its slot and PutV queued in cycle
empty, piece in assembly)                   1, ``iob_req_valid_o`` cycle 3
``dat_*`` beat 1 of a GetV line             ``cack_valid_o`` cycle 1; RVALID of its first
                                            beat cycle 5 when its row may answer
``hrsp_*`` COMP of a burst's last piece     BVALID cycle 2 when its row may answer
``wd_rd_valid_i``                           ``wd_rd_data_o`` cycle 1
==========================================  =================================================

Throughput per port: one piece per cycle from the splitter, one R beat and one W beat per
cycle, one B per cycle; the merge sends one request per cycle over all ports.

Stalls
------

- ARREADY / AWREADY are low while the decoded-burst register still holds a burst being split,
  or the side's ordering table is full. The splitter waits for a free slot and for room in the
  side's request queue. A burst larger than the free slots is split as slots free up; later
  bursts of that side wait behind it (in-order splitting; the burst being split is always the
  youngest holding slots, so the pieces ahead of it drain and it cannot deadlock).
- WREADY is low while the W queue is full. The queue stops draining while no piece is in
  assembly (the AW of the next beat's burst not yet split, or no write slot free), and at a
  piece's last beat while the port's PutV queue is full.
- RVALID waits for the answering row's piece data; BVALID for all of a burst's answers. A master
  that holds RREADY or BREADY low stops only its own port: its slots and rows stay occupied, and
  no other port, no tracker entry and no direct-transfer stream waits for it (GetV completes when
  the line is in the slot, PutV when the data is in the write-back buffer).
- ``dat_ready_o`` and ``hrsp_ready_o`` are constant 1 and the write-data read port always
  answers: the home never waits for the bridge.
- ``iob_req_ready_i`` low holds the merge register; each port's request queues then fill and
  its splitters stop; AR, AW and W stall at that port only as their own resources fill.
  A queue head offered to the merge register while it is full stays the only requester of
  the merge until it is taken (a registered hold flag and grant, as at the ingress output), so
  the offer's payload does not change while it stalls and the round-robin turn stays with it.

Known weaknesses of the built part
----------------------------------

- No committed test of this unit exists yet. The bound AXI4 checker of each I/O port
  (``dv/assertions``, ``ehn_axi4_chk`` with ``MASTER_RULES`` 0) asserts the slave's rules;
  the master's burst-form and WLAST rules are not asserted there because the bridge answers
  their violations as specified above.
- Tracker entries bound the I/O bandwidth: a GetV holds its entry about 113 cycles (admission
  to COMP_ACK), so 0.9 lines per cycle of reads needs about 102 entries, while the I/O
  requester may hold at most its reservation and the Get pool (97 of soc-cluster's 124
  request entries, 11 of edge-pair's 14: 0.86 and 0.097 lines per cycle at most, by that
  count; the figures measured are under Built so far).
- Write rate before the W beat queue, by reasoning from the RTL and not traced: the assembly
  took a burst's first W beat only once its AW had been decoded and split, and a master that
  sends each AW with, or just before, its burst's first W beat (cocotbext-axi's AxiMaster
  keeps at most two AWs and two W beats queued) lost about two cycles per burst (0.668 lines
  per cycle in soc-cluster, 0.1 in edge-pair). The queue has been run in the unit bench only.
- Timing, by gate count only (not synthesized): the R sender's grant path (the registered
  answer requests and their masks, the ordering table's arbiter over IOB_RD_BURSTS = 32 rows,
  the row and slot AND-OR selects over 32 rows of 32 slots, the slot index encoder) is about
  25 gate levels by that count, past the about 20 that 500 MHz allows: registering the grant
  (one cycle more from a piece's completion to RVALID) is the fix if synthesis confirms it.
  The ID-head flags are registered (not an OR of each row's dependency vector in the grant
  path).
- Area: at IOB_RD_BURSTS 32 the read side's row head vectors are 32 x 32 flops and the
  ordering table's dependency matrix 32 x 32 flops per port; IOB_WR_SLOTS 16 makes the
  write-line RAM 16 x 576 bits in flop tiles (9,216 flops per port, no macro below 32 rows).
- One piece per row is sent at a time; two pieces of one burst are a cycle apart on R.
- The write side assembles one piece at a time per port; a PutV whose request queue is full
  holds W at the piece's last beat.
- ``ehn_ram_2p`` maps arrays above 4,096 bits to macros of at least 32 rows, so the write-line
  RAM below 32 slots is cut in width into flop-array tiles of at most 4,096 bits (eight slots:
  4,608 flops per port).
- Not run: synthesis and timing of any module; WRAP writes and reads through an AXI master;
  error, poison and ERR answers through ``ehn_iob`` (checked only at the side modules).

Errors and faults
-----------------

Answers: SLVERR for poisoned GetV data and for an RSPH_ERR answer; SLVERR or DECERR for the
bursts of the table above. Fault events (registered one-cycle pulses per port, ORed into
FLT_IOP_PROTO in ``ehn_top``): ``flt_proto_o`` for the table's protocol errors and DECERR and
for a WLAST disagreement, and for each stray response; ``flt_excl_o`` for exclusive accesses.

Stray responses (the home sends none; the checks keep one from corrupting another burst):

- Line data on ``dat_*`` whose txnid is not a read slot's (bit 5 set) or names a read slot
  that waits for no line (free, or its line or ERR already in): dropped whole (no RAM row
  written, no slot changed, no COMP_ACK) and reported. A read slot waits from its piece's
  allocation, if the piece sends a GetV, until the line's beat 1 or an ERR.
- RSPH_ERR for a GetV txnid naming a read slot that waits for nothing: dropped and reported.
- RSPH_COMP or RSPH_ERR for a PutV txnid naming a write slot without an outstanding PutV (a
  PutV is outstanding from the write of its line into the slot until its COMP or ERR), or
  whose txnid bits between the slot index and bit 5 are not zero: dropped (no slot freed, no
  burst counted) and reported.
- RSPH_COMP for a GetV txnid, or any other opcode for an I/O port: dropped and reported.
- A response whose port index is N_IOP or above names no port and is dropped unreported (the
  tracker takes the port from the entry's source, which the bridge set).

Each report is a one-cycle pulse on that port's ``flt_proto_o`` in the cycle after the
response (registered in the side, or in ``ehn_iob``'s response decode).

Built so far
------------

In RTL (``rtl/iob``, file list ``rtl/iob/iob.f``): ``ehn_iob_dec`` (address channel: skid
buffer, the checks of the burst-handling table, the decoded-burst register, the fault events),
``ehn_iob_split`` (burst-to-line splitting), ``ehn_iob_ord`` (per-ID ordering table),
``ehn_iob_rd`` (the read side: read slots, read-line RAM, GetV request queue, line-data and ERR
intake, COMP_ACK events, the R sender), ``ehn_iob_wr`` (the write side: the piece in assembly,
W framing and strobe merge into the line register, write slots and write-line RAM, PutV request
queue with the full-line flag, COMP and ERR intake, per-burst completion counts, the B sender,
the slot read port), ``ehn_iob_port`` (one port: decoders and splitters on AR and AW, both
sides) and ``ehn_iob`` (the N_IOP ports, the round-robin merge of their 2 x N_IOP request queues
into the registered ``iob_req_*`` output, the decode of COMP and ERR by port and txnid, the
write-data read port with its registered port select). Every function of this page is in RTL
except the items below.

Not yet done: the I/O requests' admission accounting (above); the weaknesses above stand.

Run on this revision's RTL (32 read rows, 16 write slots and rows, the registered ID-head
flags, the ingress's accounting of I/O requests (since taken out again), IOP_ADDR_W 48 at the top, stray-response
reports, the full-line lookup), edge-pair, ``dv/run.py --config edge-pair`` with the tests' fixed seeds and the
bound checkers on: ``iob_throughput``, ``iob_merge``, ``iob_race``, ``iob_random``,
``iob_bursts`` and ``iob_order`` pass; ``iop_write_throughput`` 0.1 and
``iop_read_throughput`` 0.0932 lines per cycle (edge-pair's own aim 0.1125), and beside
them ``atomic_alu``, ``atomic_hammer``, ``atomic_held_mesi``, ``atomic_held_mesif``,
``atomic_held_moesi``, ``atomic_illegal_aop``, ``atomic_poison``, ``atomic_throughput``,
``random_mix``, ``litmus_kinds_mesi``, ``read_miss`` and ``ar_latency_idle`` pass. The unit
testbench ``dv/tests/unit/iob`` (both parameter sets) passed; it does not drive the full-line
lookup. ``make lint-soc-cluster elab-soc-cluster`` is clean; soc-cluster was not simulated
here. No test yet drives DECERR, a stray response or a full-line write to a line held dirty
at the top level.

Change after the development checks below: the read side's slot index of the lowest free
slot, and each row's head-slot index, are now registered beside their one-hot vectors
(encoded from the first-one output before the register, and loaded with the one-hot),
instead of being encoded from the registered one-hots. The write side's free-slot index
likewise. The bound one-hot checker of ``ehn_onehot_enc`` (a combinational check) fired on
the registered one-hots before the first reset, under random initial state. The development
checks below were run on the revision before this change.

Run at the top level, edge-pair, on the wired design (``dv/run.py --config edge-pair``, the
tests' fixed seeds, bound checkers on, including the I/O ports' AXI4 checkers):
``iob_merge``, ``iob_race`` and ``iob_throughput`` pass (``iop_write_throughput`` 0.1 and
``iop_read_throughput`` 0.0656 lines per cycle, below that test's 0.1125); ``iob_random``
compares its 160 reads without a mismatch and ``iob_bursts`` runs to its end, but both fail on
the I/O monitor's samples of the first clock edge, before the resets have acted (random
initial state), reported as I/O messages of a port outside 0..0; ``iob_order`` fails on two of
its bursts that cross a 4 KiB boundary, which the bridge answers SLVERR as this page specifies.
``read_miss``, ``rc_getv_putv``, ``ar_latency_idle`` and ``race_putm_fwd_getm`` pass beside
them. A development check, not committed (one AxiMaster on the port: a read of an untouched
line, a full-line write and read-back, a narrow unaligned write across two lines, a partial
write to a line held dirty by a MESI-class port followed by I/O and coherent reads, 40 random
INCR bursts of sizes 1 to 8 bytes, expected bytes from the memory's initial pattern and the
bytes written), returned the expected bytes everywhere. MOESI, MESIF and soc-cluster were not
run with I/O traffic. The unit testbench ``dv/tests/unit/iob`` (both parameter sets) passed on
the RTL before the merge's hold change (``bc134c8``) and was not re-run after it; it binds no
checkers. The merge's stalled-offer fault was found by the bound ``ehn_hs_chk`` of its
register in ``iob_random``.

Run on the built modules (no test of this unit is in the repository; the unit's tests are to be
written by others from this page):

- Verilator 5.052 ``--lint-only -Wall`` and slang with each module as the top, at IOP_DATA_W 128
  and 64 (``ehn_iob_dec``, also IOP_ADDR_W 64) and PA_W 40, 32 and 52 with IOP_ID_W 4, 1 and 8
  (``ehn_iob_split``), N_ROWS 8, 2 and 16 with IOP_ID_W 4, 1 and 8 (``ehn_iob_ord``): no
  warnings.
- ``ehn_iob_wr`` as the top at WR_SLOTS / WR_BURSTS 8/8, 2/2 (IOP_DATA_W 64), 16/8 and 32/16
  (IOP_ID_W 8), Verilator and slang: no warnings.
- ``ehn_iob`` as the top at both shipped configurations' parameters (soc-cluster: N_IOP 4,
  IOP_DATA_W 128, TRK_DEPTH 128; edge-pair: N_IOP 1, IOP_DATA_W 64, TRK_DEPTH 16; IOP_ID_W 4,
  PA_W and IOP_ADDR_W 40 in both), from the repository root::

     verilator --lint-only -Wall --top-module ehn_iob -Irtl/include \
       -GN_IOP=4 -GIOP_DATA_W=128 -GIOP_ID_W=4 -GPA_W=40 -GIOP_ADDR_W=40 -GTRK_DEPTH=128 \
       -f rtl/common/common.f -f rtl/common/common_sim.f -f rtl/iob/iob.f
     slang --quiet --top ehn_iob -Irtl/include (same -G and -f arguments)
     yosys -p "read_slang -Irtl/include -f rtl/common/common.f -f rtl/common/common_sim.f \
       -f rtl/iob/iob.f -G N_IOP=4 -G IOP_DATA_W=128 -G TRK_DEPTH=128 --top ehn_iob; \
       hierarchy -check -top ehn_iob; proc; flatten; opt_clean; check -assert; \
       select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr"

  and the same with edge-pair's values: no warnings, no latch cells. The unit is not in
  ``rtl/ehn_top.f``, so ``make lint`` and ``make elab`` do not cover it beyond Verible's format
  check of every RTL file.
- A development check, not committed: cocotb on ``ehn_iob`` with N_IOP 2 at soc-cluster widths
  (IOP_DATA_W 128), cocotbext-axi ``AxiMasterRead`` on each port with four threads each, 480
  INCR reads per run (sizes 1 to 16 bytes, 1 to 16 beats, unaligned starts, random ARID), a
  home model answering each ``iob_req`` GetV after 5 to 80 cycles on that port's ``dat_*``
  stream by ``iob_req_src_o``, request-ready backpressure; the read data compared with the
  model's line image; seeds 1 and 2 passed. WRAP reads were left out of this run:
  cocotbext-axi's master assembles read data and splits bursts at 4 KiB as if the addresses
  were linear, so its WRAP results do not follow AXI4's wrap addresses (seen here: a two-beat
  byte WRAP returned the bytes of the linear addresses, and a WRAP that it split at a 4 KiB
  boundary became a seven-beat WRAP, which the bridge answers SLVERR as specified). WRAP reads
  are covered only by the read-side check above, with its own model.
- A development check, not committed: cocotb on ``ehn_iob_dec``, ``ehn_iob_split`` and
  ``ehn_iob_wr`` in series (IOP_DATA_W / WR_SLOTS / WR_BURSTS 128/8/8, 64/8/8, 64/2/2 and
  128/32/16; 800 bursts each, every burst in its own 4 KiB page: INCR up to 81 beats, WRAP,
  FIXED, illegal sizes; random strobes including lanes outside the beat's bytes; 1% of WLASTs
  flipped; random AW, W, request and BREADY pauses) with a home model that reads each PutV's
  slot through the read port 2 to 40 cycles later, writes the enabled bytes into its memory
  image and answers COMP (2% ERR). Checked: BID order per ID and BRESP (the decoder's answer,
  SLVERR after an ERR or a flipped WLAST, else OKAY), the full-line flag against the byte
  enables, no slot txnid reused while outstanding, no byte written that no beat enabled, and
  every enabled byte equal to the model's image outside the lines answered ERR (38,050 and
  23,256 bytes compared in two of the runs). Passed. A deliberate fault applied to a copy
  (strobes not masked to the beat's lanes) made it fail. The first runs failed on two faults
  of the check itself (a W beat driven during the answer cycle and not counted; the answer's
  ERR flag taken from the wrong request), both fixed in the check.
- A development check, not committed: cocotb on ``ehn_iob`` with N_IOP 2 and IOP_DATA_W 128,
  cocotbext-axi ``AxiMaster`` on each port with four threads each, 320 write-then-read pairs
  per run (INCR, sizes 1 to 16 bytes, 1 to 20 beats, unaligned starts, random AWID and ARID, the
  read at a random size), each thread in its own 64 KiB region, with a home model that serves
  GetV from its memory image and, for each PutV, reads the slot through ``wd_rd_*``, writes the
  enabled bytes and answers RSPH_COMP on ``hrsp_*``; every read returned the bytes just
  written; seeds 1 and 2 passed.
- Yosys 0.69 ``read_slang`` with ``ehn_iob_dec`` (IOP_DATA_W 128 and 64), ``ehn_iob_split`` and
  ``ehn_iob_ord`` (N_ROWS 8; 16 with IOP_ID_W 8) as the top: clean.
- A development check, not committed: cocotb on the decoder and splitter in series, 3,000 random
  bursts per run (every burst type including the reserved one, sizes up to 7, lengths 0 to 255,
  unaligned starts, 4 KiB crossings, addresses above PA_W with IOP_ADDR_W 44, exclusive
  accesses; random AxVALID and piece-ready pauses), IOP_DATA_W 128 and 64, compared with a
  model written from AXI4's beat-address rules and this page's check table: every piece's ID,
  answer, line, offset, beat count, first and last flags, and the fault-event counts. Passed;
  two deliberate faults applied to copies (the wrap compare made strict, a WRAP length of 16
  beats refused) each made it fail.
- A development check, not committed: cocotb on ``ehn_iob_dec``, ``ehn_iob_split`` and
  ``ehn_iob_rd`` in series (IOP_DATA_W / RD_SLOTS / RD_BURSTS 128/32/8, 64/32/8, 64/4/2 and
  128/8/4; 1,500 random bursts each as in the check above, half of them capped at 16 beats; GetV
  answered after 3 to 60 cycles in random order, 2% poisoned, 2% answered ERR; random request
  and RREADY backpressure) against a model from AXI4's beat-address rules and a per-ID queue of
  expected bursts: every R beat's ID order, the bytes of its address range, RRESP (SLVERR or
  DECERR for refused bursts with zero data; OKAY or SLVERR for bursts with a poisoned or failed
  piece), RLAST; no slot txnid reused while outstanding; one COMP_ACK per GetV line; every burst
  answered within the cycle limit. About 1,280 of 1,500 bursts completed before an older burst
  of another ID. Passed (rerun on the final revision with its registered answer requests).
  Deliberate faults applied to copies: the sending row not masked from the answer requests (on
  the revision before the requests were registered), the row whose piece finished in the previous cycle not masked from the
  registered answer requests, and error beats carrying RAM data, each made it fail; linking a piece to
  a row whose pieces were all sent survived, and by reasoning is equivalent here (in-order
  splitting gives a freed tail slot only to the same burst's next piece, whose allocation clears
  the link), not proved.
- A development check, not committed: cocotb on ``ehn_iob_ord`` at N_ROWS 8, 2 and 16, 20,000
  cycles of random allocation (four IDs), answer requests and takes, against a model that keeps
  the rows in allocation order: valid rows, ID heads, the free-row flag, and every grant being
  one-hot, requested and an ID head. Passed; a deliberate fault applied to a copy (a row freed
  in the cycle of an allocation kept in the new row's vector) made it fail.
