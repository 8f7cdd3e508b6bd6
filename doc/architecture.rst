Ermine-HN architecture
======================

Ermine-HN is a directory-based coherent home node. It serializes every request to a cache
line, keeps an inclusive snoop filter of the lines its coherent clients hold, decides each
request's actions from one protocol rule table, and moves data directly from memory or from an
owning client to the requester. This page fixes the units, their boundaries and the interfaces
between them; each unit has a microarchitecture page of its own (``doc/units/``).

Block diagram
-------------

::

   coherent ports (N_CCP)                                    memory ports (N_MEM)
   REQ  ->+-----------+   +-----------+   +--------------+   +-----------+
   DAT  ->|  ingress  |-->|  tracker  |-->| snoop filter |-->| protocol  |
          |  (queues, |   | (CAM, wait|   | (SRAM, ECC,  |   |  engine   |
          |  WRR arb, |   |  chains,  |   |  RMW bypass, |   | (rule     |
          |  wr-data  |   |  entry    |<--|  PLRU)       |<--|  table)   |
          |  slots)   |   |  state)   |   +--------------+   +-----+-----+
          +-----^-----+   +--+--+--+--+                            | actions
   I/O ports    |            |  |  |  memory read/write requests   v
   AXI4 ->[I/O bridge]       |  |  +------------------------->+-----------+ AXI4
                             |  |                             |  memory   |<===> AR/R/AW/W/B
   RSP  <-[rsp out]<---------+  |       memory read data      | interface |
   RSP  ->[rsp in]--comp-->tracker  +-----------------------<-| (queues,  |
   DAT  <-----------------------[direct transfer]<------------|  WB buf)  |
   SNP  <-----------------------[snoop issue]<-- actions      +-----------+
   APB  ->[register block]--configuration--> all units   fault events->[safety manager]

Units
-----

====================  ==========================  ========================================
Unit                  RTL folder                  Boundary
====================  ==========================  ========================================
Ingress and retry     ``rtl/ingress``             Coherent REQ and client-to-home DAT in;
                                                  one admitted request per cycle out;
                                                  write-data slots read by the memory
                                                  interface; client-to-home RSP in
                                                  (completions) and home-to-client RSP out.
Transaction tracker   ``rtl/tracker``             Admitted requests in; lookups to the snoop
                                                  filter; actions from the protocol engine;
                                                  memory requests; responses; events in.
Snoop filter          ``rtl/snoop_filter``        Lookup in, result out, update in.
Protocol engine       ``rtl/protocol``            Snoop-filter result in; snoop-filter update
                                                  and one action per cycle out.
Snoop issue and       ``rtl/snoop``               Actions in; SNP channels out; Inv-Acks
collection                                        counted and relayed; snoop phase done
                                                  to the tracker.
Direct transfer       ``rtl/dtx``                 Memory read data and forwarded snoop data
                                                  in; home-to-client DAT out; forwarded
                                                  dirty lines to memory; done events.
Atomic unit           ``rtl/atomic``              Operand capture in (tracker event, second
                                                  write-data slot read port); the ATOMIC's
                                                  line in from direct transfer; result line
                                                  to the memory interface; old line to
                                                  direct transfer; done to the tracker
                                                  (``doc/units/atomic.rst``).
I/O coherence bridge  ``rtl/iob``                 AXI4 slave ports in; GetV / PutV line
                                                  requests to the ingress; line data,
                                                  responses and PutV data reads back
                                                  (``doc/units/iobridge.rst``, Connection in
                                                  ehn_top).
Memory interface      ``rtl/memif``               Read and write requests in; AXI4 masters;
                                                  memory read data out.
Safety manager        ``rtl/safety``              Fault collector (status, first-error and
                                                  overflow logs, irq_fault, fault_n),
                                                  per-entry timeouts, injection and isolation
                                                  controls, acted on by the tracker, the
                                                  snoop unit, direct transfer, the ingress
                                                  and the snoop filter
                                                  (``doc/units/safety.rst``, Ports).
Register block        ``rtl/regs``                APB4 in its own clock domain; configuration
                                                  out; status in; the safety manager's
                                                  registers read and written through it.
Common cells          ``rtl/common``              FIFOs, pipeline registers, arbiters,
                                                  encoders, RAM wrappers, synchronizers,
                                                  clock gate, parity, SECDED.
Top level             ``rtl/top``                 ``ehn_top``.
====================  ==========================  ========================================

Clocks and resets
-----------------

