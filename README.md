# Ermine-HN

A directory-based coherent home node in Verilog-2005: coherent clients on a four-channel
valid/ready port, AXI4 memory ports, a transaction tracker that serializes every line, an
ECC-protected inclusive snoop filter with back-invalidation, one table-driven protocol engine
for MESI, MOESI and MESIF directories and release-consistency clients, Retry and credit
admission, and an APB4 register block on its own clock. The specification is in `doc/` (start
with `doc/architecture.rst`).

```
 coherent ports (N_CCP)                                     memory ports (N_MEM)
 REQ  ->+----------+   +----------+   +-------------+   +----------+
 DAT  ->| ingress  |-->| tracker  |-->| snoop filter|-->| protocol |
        | queues,  |   | CAM, wait|   | SRAM, ECC,  |   | engine   |
        | Retry,   |   | chains,  |<--| RMW bypass, |<--| (rule    |
        | credits  |   | victims  |   | PLRU, evict |   |  table)  |
        +----------+   +--+--+----+   +-------------+   +----+-----+
                          |  |  memory read/write requests     | actions
 RSP  <-[rsp out, per port]+  +--------------------------->+----------+  AXI4
 RSP  ->[rsp in]--completions--> tracker                   |  memory  |<=====> AR/R/AW/W/B
 DAT  <---------------[direct transfer]<-------------------| interface|
 SNP  <----[snoop issue and collection]<-- actions         | (WB buf) |
 RSP  ->Inv-Acks--^   relayed Inv-Acks --> rsp out         +----------+
 APB  ->[register block]-- configuration --> all units, [safety manager]: faults, timeouts,
                                                   injection, isolation
 AXI4 I/O ports ->[I/O coherence bridge]--GetV/PutV--> ingress; line data <-- direct transfer
 far atomics: [atomic unit] <-- line from direct transfer; result --> memory interface
```

## Features that work

- Coherent ports with parity on every link (the REQ credit bit included); requests admitted
  one per cycle by a weighted round-robin arbiter (HN_PORTCFGn.WEIGHT); Retry and credit
  grant when a port has no tracker entry left: per-port reserved entries, a shared pool whose
  last entries only Puts may take, credits by weighted round robin; write data paired with its
  request by txnid; a request dropped for bad parity, an illegal opcode or credit misuse is
  answered with the error response (RSPH_ERR); per-port fault outputs.
- Per-port home-to-client response queues (tracker responses, relays, RETRY/CREDIT/ERR), with
  response credits in the tracker so one client that stops taking RSP holds only its own.
- Transaction tracker (up to 128 entries): address CAM, per-line wait chains in arrival order,
  age order for wake-ups, round-robin choice of reads, writes and responses, out-of-order
  free; speculative memory read issued before the directory answers; reserved victim entries
  (max(2, TRK_DEPTH/32)); COMP_ACK checked against the requester port; registered free choice
  and completion, one-hot AND-OR field selects.
- Snoop filter: set-associative, SECDED per way, pseudo-LRU, read-modify-write bypass, one
  lookup per cycle, cleared at reset, background scrubber. Storage chosen from its size: a
  1R1W register file up to 256 sets (edge-pair: three fakeregfile_64x64), one-port banks with
  one shared write-buffer drain above (soc-cluster: 24 fakeram7_256x256).
- Back-invalidation on eviction: a miss in a full set marks an eligible victim way busy, the
  victim line gets a tracker entry through the address CAM, its EVICT lookup sends Inv to the
  holders and a recall to a dirty owner (written to memory) and empties the way; the waiting
  request is woken by the way-free event and looks up once more. No lookup loops while it
  waits.
- Directory-error recovery: a lookup that meets an uncorrectable way (or a corrupt state
  code) answers the requester RSPH_ERR, writes a Put's data to memory poisoned, rewrites the
  way as a busy victim whose EVICT invalidates every MESI-class port (a recall to the Put's
  sender when it owned the line), and raises the directory fault event; the set works again.
- Protocol engine: the rule table of `doc/protocol.rst` for MESI, MOESI and MESIF
  (HN_MODE.PROTO) and for MESI-class and RC requesters, with busy states, EVICT rows and the
  illegal rows answered with RSPH_ERR (Puts from a holder in a form it cannot send are
  illegal; only a non-holder's Put is stale).
- Snoop issue and collection: multicast Inv, Fwd-GetS and Fwd-GetM, per-client ordered snoop
  queues of one snoop per tracker entry (RAM behind a short FIFO), so no lookup waits for snoop
  space; Inv-Ack counting and relay to the requester with relay credits per port; the home
  collects a victim's acks itself.
- Direct transfer: memory lines routed by tracker entry and beat (interleaved beats of
  different reads allowed) and parked in their entry's RAM words until their destination has
  room, so memory R is always accepted and one requester that stops taking DAT holds only its
  own lines; owner-to-requester forwarding through one merged lane with its own park; lines
  for the atomic unit and per-I/O-port streams for the I/O bridge; forwarded dirty lines
  written back where the rule says, poison on SLVERR/DECERR, stray forwarded lines dropped and
  reported.
- Memory interface: AXI4 master compliance for reads (per-ID beat count and RLAST, beats of
  different IDs interleaved and reordered, R registered before any logic, stray RID/BID
  reported), reads always accepted (per-port read queue of TRK_DEPTH entries in RAM), address
  interleave by an XOR fold of all line bits, a per-port write-back buffer (64 entries, data in
  RAM) that answers later reads of its lines and orders writes of one line, a BRESP error
  retried once and reported with the line address; atomic results as a third write intake;
  an I/O PutV's line read from the bridge.
- Far atomics (atomic unit, wired): add, and, or, xor, swap, compare-swap, signed and unsigned
  min and max in 32 and 64 bits at the address's byte lanes, on the freshest line (memory's or
  the owner's forwarded one) after every holder is invalidated, written back through the
  write-back buffer, old line returned; poisoned input gives a poisoned result and no
  computation; one operation per cycle through a pipelined unit; an illegal operation is
  answered RSPH_ERR at the ingress.
- I/O coherence bridge (wired): an AXI4 slave per I/O port (IDs, INCR, WRAP, FIXED as the page
  says, narrow and unaligned transfers, strobes, bursts split into line requests), read-once
  GetV and write-unique PutV flows with merging under a dirty owner's forwarded line, same-ID
  responses in order and different IDs out of order, SLVERR for poisoned data and protocol
  errors reported.
- Register block: APB4 with a handshake crossing whose core side also resets with the APB
  reset; HN_CTRL, HN_MODE, HN_PORTCFGn (mode and class changes refused with PSLVERR while
  enabled or busy, PROTO 3 refused), HN_TMO_*, HN_FLT_EN/STATUS/FATAL/LOG0-2/OVF, HN_ERRINJ,
  HN_ISO, with irq_fault and fault_n. The map is described once in SystemRDL (`rtl/regs/ehn_regmap.rdl`); the C
  header, encodings, IP-XACT and the doc tables are generated from it (`make regs`) and
  checked by `make lint`.
- Safety manager: every fault source with its class (correctable, uncorrectable, fatal by
  HN_FLT_FATAL), records with port, tracker entry and address where the unit has them, the
  first-error log HN_FLT_LOG0-2 and HN_FLT_OVF, irq_fault and fault_n; request, snoop and
  memory timeouts from one time base per kind and three age bits per entry, with error
  completion (RSPH_ERR, a silent owner's line written to memory poisoned, a late answer dropped
  and reported); the requirements' example (a dead snoop target read back as
  {UNCORR, SNP_TMO, port, trk, addr}) is a test; HN_ERRINJ SF_SGL/SF_DBL (a flipped bit of the
  next lookup's code word), CCP_PAR (a parity error on a port's next request) and TMO;
  HN_ISO fences the port's REQ (RSPH_ERR), answers its snoops at the home and completes its
  waiting entries with error (partly: see Known issues).