- ``clk`` (core, 500 MHz) and ``rst_n`` (active-low, asynchronous assertion). ``ehn_top``
  synchronizes the release of ``rst_n`` with ``ehn_rst_sync``; every core flop sees the
  synchronized reset ``core_rst_n``.
- ``apb_pclk`` (100 MHz) and ``apb_presetn``, likewise synchronized to ``apb_rst_n``. The two
  clocks are asynchronous. The only crossing is inside the register block: APB accesses cross
  to the core domain through ``ehn_cdc_rr`` (a four-phase request/acknowledge handshake with
  held words and each side's alive flag, which stays consistent when either domain is reset
  alone); nothing else crosses, and no reset reaches the other domain's flops.
- Control state is reset; datapath registers have enables and no reset; nothing relies on
  initial values.

Top-level parameters
--------------------

All are checked at elaboration (``ehn_top`` stops elaboration with ``$error`` in a generate
block when a value is out of range). Derived widths are localparams.

==============  ===========  ==============================================================
Parameter       Legal range  Meaning
==============  ===========  ==============================================================
N_CCP           1 to 16      coherent ports
N_IOP           1 to 8       I/O-coherent AXI4 slave ports
N_MEM           1, 2 or 4    AXI4 memory master ports, interleaved by an XOR fold of the
                             line address (``doc/units/memory_interface.rst``)
TRK_DEPTH       8 to 128,    tracker entries; the request entries (TRK_DEPTH minus the
                power of 2   victim entries) must leave a shared pool of RSV_PUT + 1 after
                             the per-port reserves, at least N_CCP + 2 request entries
                             (``doc/units/ingress.rst``, Configuration)
SF_SETS         16 to 4096,  snoop-filter sets
                power of 2
SF_WAYS         2 to 16,     snoop-filter ways
                power of 2
IOP_DATA_W      64 or 128    I/O port data width
IOP_ID_W        1 to 8       I/O port AXI ID width
PA_W            32 to 52     physical address width
IOP_ADDR_W      PA_W to 64   I/O port AXI address width (default 48); an I/O address at or
                             above 2^PA_W is answered DECERR (``doc/units/iobridge.rst``)
CCP_RC_MASK     N_CCP bits   reset value of HN_PORTCFGn.CLASS (bit n set: port n is RC)
==============  ===========  ==============================================================

Shipped configurations
----------------------

=============  =====  =====  =====  =========  =======  =======  ==========  ===========
Configuration  N_CCP  N_IOP  N_MEM  TRK_DEPTH  SF_SETS  SF_WAYS  IOP_DATA_W  CCP_RC_MASK
=============  =====  =====  =====  =========  =======  =======  ==========  ===========
soc-cluster    8      4      2      128        2048     16       128         0
edge-pair      2      1      1      16         64       4        64          2'b10
=============  =====  =====  =====  =========  =======  =======  ==========  ===========

soc-cluster is the main configuration; its snoop filter sits in SRAM macros. edge-pair has one
MESI-class port (port 0) and one release-consistency port (port 1). Both use PA_W = 40,
IOP_ADDR_W = 48 and IOP_ID_W = 4. The configurations are kept in ``rtl/top/configs/<name>.f`` as ``-G`` lines
read by every make target.

Derived widths used below: ``TRK_W = clog2(TRK_DEPTH)``, ``LINE_W = PA_W - 6`` (line
address), ``WAY_W = clog2(SF_WAYS)``, ``MEM_SEL_W = clog2(N_MEM)``.

Pipeline of a request
---------------------

Cycle numbers count from the cycle in which a request's REQ valid and ready are both high at its
coherent port (cycle 0). A request into an idle home:

=====  ======================================================================================
Cycle  What happens
=====  ======================================================================================
0      REQ handshake; the request is written into its port's request queue.
1      Queue head visible; parity checked; the weighted round-robin arbiter grants one port;
       the admitted request is registered (``ing_req_*``).
2      Tracker T1: free entry chosen from the registered free vector; the line address is
       compared with every valid entry (CAM) and the result registered. Snoop filter L0: the
       set is read speculatively, in parallel with the CAM.
3      Tracker T2: hazard resolved; the entry is written (or parked in its line's wait
       chain and the speculative lookup killed); for a request that reads memory the
       speculative memory read is registered toward the memory interface.
4      Memory interface: address interleave, read queue (bypassed when empty), AR queue.
5      ARVALID. Budget: 6 cycles (``ar_latency_idle``).
2+L    Snoop filter result (``L`` = snoop-filter latency, at most 4) to the protocol engine.
3+L    Protocol engine action and snoop-filter update registered.
4+L    Snoop issue registers the forward; Fwd-GetS valid at cycle ``4+L``, budget 8
       (``fwd_gets_latency_idle``).