- Software (`sw/`): driver with the requirements' bring-up, fault-log, injection and isolation
  calls; the bring-up and the register calls are run against the RTL by the reg_driver test
  (ctypes library, hooks served by the cocotb APB agent), and its injection self-test by
  reg_driver_selftest.
- Verification (`doc/test_plan.rst`): pyuvm on cocotb with client agents for both classes
  (Retry and credit, deliberate parity errors), cocotbext-axi memory agents with a 100-cycle
  latency that can interleave and reorder R beats, reorder B and spread latencies and make a
  write visible only at its B; a reference model checking every grant (SWMR, data value,
  evictions, error answers); protocol checkers bound on every port and on the ingress; the
  end of every test checks that the home is idle; simulations run in parallel processes;
  a fault campaign (nine fault kinds, 540 injections in edge-pair and 108 in soc-cluster on
  fixed seeds, each in MESI, MOESI and MESIF under background traffic); AXI masters on every
  I/O port; litmus tests with I/O masters and RC clients (plain accesses, fences where the
  file has them) as threads.
  SPIN checks the rule table exhaustively (`make formal`): the Promela model is generated from
  the same table source as the RTL's table.

## Configurations

| Configuration | N_CCP | N_IOP | N_MEM | TRK_DEPTH | Snoop filter | I/O width |
|---|---|---|---|---|---|---|
| soc-cluster (main) | 8 | 4 | 2 | 128 | 2048 sets x 16 ways (SRAM) | 128 |
| edge-pair | 2 (port 1 RC) | 1 | 1 | 16 | 64 sets x 4 ways (register file) | 64 |

## Set-up on a fresh machine

The machine needs Verilator 5.052, slang, Yosys 0.69 with read_slang, Verible and gcc on PATH;
Python packages are installed into `build/venv` from `dv/requirements.txt`; `spin` is
installed from Debian's packages when missing.

- The main configuration's top-level simulation, printing its METRIC lines:
  `make venv && make test CONFIG=soc-cluster`
- All checks, as CI runs them: `bash .ci/run` (that is `make venv` and
  `make lint elab test formal`); in a fresh clone with an empty HOME it took 52 minutes on an
  8-core machine (top-level simulations of both configurations 32 minutes, of which the
  soc-cluster simulator build 19; unit benches 9; SPIN 7).

One test or seed: `build/venv/bin/python dv/run.py --config edge-pair --test read_miss --seed 3`.

## Measured results

Figures of this revision unless a row says otherwise; soc-cluster and edge-pair as named.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| ar_latency_idle (soc-cluster, edge-pair) | 5 cycles | <= 6 | make test |
| fwd_gets_latency_idle (soc-cluster, edge-pair) | 7 cycles | <= 8 | make test |
| sf_lookup_rate (snoop-filter unit, both sizes) | 1.0 lookups/cycle | >= 1.0 | make test (unit bench) |
| sf_lookup_rate_top (soc-cluster) | 1.0 lookups/cycle | >= 1.0 | make test |
| sf_lookup_rate_top (edge-pair) | 0.378 lookups/cycle (missed) | >= 1.0 | make test |
| read_miss_throughput (soc-cluster, lines alternating memory ports) | 1.001 lines/cycle | >= 0.9 | make test |
| read_miss_throughput_random (soc-cluster) | 0.872 lines/cycle (missed) | >= 0.9 | make test |
| write_back_throughput (soc-cluster, project aim) | 0.889 lines/cycle (missed) | >= 0.9 | make test |
| stalled_client_rate_ratio (worst of RSP, SNP, DAT) | soc-cluster 0.998, edge-pair 0.99 | >= 0.9 | make test |
| dat_stall_stream_rate_ratio | soc-cluster 1.001, edge-pair 0.882 (missed) | >= 0.9 | make test |
| atomic_throughput (atomics to distinct lines, project aim from doc/units/atomic.rst) | soc-cluster 0.1276, edge-pair 0.0332 atomics/cycle | >= 0.1274, >= 0.0319 | make test |
| atomic_unit_line_rate (atomic unit bench) | 1.0 lines/cycle | >= 1.0 | make test (unit bench) |
| iop_write_throughput / iop_read_throughput (soc-cluster, project aim) | 0.668 / 0.247 lines/cycle (missed) | >= 0.9 | make test |
| fault campaign (nine kinds, edge-pair 540 injections; soc-cluster 108) | detected and logged 1.0, contained 1.0, hangs 0 in every kind that ran (fault_mem_tmo fails its late-answer check, below) | 1.0, 1.0, 0 | make test |
| make formal (SPIN, MESI/MOESI/MESIF, one line and eviction bounds) | pass, 6 of 6 searches complete (previous revision; the rule table is unchanged) | no violation | make formal |
| synth_wns_wc / synth_hold_wns_bc (edge-pair, before placement) | +377.2 / -2.0 ps (hold missed) | >= 0 | make synth CONFIG=edge-pair |

The edge-pair synthesis is of this revision: 326,371 cells (17 fakeregfile_64x64) flat, of
which direct transfer 130,117 (its entry-indexed line parks are flops at TRK_DEPTH 16), the
memory interface 64,457, the I/O bridge 45,466 and the atomic unit 36,164 (hierarchical
count); the worst hold paths are write-back-buffer registers straight into the register-file
macros' data pins. soc-cluster was not synthesized for this revision. Timing is before
placement: no wire load, ideal clocks; layout (make pnr) is not built yet.

## Known issues

Each line is a failing test, a missed target or a feature not yet built. A failing test listed
here as "test `<config>::<name>`" does not fail `make test`; any other failure does.

Failing tests:
- test `edge-pair::fault_mem_tmo`: a memory timeout is detected, logged and answered RSPH_ERR, but the late R that follows is dropped by direct transfer without a MEM_RESP report, so HN_FLT_STATUS.MEM_RESP and HN_FLT_OVF stay clear (doc/units/safety.rst, Timeouts)
- test `soc-cluster::fault_mem_tmo`: same reason
- test `edge-pair::safety_tmo_race`: when the owner's forwarded line arrives one or two cycles before the snoop-timeout report, the requester can get the DATA and then RSPH_ERR, and the late answer is not reported CCP_ILLEGAL (the tracker's error completion and direct transfer's delivery do not decide as one)
- test `edge-pair::safety_isolation`: reads of an isolated port that are outstanding when HN_ISO is written get neither their DATA (direct transfer discards the isolated port's lines) nor RSPH_ERR; the lines the port owned are not poisoned in memory (not built)
- test `soc-cluster::safety_tmo_race`: same reason as edge-pair::safety_tmo_race
- test `soc-cluster::safety_isolation`: same reason as edge-pair::safety_isolation
- test `soc-cluster::many_lines_mesif`: two ports held the line in F at one grant (row GS13 sent no Fwd-GetS to the forwarder); by reasoning, not traced: a GetS that looks up between a victim way's marking and its EVICT's admission is served from the busy way as from DIR_S (a busy way made from DIR_F does not keep its forwarder, Weaknesses below), so the requester becomes a second F until the EVICT invalidates both; this revision's timing exposed it in soc-cluster only
- test `soc-cluster::reset_traffic`: the test's own check that the reset found a line held or a request outstanding failed with this revision's timing (nothing was revisited after the reset); not traced
- test `soc-cluster::read_miss_throughput_random`: 0.872 lines/cycle against 0.9 (0.795 before this revision; 1.001 with lines alternating memory ports): not traced
- test `soc-cluster::write_back_throughput`: 0.889 lines/cycle against the project's aim of 0.9; by reasoning, not measured: each port keeps at most CCP_WD_SLOTS = 2 writes with data in flight, and a PutM's round trip from REQ to PUT_ACK is about 18 cycles
- test `edge-pair::dat_stall_stream`: 0.882 against 0.9; by reasoning, not measured: the stopped requester's reads hold 4 of edge-pair's 14 request entries, so the streaming port has fewer entries than in its baseline; direct transfer holds no other requester's line behind it
- test `edge-pair::sf_lookup_rate_top`: 0.378 lookups/cycle with one MESI-class port releasing its lines: the single port's PutE stream is limited by admission and response turnaround; soc-cluster meets 1.0
- test `soc-cluster::dir_error_mesif`: the test's construction check fails: its case S line is held in F in MESIF (the test does not yet arrange a plain S holder in MESIF); the other cases are not reached
- test `soc-cluster::deep_outstanding`: reads of ports 2, 3, 6 and 7 took 711 to 715 cycles against the test's starvation bounds of 548 to 667; reads, writes and responses are now chosen round-robin instead of oldest-first, and the bound was derived for the earlier reserves
- test `soc-cluster::iob_throughput`: iop_write_throughput 0.668 and iop_read_throughput 0.247 lines/cycle against the project's aim of 0.9 (the bridge's read slots and the one GetV line request per cycle of the merged I/O ports are the suspects; not traced)
- test `unit-tracker-16::tb_sf_full_rd_need`: the bench expects the superseded statement (re-lookup with lk_spec_rd_o = 1 and no second read); doc/units/tracker.rst now says, as doc/protocol.rst does, that a queued speculative read is issued and its data dropped and that the entry looks up again after its rd_done with lk_spec_rd_o = 0
- test `unit-tracker-128::tb_sf_full_rd_need`: same reason