=====  ======================================================================================

The speculative memory read is dropped by direct transfer when the protocol engine decides that
the data comes from an owner or that no data is sent. A tracker entry is not freed before its
memory read has returned (the AXI read ID is the entry index).

Ordering and serialization
--------------------------

- The tracker is the point of serialization. A request that finds a valid entry for the same
  line is parked in that line's wait chain, in arrival order; only the chain head is active.
  When the head frees, the next entry is woken and looked up again (non-speculatively).
- An entry holds its line until its transaction is complete: for a read, data delivered and the
  requester's COMP_ACK received; for a write-back, the data accepted into the memory
  interface's write-back buffer and the Put-Ack queued.
- The memory interface answers later reads of a line from its write-back buffer (the buffered
  bytes over the memory data) while the line's write has not finished (OKAY B, or a failed
  retry); from the moment a write is accepted, a later read of the line sees its data.
- Same-set updates of the snoop filter that are still in its pipeline are forwarded to later
  lookups of the set (read-modify-write bypass).

Interfaces between units
------------------------

Signals are listed without the unit prefix that the instance connection gives them in
``ehn_top``; widths use the derived names above. Valid/ready channels follow one rule
everywhere: valid does not depend on ready, and valid and payload are held until ready.
Event ports (no ready) carry single-cycle pulses that the receiver always takes.

Ingress to tracker: admitted request (``ehn_ingress`` out, ``ehn_trk`` in)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================  ==============  ===============================================
Signal                Width           Meaning
====================  ==============  ===============================================
req_valid / ready     1 / 1           valid/ready; ingress output is a register
req_src               SRC_W           requester: coherent port or I/O port
req_class             CLASS_W         the port's HN_PORTCFGn.CLASS (I/O: CLASS_RC)
req_opcode            CCP_REQ_OPC_W   request opcode
req_txnid             CCP_TXN_W       requester's transaction ID
req_addr              PA_W            byte address (line requests ignore bits [5:0])
req_aop / req_asize   4 / 1           far-atomic operation and size
req_wslot             CCP_WD_SLOT_W   write-data slot holding this request's data
                                      (PutM, PutO, PutV, Atomic); 0 for a request
                                      without data
====================  ==============  ===============================================

A request that carries data is admitted only after all its data beats are in the port's
write-data slot and their id has been matched with the request's txnid. The tracker's ready is
low when it has no free entry, when a woken entry takes the lookup slot, or when the snoop
filter cannot accept a lookup. The ingress admits at most REQ_ENTRIES requests (TRK_DEPTH
minus the tracker's victim entries) and answers RETRY beyond them, so a full tracker stalls
``req_ready`` only briefly (entries that are freeing); a request sent with a credit always
finds an entry.

Tracker free event (``ehn_trk`` out, ``ehn_ingress`` in): ``trk_free_valid`` (1),
``trk_free_src`` (SRC_W): one pulse per freed request entry (victim entries excluded), at most
one per cycle. The ingress's admission accounting counts an entry as the requester's from the
admission until this event.

Tracker to snoop filter: lookup (``ehn_trk`` out, ``ehn_sf`` in)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================  ==============  ===============================================
lk_valid / lk_ready   1 / 1           one lookup per cycle
lk_line               LINE_W          line address
lk_side               SIDE_W          sideband carried unchanged to the result:
                                      {trk, src, class, opcode, txnid, spec_rd}
lk_kill               1               cancels the lookup accepted in the previous
                                      cycle (it found a hazard): no result, no update
====================  ==============  ===============================================

``spec_rd`` in the sideband is 1 on a request's first lookup when it reads memory (GetS,
GetM, GetV, ATOMIC) and a speculative read is issued for it; 0 on a woken chain head's lookup
and on the re-lookup after a full-set action (the first read's data was dropped by that
action, so the engine asks for a read with ``act_mem_rd``). The EVICT lookup of a victim
entry has ``spec_rd`` 0, ``src`` with SRC_IO_B set (never a holder), opcode REQ_EVICT.

Snoop filter to protocol engine: result (``ehn_sf`` out, ``ehn_pe`` in)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Exactly ``SF_LAT`` cycles after the lookup was accepted (``SF_LAT`` at most 4).

====================  ==============  ===============================================
rs_valid              1               a result (not killed)
rs_side               SIDE_W          the lookup's sideband
rs_hit                1               a valid way holds the line
rs_way                WAY_W           hit way; on a miss the way to allocate
rs_alloc_ok           1               on a miss: an empty way exists (``rs_way``)
rs_state              DIR_ST_W        directory state of the hit way (DIR_I on miss)
rs_owner              CCP_PORT_W      owner (DIR_EM, DIR_O) or forwarder (DIR_F)
rs_sharers            N_CCP           holders of the line, owner included
rs_uncorr             1               the set read had an uncorrectable error
rs_vic_ok             1               on a miss without an empty way: ``rs_way`` is an
                                      eligible back-invalidation victim
rs_busy_any           1               some way of the set is busy (being evicted)
rs_uncorr_way         WAY_W           with ``rs_uncorr``: the lowest uncorrectable way
====================  ==============  ===============================================

Protocol engine to snoop filter: update (``ehn_pe`` out, ``ehn_sf`` in)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Exactly one cycle after the result it answers; the set and tag are those of that result.

====================  ==============  ===============================================
up_valid              1               write the way
up_way                WAY_W           way to write: the result's ``rs_way``, or its
                                      ``rs_uncorr_way`` with ``up_recover`` and for an
                                      uncorrectable way written empty
up_state              DIR_ST_W        new state; DIR_I empties the way
up_owner              CCP_PORT_W      new owner or forwarder
up_sharers            N_CCP           new holders
up_evict              1               mark the way busy instead (its state becomes the
                                      busy form of its current state; tag, owner and
                                      sharers kept); state, owner, sharers ignored