Missed targets (also listed above as failing tests where a test checks them):
read_miss_throughput_random in soc-cluster (0.872 against 0.9); dat_stall_stream_rate_ratio
in edge-pair (0.882 against 0.9); sf_lookup_rate_top in edge-pair (0.378 against 1.0); hold
before placement in edge-pair (-2.0 ps at BC, write-back-buffer registers into the register-file
macros); the project's write-back aim (0.889 against 0.9); the project's I/O bandwidth aims (iob_throughput); direct transfer at
115,855 cells at soc-cluster parameters against the aim of at most half its earlier 147,490
(73,745), by a unit synthesis before placement.

Features not yet built:
- Port isolation: the lines an isolated port owned are not poisoned in memory (the sweep is
  specified in doc/units/snoop_filter.rst), and its reads outstanding when HN_ISO is set are
  not answered; leaving isolation is documented (after the port's reset) but not tested.
- Safety: the late R of a timed-out read is not reported; the DIR_STATE source has no event
  (no unit raises it); the FLT_IOP_PROTO record's port field is zero; CCP_PAR injection
  applies only to REQ messages; the fault campaign prints its figures per fault kind
  (`fault_injections_<kind>` and so on), with no single total line, and does not inject
  IOP_PROTO, DIR_STATE, BRESP errors or HN_CTRL.ISO_AUTO, nor from an I/O port.
- I/O bridge: the full-line PutV flag is not taken (a full-line I/O write is merged like a
  partial one); I/O requests are not counted by the ingress's admission, so many of them can
  fill the request entries and hold off coherent admissions until they free (nothing is lost);
  a stray COMP, ERR or DATA for an I/O slot is ignored and not reported; DECERR cannot occur
  (ehn_top sets IOP_ADDR_W = PA_W); the I/O ports have been run in MESI only in edge-pair (the
  I/O tests run in soc-cluster as listed above).
- Tracker: no skid register at the request input (in_ready_o still depends on lk_ready_i in
  the same cycle), and the wake logic still decodes every entry's next pointer; the tracker's
  ASAP7 figure at TRK_DEPTH 128 after the rework was not obtained (its unit synthesis did not
  finish).
- Synthesis: soc-cluster was not re-synthesized after this revision's changes (the run
  started on the previous revision was stopped unfinished); make pnr is not built.