up_recover            1               directory-error recovery: the uncorrectable way
                                      is written as given (a busy victim of the
                                      result's line) and that line is reported on
                                      ``ev_*``
====================  ==============  ===============================================

Snoop filter to tracker: evicted line (``ehn_sf`` out, ``ehn_trk`` in), event

====================  ==============  ===============================================
ev_valid              1               one cycle after an ``up_evict`` or ``up_recover``
                                      update
ev_line               LINE_W          the victim line (the busy way's tag and the set;
                                      for ``up_recover`` the result's line)
====================  ==============  ===============================================

Protocol engine action (``ehn_pe`` out to tracker, direct transfer, snoop issue)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One action per cycle, registered, in the same cycle as the update. No ready: every consumer
takes it.

====================  ==============  ===============================================
act_valid             1
act_trk               TRK_W           tracker entry
act_src / act_txnid   SRC_W / 6       requester and its transaction ID
act_data_src          2               DSRC_NONE, DSRC_MEM, DSRC_OWNER
act_spec_rd           1               a speculative memory read was issued for this
                                      lookup (its data arrives and is routed or dropped,
                                      also in a full-set action: its re-lookup reads again)
act_mem_rd            1               a memory read is still needed (no speculative
                                      read was issued for this lookup)
act_mem_wr            1               write the request's data to memory
act_wr_poison         1               with ``act_mem_wr``: the write is poisoned (data
                                      of a PutM, PutO or PutV with ``act_uncorr``)
act_wd_drop           1               release the request's write-data slot unwritten
                                      (stale Put)
act_rsp               3               RSPK_NONE, RSPK_DATA, RSPK_GRANT, RSPK_PUT_ACK,
                                      RSPK_COMP, RSPK_ERR: what the requester receives
act_grant             CCP_GRANT_W     state granted with DATA or GRANT
act_ack_cnt           CCP_ACK_W       Inv-Acks the requester waits for
act_expect_comp       1               the requester sends COMP_ACK
act_fwd               2               SNPK_NONE, SNPK_FWD_GETS, SNPK_FWD_GETM
act_fwd_port          CCP_PORT_W      owner or forwarder that receives the forward
act_inv_mask          N_CCP           clients that receive Inv
act_snp_wb            1               write forwarded data to memory when it is dirty
act_err               1               request illegal in this state (FLT_CCP_ILLEGAL);
                                      ``act_rsp`` is RSPK_ERR
act_uncorr            1               the lookup had an uncorrectable directory error;
                                      ``act_rsp`` is RSPK_ERR (doc/protocol.rst,
                                      Directory errors)
act_sf_full           1               miss in a set with no empty way: the row is not
                                      applied, the requester waits (``act_wait``); also
                                      a lookup that must look up again (WAIT_NOW)
act_wait              2               with ``act_sf_full``: WAIT_NOW, WAIT_SET or
                                      WAIT_VIC (doc/protocol.rst, Back-invalidation)
act_evict             1               with ``act_sf_full``: a victim way was marked busy;
                                      with ``act_uncorr``: an uncorrectable way was
                                      written busy; either takes a victim entry
act_set_free          1               the update empties a valid way of the set of
                                      ``act_line`` (a way-free event)
act_uncorr_way        WAY_W           with ``act_uncorr``: ``rs_uncorr_way`` (fault report)
====================  ==============  ===============================================

Tracker to protocol engine: ``vic_room1`` and ``vic_room2`` (registered): at least one / two
victim entries are neither in use nor claimed by an ``act_evict`` already sent. The engine
evicts only with ``vic_room1``, or ``vic_room2`` when its previous action evicted.

Tracker free event (``ehn_trk`` out, for the ingress's credit accounting):
``trk_free_valid`` (1), ``trk_free_src`` (SRC_W): one pulse per freed request entry (victim
entries excluded), at most one per cycle; an entry is allocated again only after its pulse.

Encodings of ``act_data_src``, ``act_rsp`` and ``act_fwd`` are in ``rtl/include/ehn_defs.vh``.

Tracker to memory interface
~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================  ==============  ===============================================
mr_valid / mr_ready   1 / 1           read request; ``mr_ready`` is constant 1 (every
                                      port's read queue holds TRK_DEPTH reads)
mr_trk                TRK_W           becomes ARID
mr_line               LINE_W
mw_valid / mw_ready   1 / 1           write request; the memory interface copies the
                                      data from the write-data slot in the cycle of the
                                      handshake
mw_trk                TRK_W
mw_line               LINE_W
mw_port / mw_slot     CCP_PORT_W / 1  write-data slot holding the data
mw_io                 1               the entry's requester is an I/O port (SRC_IO_B):
                                      the data is in the I/O bridge's write slot,
                                      port ``mw_port``
mw_txnid              6               the entry's txnid (for ``mw_io``: the bridge's
                                      slot)
mw_done_valid         1               (memory interface out) the write is in the
mw_done_trk           TRK_W           write-back buffer and visible to later reads
====================  ==============  ===============================================

Write-data slot read port (``ehn_memif`` out, ``ehn_ingress`` in and back):
``wd_rd_port`` (CCP_PORT_W), ``wd_rd_slot`` (1) select a slot combinationally; the ingress
returns ``wd_rd_data`` (512), ``wd_rd_be`` (64), ``wd_rd_poison`` (1). ``wd_rel_valid``,
``wd_rel_port``, ``wd_rel_slot`` free a slot; the ingress has three such release inputs, one from
the memory interface (data copied), one from the tracker (stale Put, ``act_wd_drop``) and one
from the atomic unit (``op_rel_*``: operand copied). A second read port of the same form
(``op_wd_port``, ``op_wd_slot`` in; ``op_wd_data``, ``op_wd_poison`` back) serves the atomic
unit's operand capture.

Atomic unit (``ehn_atomic``; signals and timing in ``doc/units/atomic.rst``, Ports): capture
event from the tracker at an ATOMIC's admission (``op_*``: entry, port, txnid, address, aop,
asize, write-data slot); line input from direct transfer (``ln_*``, valid/ready, a whole line
per handshake); result write-back to the memory interface (``wb_*``, valid/ready, all bytes,
the form of ``swb_*``); old-line return to direct transfer (``rt_*``, valid/ready, sent as
DATA with GRANT_NONE); ``done_valid`` / ``done_trk`` to the tracker one cycle after the ``wb``
handshake.

I/O write-data read port (``ehn_memif`` out, ``ehn_iob`` in and back): for a write with
``mw_io``, ``io_rd_valid`` (1), ``io_rd_port`` (CCP_PORT_W, the I/O port) and ``io_rd_txnid``
(6) in the handshake cycle; the bridge returns ``wd_rd_data`` (512) and ``wd_rd_be`` (64) in
the next cycle from its write-line RAM. No poison (AXI4 write data carries none), no release
(the bridge frees its slot at the COMP or ERR).

Memory interface to direct transfer: read data, one stream per memory port m
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================  ==============  ===============================================
md_valid / md_ready   1 / 1           one beat
md_trk                TRK_W           entry (from RID, or the forwarding request)
md_beat               1               beat index, from that ID's own beat count (beat 0
                                      first)
md_last               1               RLAST (the ID's last beat; direct transfer does
                                      not route by it: a line is two beats)
md_data               256
md_poison             1               RRESP was SLVERR or DECERR (and some byte came
                                      from memory), or buffered data was poisoned
====================  ==============  ===============================================

Beats of different tracker entries may interleave beat by beat on one stream (as the memory
interleaved them on R); the two beats of one entry come beat 0 first. Direct transfer routes
every beat by ``md_trk`` and ``md_beat`` alone and takes a beat in every cycle (``md_ready`` is
constant 1: each entry's line is parked in its own words until its destination takes it).

Memory interface fault events (``ehn_memif`` out, for the safety manager; per memory port):
``flt_r_valid`` / ``flt_r_kind`` (1) / ``flt_r_id`` (MEM_ID_W) for an R beat with an error
response or a stray RID; ``flt_b_valid`` / ``flt_b_kind`` (2) / ``flt_b_id`` (MEM_ID_W) /
``flt_b_line`` (LINE_W) for a B error (retried, or lost after the retry) or a stray BID. Kinds
are ``MIF_FLT_*`` in ``rtl/include/ehn_defs.vh``. The safety manager's record stage
(``ehn_sm_src``) takes these per-port events for the source MEM_RESP (``doc/units/safety.rst``,
Fault sources and classes); ``flt_mem_resp`` (one pulse for any of them) is not read in
``ehn_top``.

Direct transfer to tracker: ``rd_done_valid`` [N_MEM] and ``rd_done_trk`` [N_MEM*TRK_W],
one pulse per memory read when its line has been written into its destination's slot (the
requester's DAT slot, the I/O port's line slot or the atomic line register) or dropped.
``dtx_rd_ok`` [N_CCP] (registered): bit p is 1 when coherent port p may be issued one more
memory read; the tracker masks its read choice with it (I/O, atomic and victim reads are never
masked). Every read has its line slot in direct transfer (the entry's own park words), so the
bits are constant 1. Direct transfer observes the tracker's read issue
(``mr_valid & mr_ready``, ``mr_trk``).

Completion intake to tracker: ``comp_valid`` [N_CCP], ``comp_trk`` [N_CCP*TRK_W], one pulse
per COMP_ACK received on a port's client-to-home RSP channel.

Tracker to response output: ``rsp_valid``/``rsp_ready``, ``rsp_port`` (CCP_PORT_W),
``rsp_opcode`` (CCP_RSP_OPC_W; RSPH_ERR for an action with RSPK_ERR, with hid, grant and ack
count zero), ``rsp_txnid`` (6), ``rsp_hid`` (CCP_HID_W), ``rsp_grant``, ``rsp_ack_cnt``.
``rsp_ready`` is the addressed port's tracker queue having space; it may depend on
``rsp_port``. Response credits: ``rsp_crd_ret`` [N_CCP] (response output out,
tracker in) pulses, registered, when a response leaves port n's tracker queue; the tracker
counts ``CCP_HRSP_Q_DEPTH`` credits per port and selects a response only for a port with
credits, so ``rsp_ready`` is high whenever ``rsp_valid`` is and the ``rsp_*`` register never
waits for one port. ``rsp_io`` (1) marks a response to an I/O requester (``rsp_port`` is then
its I/O port; no coherent credit is counted), and ``mw_io`` (1) a write of one. ``ehn_top``
sends a response with ``rsp_io`` to the I/O bridge's ``hrsp_*`` (always ready) instead of the
response output.

Tracker hooks (``doc/units/tracker.rst``): I/O bridge to tracker ``iob_cack_valid`` [N_IOP],
``iob_cack_trk`` [N_IOP*TRK_W] (COMP_ACK of a GetV); direct transfer to tracker ``dtx_rd_ok``
[N_CCP] (registered: port p has a line slot for one more memory line; the tracker masks its
port-p reads with it); tracker to atomic unit ``trk_op_valid``, ``trk_op_trk``,
``trk_op_port``, ``trk_op_txnid``, ``trk_op_addr`` (PA_W), ``trk_op_aop``, ``trk_op_asize``,
``trk_op_slot`` (registered pulse per admitted ATOMIC); atomic unit to tracker ``at_done_valid``,
``at_done_trk`` (every ATOMIC entry waits for it); tracker to safety
manager ``trk_tmo_req_start``, ``trk_tmo_req_stop``, ``trk_tmo_mem_start``,
``trk_tmo_mem_stop`` [TRK_DEPTH] (registered pulses) and ``trk_ent_src``, ``trk_ent_line`` (the
entry records); safety manager to tracker ``sm_tmo_err_*`` and ``sm_iso`` [N_CCP].

Configuration (``ehn_regs`` out, core domain, registered)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cfg_en`` (HN_CTRL.EN: with 0 the ingress admits nothing), ``cfg_proto`` (PROTO_W),
``cfg_port_class`` [N_CCP], ``cfg_port_weight`` [N_CCP*4], ``cfg_tmo_snp``, ``cfg_tmo_req``,
``cfg_tmo_mem`` (32 each), ``cfg_flt_en`` and ``cfg_flt_fatal`` [FLT_N], ``cfg_iso_auto``.
Inputs: ``rg_st_idle`` [7] (HN_STATUS occupancy; only the tracker's idle exists, the other
bits follow it), ``rg_st_sweep_busy``, ``rg_st_sweep_left`` (snoop filter, tied 0 until
built), ``rg_st_crd_busy`` [N_CCP] (ingress, tied 0 until built). To and from the safety manager: ``rg_*`` write pulses and
``sm_*`` register views (``doc/units/register_block.rst``).

Fault records into the safety manager (``ehn_sm``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One record per fault source and cycle: ``flt_valid`` [FLT_N], ``flt_port`` [FLT_N*SRC_W],
``flt_trk`` [FLT_N*TRK_W], ``flt_loc`` [FLT_N*5] ({ASET, WAY}), ``flt_line`` [FLT_N*LINE_W],
the number of the source's events in the cycle ``flt_num`` [FLT_N*5] and the coherent ports
they name as faulty clients ``flt_ports`` [FLT_N*N_CCP] (FLT_N = 12); a unit with per-port
fault vectors gives its lowest port as the record, and every port in the number and the port
set. Timeout interface to the tracker and snoop unit (start and
stop events per entry and kind, per-entry records, ``tmo_err_valid`` / ``tmo_err_kind`` /
``tmo_err_trk``) and the injection outputs: ``doc/units/safety.rst``, Ports.

Clients' rules that the home relies on
--------------------------------------

They are stated in ``doc/coherent_port.rst``; the ones that shape the microarchitecture:
at most ``CCP_WD_SLOTS`` (4) requests with data outstanding per port; a request's data beats
follow on DAT in the order of the requests and carry its txnid; a retried request is resent,
with its data, after a CREDIT; the client always accepts SNP and RSP and sinks
DAT within a bounded time; responses and snoop data never wait for a request to be taken.

Snoop path interfaces
---------------------

The lookup sideband also carries the line (``{trk, src, class, opcode, txnid, spec_rd,
line}``); the protocol engine passes it on as ``act_line`` (LINE_W).

Snoop issue and collection (``ehn_snp``): action in; SNP links out; answers in
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An action with a forward (``act_fwd`` not SNPK_NONE) or invalidations (``act_inv_mask`` not
zero) writes, in its own cycle, an entry into the snoop queue of every target port: Inv for each
port of ``act_inv_mask``, Fwd-GetS or Fwd-GetM for ``act_fwd_port``, each carrying
hid = ``act_trk`` and the line. Each port's queue is a FIFO in action order, so a client sees its
snoops in serialization order (an Inv before any later forward). The queue output is the SNP link
register: an action in cycle ``t`` has its snoop valid in cycle ``t+1``.

Each port's queue holds TRK_DEPTH snoops, one per tracker entry (an entry has at most one
snoop per port outstanding), so an action never meets a full queue and lookups never wait for
snoop space: the tracker's lookup ready is ``sf_lk_ready`` and the snoop filter's lookup valid
is the tracker's ``lk_valid``. A client that stalls its SNP link holds only its own snoops.
(Stale snoops of entries completed by a snoop timeout can still fill a queue; the snoop that
meets it is not queued and its entry is timed out at once: ``doc/units/snoop.rst``.) An
evicting action sends no snoop of its own; its victim's snoops leave with the later EVICT
action, so one action still carries at most one snoop per port.

Collection, per tracker entry: the number of Inv-Acks still expected, whether a forward's data
is still expected, and, when the requester receives DATA or GRANT from the home
(``act_rsp`` RSPK_DATA or RSPK_GRANT), the requester's port and txnid for relaying. Each
INV_ACK (``snp_rsp_*``, from the client-to-home RSP intake, up to N_CCP per cycle) decrements
the count and, for a relaying entry, queues one relayed INV_ACK (``rly_*``: valid/ready, port,
txnid, hid) toward the requester's home-to-client RSP link. ``fwd_done_valid[n]`` /
``fwd_done_trk`` from direct transfer clear the forward. When nothing is expected and every
relay is sent, ``done[k]`` pulses once (a TRK_DEPTH-wide vector) and the tracker's entry may
complete. An answer that matches nothing expected, and SNP_ACK (which no client behaviour of
``doc/protocol.rst`` produces), pulse ``flt_illegal``.

Direct transfer of forwarded data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress passes each port's SNP_CLEAN / SNP_DIRTY beats (``sd_*``: valid/ready, opcode,
hid, beat, data, poison) to direct transfer. For a tracker entry whose action had a forward,
direct transfer records (with ``act_line``, ``act_fwd``, ``act_snp_wb``, and the fields it
records for memory data): the requester's DATA if ``act_data_src`` is DSRC_OWNER and
``act_rsp`` is RSPK_DATA (grant, ack count, txnid as from memory), and a memory write of the
forwarded line if the data is SNP_DIRTY and either ``act_snp_wb`` is set or the requester gets
no DATA (a PutV's forward: the owner's dirty line is written before the PutV's bytes). The
memory write leaves on ``swb_*`` (valid/ready; trk, line, 512 data bits, poison) to the memory
interface, which takes it into its write-back buffer like a tracker write (visible to later
reads from the next cycle). ``fwd_done_valid[n]`` / ``fwd_done_trk`` (n = the answering port)
pulse when the forwarded line has been written into the requester's DAT slot or direct
transfer's park for forwarded lines (or dropped) and, where needed, taken by the memory
interface.

Back-invalidation recalls write a forward record of their own (``vic_valid``, ``vic_trk``,
``vic_line``, ``vic_fwd_port``, an event from the tracker's victim flow): the owner's answer to
the snoop with hid ``vic_trk`` is written to memory at ``vic_line`` if SNP_DIRTY, dropped if
SNP_CLEAN, delivered to no requester; ``fwd_done`` pulses as for other forwards. A forwarded line
whose hid names an entry with no forward record waiting for an answer is dropped and reported
(``stray_valid``, ``stray_port``; FLT_CCP_ILLEGAL). Each coherent port has its own DAT line slot in
direct transfer; the forwarded data of all ports is merged into one lane, line by line, before
the queues; a line its destination does not take within two cycles waits in a park indexed by
entry, so no destination holds the lane.

Direct transfer to the atomic unit, the I/O bridge and from the safety manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``at_ln_*`` (to the atomic unit's ``ln_*``; valid/ready, registered): entry, 512 data bits,
  poison. The memory line of AT1 / AT2 and the owner's line of AT3 (a record with grant
  GRANT_NONE) go here instead of the requester's DAT link once ``at_ln_ready`` (the atomic
  unit's ``ln_ready``) has been high after reset, that is from the second cycle after reset.
- ``at_rt_*`` (from the atomic unit's ``rt_*``; valid/ready): entry, requester port, txnid, 512
  data bits, poison; sent on the requester's DAT link as DATA, GRANT_NONE, ack count 0.
- ``iod_*`` [N_IOP] (to the I/O bridge's ``dat_*``; valid only, the bridge takes every beat):
  txnid, hid, beat, 256 data bits, poison, err (0); the DATA of requesters with ``SRC_IO_B``
  set, two contiguous beats per line.
- ``tmo_valid``, ``tmo_kind``, ``tmo_trk`` (the safety manager's ``tmo_err_*``): TMO_MEM drops
  the entry's memory line (``rd_done`` still pulses); TMO_SNP drops it too and completes a
  forward whose owner never answered: a poisoned write of the line on ``swb_*`` and
  ``fwd_done`` on the forward's target port; a late answer is a stray (FLT_CCP_ILLEGAL). The
  protocol engine's ``act_fwd_port`` names that target.
- ``iso`` [N_CCP] (the safety manager's HN_ISO level): an isolated port's DAT slot discards its
  lines (its link stays idle), so its reads and forwards still finish.

Tracker
~~~~~~~

An action with a forward or invalidations sets the entry's snoop wait, cleared by
``snp_done[k]``. An entry does not complete while its snoop wait is set; its memory write
(``act_mem_wr``, a PutV after its owner's line) and its PUT_ACK or COMP wait for it too.

Home-to-client RSP output
~~~~~~~~~~~~~~~~~~~~~~~~~

Three inputs, each with its own queue per port: the tracker's responses (``rsp_*``), the snoop
unit's relayed INV_ACKs (``rly_*``; ready is the addressed port's relay queue having room) and
the ingress's RETRY, CREDIT and ERR (``irsp_*``, per port). Each port's link takes the three
queue heads in round-robin order; a client that stops taking RSP fills only its own queues.