- Full-rate eviction: a request that evicts waits for its victim's Inv/recall round trip and
  a way-free event and then looks up again (three lookups per evicting miss), so streams far
  beyond the filter's capacity run below one line per cycle; the victim reserve is now 4
  entries in soc-cluster (sized for progress), which also bounds eviction bandwidth.

Weaknesses:
- A busy way made from DIR_F is matched as DIR_S: the MESIF forwarder is not kept while the
  line waits for its EVICT (keeping it needs a ninth state code).
- Directory-error recovery recalls only a Put's sender; a dirty owner elsewhere is invalidated
  and its data lost (reported by the fault event). A poisoned way found on a hit held another
  line whose holders stay unknown; with no victim entry free the way stays poisoned until a
  later lookup of the set recovers it. SF_SGL/SF_DBL injection flips bits of the PLRU code
  word (so the detector reports it and no way's holders are lost), not of a way.
- After a snoop timeout or isolation the entry's snoop may still be queued at the silent port;
  the snoop's hid carries no generation, so a late answer after the entry is reused can be
  counted for the new transaction. Each entry that forwards to an isolated port logs its own
  SNP_TMO (HN_FLT_OVF is set when there are several). An SNP timeout also poisons memory for
  a silent clean MESIF forwarder, whose memory copy was still good.
- A memory timeout before the action whose DATA then comes from an owner is not answered
  RSPH_ERR; a timeout after a line reached its destination slot still delivers it (DATA then
  RSPH_ERR, the same cause as safety_tmo_race).
- An isolated port's RSPH_ERR answers wait for that port's response credits, so a client that
  has stopped taking RSP keeps its entries, and the lines they hold, until reset.
- A late atomic done can end the wait of a newly allocated ATOMIC in the same entry; an
  ATOMIC answered RSPH_ERR after its action (a timeout) has its write-data slot released by
  the atomic unit only if the unit received its line. The atomic unit's output buffer and
  direct transfer's old-line register are shared by all requesters, so one requester that
  stops taking DAT stalls atomics on every port.
- Reads, writes and responses are chosen round-robin, not oldest-first: no starvation, but
  allocation order is not kept (deep_outstanding above).
- A REQ with bad parity in its opcode field can leave the port waiting for write data that
  never comes, or leave a line discarded only at the port's next request with data; one with a
  corrupt txnid gets an ERR for the wrong txnid. A completed write-data line that matches no
  request holds its slot until the port's next request with data reaches the queue head.
- A tracker entry freed while requests wait for credits stays idle about eight cycles before
  the credited resend arrives.
- Every read goes to memory, also for a line wholly in the write-back buffer (the buffered
  bytes replace the memory data); a write abandoned after its retry leaves memory's copy of the
  line unknown (a fault event says so); a write waiting for an older write of the same line
  stalls its port's later writes.
- A core reset without the APB reset during an access executes that access once more on the
  reset register file. The SDC's reset-input exception was not run at ehn_top.
- The snoop-filter unit bench's storage-layout model changed with the store and has not been
  reviewed independently of the store's design; its ECC tests cannot find rows at sizes other
  than the shipped two.
- The SPIN bound is two MESI-class clients and one RC client with one or two lines; a search
  with three MESI-class clients did not finish; partial-line writes, poison, error responses,
  Retry, timeouts and the I/O bridge are not modelled.
- The table of deliberate test bugs in doc/test_plan.rst quotes RTL lines that later revisions
  rewrote; those rows are not re-drawn or re-run.
- The RC litmus model performs an RC thread's loads in program order (as the agent does),
  which is stronger than the weakest release consistency.
- Timing of this revision's new logic (safety record stage, snoop queues and relay credits,
  direct-transfer parks, atomic unit, I/O bridge at the top level) has not been measured in
  ASAP7 at the top level; direct transfer alone: WNS +98.2 ps (WC) and hold -42.8 ps (BC,
  input ports to the line RAMs) before placement.
