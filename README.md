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
  request by txnid (four write-data slots per port); a request dropped for bad parity, an
  illegal opcode or credit misuse is answered with the error response (RSPH_ERR); per-port
  fault outputs. A port that holds its reserve and has freed no entry for 511 cycles gets no
  Get-class pool credit while a port that is not stalled waits for one.
- Ingress recovery without a block reset (doc/units/ingress.rst, Recovery): a queued request
  whose data, a line whose request, or an open line whose second beat has not come within
  2 to 3 periods of HN_TMO_ING.PERIOD is retired (RSPH_ERR where an intact txnid is known,
  a CCP_TMO event per port); credits unused for 2 to 3 periods are reclaimed; isolation or a
  per-port soft reset clears the port's queue, lines, credits and retried requests and
  answers the queued requests RSPH_ERR; only ports that can take a credit hold off the other
  ports' pool admissions; per-port credit status and an ingress idle output. Misaligned
  atomics are answered RSPH_ERR at the ingress (CCP_ILLEGAL). HN_TMO_ING sets the period,
  HN_PORTRST a port's soft reset, HN_CRD_STATUS shows the credit status, and the ingress
  raises CCP_TMO in the safety manager.
- Per-port home-to-client response queues (tracker responses, relays, RETRY/CREDIT/ERR), with
  response credits in the tracker so one client that stops taking RSP holds only its own;
  the home ID is 0 in every response but GRANT. No INV_ACK follows the RSPH_ERR that closed
  its request, whatever answered it RSPH_ERR: a tracker RSPH_ERR leaves after the relays
  queued before it, and the snoop unit drops an entry's relays once its answer is RSPH_ERR.
- Transaction tracker (up to 128 entries): address CAM, per-line wait chains in arrival order,
  out-of-order free; age classes (four, three bits per entry) for every selection (wake, read,
  write, response): the oldest requesting class first, round robin within a class; one chain
  wake per cycle; speculative memory read issued before the directory answers; reserved
  victim entries (max(2, TRK_DEPTH/32)); COMP_ACK checked against the requester port;
  registered free choice and completion, one-hot AND-OR field selects. A snoop or memory
  timeout answers RSPH_ERR only a request whose answer needed what timed out (memory's data,
  the forward target's line, a write): a GRANT (GM6) and a DATA from an owner or from memory
  go out as the row gives them, a missing Inv-Ack relayed as given. An error completion
  repairs the directory before the entry frees: one or two lookups
  of its own (RmvI, RmvS: doc/protocol.rst, Error completion repair) take the requester that
  was answered RSPH_ERR out of the way (a GetM from S keeps S) and the silent forward target
  with it, so later reads of the line are served from memory; no RSPH_ERR follows a line
  already committed to the requester (a missing Inv-Ack of another port is relayed).
- Snoop filter: set-associative, each way stored as a tag word {valid, tag} and a state word
  with their own SECDED, pseudo-LRU, read-modify-write bypass, one lookup per cycle, cleared
  at reset, background scrubber. Storage chosen from its size: a 1R1W register file up to 256
  sets (edge-pair: four fakeregfile_64x64), one-port banks with one shared write-buffer drain
  above (soc-cluster: 32 fakeram7_256x256).
- Back-invalidation on eviction: a miss in a full set marks an eligible victim way busy, the
  victim line gets a tracker entry through the address CAM, its EVICT lookup sends Inv to the
  holders and a recall to a dirty owner (written to memory) and empties the way; the waiting
  request is woken by the way-free event and looks up once more. No lookup loops while it
  waits. A busy way made from a MESIF forwarder keeps it (code 7 is DIR_BF in MESIF and DIR_BO
  elsewhere), so a GetS that meets it before its EVICT is forwarded, not made a second F.
- Directory-error recovery on the way's own line: a way whose state word is lost or holds a
  code the mode lacks (DIR_STATE) but whose tag word is good is rewritten as a recovery way of
  its own line, and its victim entry recalls (Fwd-GetM) every MESI-class port in turn, so a
  dirty copy reaches memory and every other copy is dropped; the requester of that line is
  answered RSPH_ERR (a Put's data released: the recall takes it), others look up again. A way
  whose tag word is lost fences its set (misses answered RSPH_ERR, hits served) and raises
  DIR_TAG; a software clear input empties such a way. The directory fault event names the set,
  the way and the way's own line.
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
  reported. A forwarded line is taken only from the forward's target port and only as the
  answer of the entry's current snoop: the snoop unit counts the unanswered snoops of a
  timed-out or isolated collection per entry and port and counts the port's next answers off
  against them (dropped and reported CCP_ILLEGAL). An ATOMIC's line (memory's or the owner's)
  reaches the atomic unit only once the entry's snoop collection has finished, so its DATA
  and its write-back follow every holder's Inv-Ack. A snoop timeout of a clean MESIF
  forwarder leaves memory as it was (only a silent owner's line is written poisoned).
- Memory interface: AXI4 master compliance for reads (per-ID beat count and RLAST, beats of
  different IDs interleaved and reordered, R registered before any logic, stray RID/BID
  reported), reads always accepted (per-port read queue of TRK_DEPTH entries in RAM), address
  interleave by an XOR fold of all line bits, a per-port write-back buffer (64 entries, data in
  RAM) that answers later reads of its lines and orders writes of one line, a BRESP error
  retried once and reported with the line address; atomic results as a third write intake;
  an I/O PutV's line read from the bridge. A write ended by the write timeout keeps its
  place in its AWID's B order (a count of late B responses owed per AWID), so its late B is
  dropped and reported, never taken by a younger write; a write lost after its retry moves
  its line to a lost-line record (16 lines a port) whose reads are poisoned until the line is
  written again, and frees its buffer entry; a port's write room is given to the tracker's
  write selection, so a write to a full memory port does not hold the other ports' writes.
- Far atomics (atomic unit, wired): add, and, or, xor, swap, compare-swap, signed and unsigned
  min and max in 32 and 64 bits at the address's byte lanes, on the freshest line (memory's or
  the owner's forwarded one) after every holder is invalidated, written back through the
  write-back buffer, old line returned; poisoned input gives a poisoned result and no
  computation; one operation per cycle through a pipelined unit; an illegal operation is
  answered RSPH_ERR at the ingress.
- I/O coherence bridge (wired): an AXI4 slave per I/O port (IDs, INCR, WRAP, FIXED as the page
  says, narrow and unaligned transfers, strobes, bursts split into line requests), read-once
  GetV and write-unique PutV flows with merging under a dirty owner's forwarded line (a
  full-line write skips the merge: the owner's line is dropped), same-ID responses in order and
  different IDs out of order, 32 read and 16 write bursts outstanding per port, a W queue that
  takes write data before its burst's address is decoded, SLVERR for poisoned data, DECERR
  for an address at or above 2^PA_W (IOP_ADDR_W wider than PA_W), protocol errors and stray
  responses for an I/O slot reported with the I/O port.
- Register block: APB4 with a four-phase request/response crossing (``ehn_cdc_rr``) in which
  each domain resets alone and no reset reaches the other domain's flops: only single-bit
  levels cross through synchronizers (request, acknowledge, each side's up flag and the reset
  handshakes' levels); the APB side answers an access PSLVERR with PRDATA 0 when it sees the
  core side down, and the core side comes up only after the APB side has seen its reset, so an
  access is executed at most once and never after a core reset, and no access gets another's
  response (doc/units/register_block.rst, What each reset alone does, for the rows as built,
  and Known weaknesses for the clock ratio they need); HN_CTRL, HN_MODE, HN_PORTCFGn (mode
  and class changes refused with PSLVERR while enabled or not idle, PROTO 3 refused),
  HN_STATUS with per-unit occupancy fields and SWEEP_BUSY, HN_CRD_STATUS, HN_TMO_*,
  HN_FLT_EN/STATUS/FATAL/LOG0-2/OVF (with per-source LOST), HN_FLT_CNT0-3, HN_ERRINJ,
  HN_ERRINJ1, HN_ISO (write 1 to set), HN_ISO_CLR (write 1 to release, refused while the
  isolation sweep runs),
  HN_ISO_SWEEP, HN_TMO_ING (the ingress's time base), HN_PORTRST (per-port soft reset of the
  ingress), HN_SF_CLR (software clear of a snoop-filter way, BUSY), with irq_fault and
  fault_n; register-map revision 2.0. The map is described once in SystemRDL (`rtl/regs/ehn_regmap.rdl`); the C
  header, encodings, IP-XACT and the doc tables are generated from it (`make regs`) and
  checked by `make lint`.
- Safety manager: every fault source with its class (correctable, uncorrectable, fatal by
  HN_FLT_FATAL), records with port, tracker entry and address where the unit has them, the
  first-error log HN_FLT_LOG0-2 and HN_FLT_OVF, per-source event counts (HN_FLT_CNTn) and
  lost flags (HN_FLT_OVF.LOST) so that no event of a cycle goes without trace, automatic
  isolation of every port named in a cycle (not only the logged one), twelve sources (CCP_TMO
  raised by the ingress, DIR_TAG by the snoop filter), irq_fault and fault_n; request,
  snoop and memory timeouts from one time base per kind (step HN_TMO/8: due no later than
  HN_TMO + HN_TMO/8 + 9 cycles) and four age bits per entry, reported in the order their
  picks were made (not by kind), with error
  completion (RSPH_ERR, a silent owner's line written to memory poisoned, a late answer dropped
  and reported); the requirements' example (a dead snoop target read back as
  {UNCORR, SNP_TMO, port, trk, addr}) is a test; HN_ERRINJ with HN_ERRINJ1 at every
  detector: SF_SGL/SF_DBL (one or two flipped bits of a chosen way's sharer bits, state bits
  or tag word on the next lookup),
  CCP_PAR on a chosen link (REQ, RSP, DAT, snoop answers), TMO of a chosen kind (request,
  snoop, memory) on the lowest waiting or a chosen entry, MEM_RESP (SLVERR on a memory
  port's next R beat), IOP_PROTO (an I/O port's next read taken as exclusive) and DIR_STATE
  (the next owned hit checked as if its owner held no copy), each with a driver self-test;
  HN_ISO (set only by a write of 1 or by hardware; released only by HN_ISO_CLR) fences the
  port's REQ (RSPH_ERR), answers its snoops at the home, answers every
  outstanding request of the port exactly once (RSPH_ERR in place of a DATA not yet offered;
  a line already on the port's DAT link completes under the link's rules and is the answer),
  sends its responses and the Inv-Acks relayed to it while its client takes RSP and drops
  both once the port has returned no credit for 256 cycles, and sweeps the snoop filter: every line
  the port owns is recalled through the victim path and written to memory poisoned, and the
  port is taken out of every other way that names it (sharer bit, MESIF forwarder). A timeout and a line's
  delivery decide as one: a read's memory timer stops once its last beat has arrived at
  direct transfer, and a forwarded line decided restarts the entry's snoop timer, so a
  timeout report either wins (line dropped, RSPH_ERR, a late forwarded answer reported
  CCP_ILLEGAL and a dirty one written poisoned) or is cancelled; a line is committed (no
  RSPH_ERR after it) only when its destination takes it (a forwarded line when it is decided:
  it is then taken or parked), and at an isolation only a DATA already offered on the port's
  DAT link is the request's answer. The
  late R or B of a timed-out read or write is reported MEM_RESP with its entry and line.
  DIR_STATE is raised for a way whose owner field names no coherent port.
- Software (`sw/`): driver with the requirements' bring-up, fault-log, injection and isolation
  calls; the bring-up and the register calls are run against the RTL by the reg_driver test
  (ctypes library, hooks served by the cocotb APB agent), and its injection self-test by
  reg_driver_selftest. Each self-test (``ehn_selftest``: SF_SGL, SF_DBL, CCP_PAR, TMO) says
  what traffic it needs and which class it raises, and clears and restores the source's
  HN_FLT_FATAL bit so that it never pulls fault_n low; the log is taken and re-armed without
  losing a fault (``ehn_fault_log_take``); isolation is set and released without a
  read-modify-write, and leaving it waits for the isolation sweep.
- Verification (`doc/test_plan.rst`): pyuvm on cocotb with client agents for both classes
  (Retry and credit, deliberate parity errors), cocotbext-axi memory agents with a 100-cycle
  latency that can interleave and reorder R beats, reorder B and spread latencies and make a
  write visible only at its B; a reference model checking every grant (SWMR, data value,
  evictions, error answers); protocol checkers bound on every port and on the ingress; the
  end of every test checks that the home is idle (HN_STATUS occupancy fields, HN_CRD_STATUS,
  the links) and that HN_FLT_STATUS, irq_fault and fault_n show exactly the faults the test
  declares (none for a traffic test); simulations run in parallel processes;
  a fault campaign (thirteen fault kinds, 780 injections in edge-pair and 156 in soc-cluster
  on fixed seeds, each in MESI, MOESI and MESIF under background traffic, with the totals as
  `fault_injections`, `fault_detected_frac`, `fault_contained_frac` and `fault_hangs`); AXI
  masters on every I/O port, the I/O tests in all three modes; litmus tests with I/O masters
  and RC clients as threads, the RC outcomes allowed by release consistency (plain accesses
  reordered between fences); a read-miss stream far beyond the filter's ways
  (read_miss_throughput_evict).
  SPIN checks the rule table exhaustively (`make formal`): the Promela model is generated from
  the same table source as the RTL's table, and every row a search never matches must be
  listed with its reason (dv/formal/protocol/unmatched_rows.txt). `make formal` also proves
  small control blocks with SymbiYosys (round-robin and weighted arbiters, FIFOs, the skid
  buffer, the ingress credit counters with their reserve and no-starvation properties, each
  property with a cover point; the RSP output's order of an RSPH_ERR behind the relays queued
  before it, as SVA in a Verilator bench of its own), the others' properties bound as SVA in
  every simulation, all
  jobs in parallel (FORMAL_JOBS, default the machine's cores); `make coverage`
  reports line, branch and cover-point coverage from the coverage build that `make test`
  runs; `make mutants` runs 30 deliberate test bugs (one-line faults on a copy of the RTL,
  doc/test_plan.rst) against their tests.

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
- All checks, as CI runs them: `bash .ci/run`: `make venv`, then at once `make -j4 lint
  elab`, `make formal` (its searches and proofs in one pool, FORMAL_JOBS at a time, longest
  first by dv/formal/durations.json) and `make test MUTANTS=edge-pair` (the top-level tests of
  both configurations, the unit benches and the deliberate test bugs in one pool of
  simulations, every simulator built at once), then `make coverage` and `make mutants` (both
  judge what `make test` left); lint, elab and formal write build/ci-*.log, printed whole at
  the end, with each phase's wall-clock time; make test and make lint elab run at nice 10, so
  that the proofs, which have time limits, get their cores. The last timed run was made on
  2026-12-21 on this revision, in a fresh clone with an empty HOME and an empty compiler cache,
  on 8 cores with no other build of this project running: 3,461 s (target 30 minutes: missed;
  the previous revision's run took 1,798 s): make venv 25 s, make test 3,425 s (the unit
  benches built in 229 to 607 s, the mutant copy 743 s, edge-pair with coverage 792 s,
  soc-cluster 1,403 s; then 172 top-level tests in each configuration, 120 unit-bench cases
  and 30 deliberate test bugs, 404 simulations in one pool of 8), lint and elab 784 s and
  make formal 857 s beside it, make coverage 11 s and make mutants 0 s; no failure line (CPU
  time and the exit status were not recorded). An earlier run of this tree without the nice
  levels failed: two block proofs (cdc_rr_r4, cdc_rr_core1_r4) reached their 900 s limit
  beside the simulations. The top-level
  simulators are built without cocotb's blanket --public-flat-rw (dv/tb/ehn_tb_public.vlt),
  the unit benches with only their HDL top visible (but the snoop filter's, whose ECC tests
  search its RAM arrays), and dv/tests/top/durations.json starts the longest simulations
  first. The simulation CPU is mostly the Verilator model's (the testbench's Python is at
  most about a third of it) and edge-pair's line coverage, which about doubles it. A two-core run was not made (target 100).

One test or seed: `build/venv/bin/python dv/run.py --config edge-pair --test read_miss --seed 3`.

## Measured results

Figures of this revision unless a row says otherwise; soc-cluster and edge-pair as named.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| ar_latency_idle (a coherent GetS: REQ handshake to memory ARVALID) | soc-cluster 5, edge-pair 5 cycles | <= 6 | make test |
| iop_ar_latency_idle (a 64-byte I/O read: AXI AR handshake to memory ARVALID) | soc-cluster 9, edge-pair 9 cycles (missed) | <= 6 | make test |
| fwd_gets_latency_idle | soc-cluster 7, edge-pair 7 cycles | <= 8 | make test |
| sf_lookup_rate (snoop-filter unit, both sizes) | 1.0 lookups/cycle | >= 1.0 | make test (unit bench) |
| sf_lookup_rate_top | soc-cluster 1.0, edge-pair 0.378 (missed) lookups/cycle | >= 1.0 | make test |
| read_miss_throughput (soc-cluster, lines alternating memory ports) | 1.001 lines/cycle | >= 0.9 | make test |
| read_miss_throughput_random (soc-cluster) | 0.873 (missed) lines/cycle | >= 0.9 | make test |
| read_miss_throughput_evict (soc-cluster, footprint far beyond the ways) | 0.173 (missed; 0.031 on the previous revision) lines/cycle | >= 0.9 | make test |
| stalled_client_evict_ratio (evicting streams, one client holding its snoop answers) | soc-cluster 0.148 (missed), edge-pair 1.01 (its only other port is RC) | >= 0.9 | make test |
| stalled_client_rate_ratio of stalled_client_kinds (reads, forwarded lines, atomics) | soc-cluster 0.0 (atomics; reads 1.001, forwarded 1.000), edge-pair 0.0 (atomics; reads 0.976, forwarded 0.681) (missed) | >= 0.9 | make test |
| hot_line_write_throughput (project aim) | soc-cluster 0.966, edge-pair 1.006 | >= 0.9 | make test |
| write_back_throughput (soc-cluster, project aim) | 1.001 lines/cycle | >= 0.9 | make test |
| stalled_client_rate_ratio (worst of RSP, SNP, DAT) | soc-cluster 1.007, edge-pair 0.99 | >= 0.9 | make test |
| dat_stall_stream_rate_ratio | soc-cluster 1.001, edge-pair 0.976 | >= 0.9 | make test |
| atomic_throughput (atomics to distinct lines, project aim from doc/units/atomic.rst, four write-data slots) | soc-cluster 0.2467 (missed), edge-pair 0.064 atomics/cycle | >= 0.2549, >= 0.0637 | make test |
| atomic_unit_line_rate (atomic unit bench) | 1.0 lines/cycle | >= 1.0 | make test (unit bench) |
| iop_write_throughput / iop_read_throughput (soc-cluster, project aim) | 1.0 / 0.9951 lines/cycle | >= 0.9 | make test |
| iop_read_throughput_single_id (16-beat single-ID bursts, I/O bridge page's aim) | soc-cluster 0.6964, edge-pair 0.1054 (missed) | >= 0.9, >= 0.1125 | make test |
| fault campaign totals (13 kinds plus the 10 register-injection kinds; edge-pair 780 injections, soc-cluster 156) | fault_injections 936, fault_detected_frac 1.0 in soc-cluster and 0.965 in edge-pair (ISO_AUTO, listed), fault_contained_frac 1.0, fault_hangs 0 | >= 500, 1.0, 1.0, 0 | make test |
| make formal: SPIN (MESI/MOESI/MESIF, one line and eviction bounds) | pass, 6 of 6 searches complete, every row never matched listed with its reason | no violation | make formal |
| make formal: block proofs (SymbiYosys) | 20 of 20 tasks pass (arbiters, FIFOs, skid; credit counters at 14 and 6 entries by k-induction, their cover task; the register block's crossing: nine tasks; the RSP output's RSPH_ERR behind the relays queued before it) | all proved | make formal |
| coverage_line / coverage_branch (edge-pair) | 92.6 % / 98.9 % of Verilator's points in rtl/ | >= 90 % | make coverage |
| cover_points_hit (edge-pair) | 47 of 48 (listed) | 48 | make coverage |
| pnr_wns_wc / pnr_hold_wns_bc / pnr_drc (edge-pair, one unit laid out: u_ccp_rsp_in of the revision's start; u_snp and u_trk stopped in detailed routing, the others not run) | +1,072.9 ps / +4.2 ps / 0 | >= 0, >= 0, 0 for every unit | make pnr |
| synth_wns_wc / synth_hold_wns_bc (edge-pair, before placement, previous revision) | +377.2 / -2.0 ps (hold missed) | >= 0 | make synth CONFIG=edge-pair |

The edge-pair synthesis is of the previous revision: 326,371 cells (17 fakeregfile_64x64) flat, of
which direct transfer 130,117 (its entry-indexed line parks are flops at TRK_DEPTH 16), the
memory interface 64,457, the I/O bridge 45,466 and the atomic unit 36,164 (hierarchical
count); the worst hold paths are write-back-buffer registers straight into the register-file
macros' data pins. Neither configuration was synthesized whole for this revision (unit runs: the
tracker at TRK_DEPTH 128, 107,926 cells; direct transfer, 118,942 at soc-cluster parameters and
129,972 at edge-pair's; doc/synthesis.rst). Timing is before
placement: no wire load, ideal clocks; layout: make pnr (doc/synthesis.rst, Layout; one unit laid out so far).

## Known issues

Each line is a failing test, a missed target or a feature not yet built. A line in one of the
three forms below excuses one failure, and only that one; `dv/known_issues.py` reads them for
every gate (`make test`, its unit benches, `make coverage`, `make mutants`, the block proofs of
`make formal`):

- ``test `<config>::<name>`: fails with "<text>": <reason>``: every failure the test reports
  holds the text (or one of the texts, `"A" or "B"`);
- ``test `<config>::<name>`: misses `<metric>` at <value>: <reason>``: its only failure is
  that metric's check, at no worse a value;
- ``metric `<name>` in `<config>` at <value>: <reason>``: the figure misses its target by no
  more than the value.

Any other failure of a listed test, a worse figure, and a listed test or figure that passes
(its line must then go) fail the target. The other lines below (missed targets in prose,
features not built, weaknesses) excuse nothing.

Failing tests and missed figures (texts and figures from the runs of this revision, edge-pair
and soc-cluster, named in Set-up below):
- test `edge-pair::fault_iso_auto`: fails with "HN_FLT_STATUS 0x21: sources the injection does not raise" or "HN_FLT_STATUS 0x21 after the fenced request: a source other than CCP_PARITY": 27 of its injections (54 errors, two checks each); the automatic isolation of the faulty port starts the snoop filter's isolation sweep, whose recalls of the lines the port owns complete by snoop timeout and log SNP_TMO (doc/units/snoop_filter.rst, Isolation sweep); the test expects CCP_PARITY alone in HN_FLT_STATUS after the fenced request
- test `soc-cluster::read_miss_throughput_evict`: misses `read_miss_throughput_evict` at 0.173: read-miss streams on a footprint far beyond the ways of their sets (0.031 before one waiter was woken per full-set event): each evicting miss still takes three lookups and waits for its victim's Inv round trip, with at most TRK_VIC_RES victims in flight (install in the same update, doc/protocol.rst, Full-rate eviction, is specified and not built)
- test `soc-cluster::stalled_client_evict`: misses `stalled_client_evict_ratio` at 0.148: the other ports' evicting streams fall from 0.162 to 0.024 lines/cycle while port 0 holds its snoop answers: the victim entries (TRK_VIC_RES) are shared by every port, so one client that does not answer its victims' Inv holds them all until its snoop timeout (a victim buffer with a per-port share is specified work of full-rate eviction, not built)
- test `edge-pair::ingress_client_reset`: fails with "port 0's rate after port 1's client reset: 0.8": from the RC client's reset until its credit accounting is back at zero the MESI-class port's rate is 0.818 of its baseline (0.9 is the port-independence aim the test borrows from stalled_client): the reset client's unused credits (up to CRD_OUT_MAX = 4 of edge-pair's 14 request entries) stay counted as taken for 2P to 3P cycles of HN_TMO_ING until the window reclaims them (0.976 after the recovery)
- test `soc-cluster::ingress_client_reset`: fails with "the test needs an RC port and a MESI-class port": soc-cluster has no RC port (CCP_RC_MASK 0), so the test cannot run there
- test `edge-pair::atomic_dir_o_sharer`: fails with "skipped:": the case (a sharer's ATOMIC on a DIR_O line in MOESI, row AT3) needs two MESI-class ports and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::tmo_holder_snp_mesi`: fails with "skipped:": the case (a requester answered RSPH_ERR by a snoop timeout is no holder afterwards, MESI) needs two MESI-class ports, the silent owner and a MESI-class requester (an RC requester is never recorded as a holder), and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::tmo_holder_snp_moesi`: fails with "skipped:": the case (a requester answered RSPH_ERR by a snoop timeout is no holder afterwards, MOESI) needs two MESI-class ports, the silent owner and a MESI-class requester (an RC requester is never recorded as a holder), and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::tmo_holder_snp_mesif`: fails with "skipped:": the case (a requester answered RSPH_ERR by a snoop timeout is no holder afterwards, MESIF) needs two MESI-class ports, the silent owner and a MESI-class requester (an RC requester is never recorded as a holder), and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::snp_tmo_inv_after_data`: fails with "skipped:": the case (a GetM served by an O owner's line while an S sharer's Inv-Ack times out is answered once) needs three MESI-class ports and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::atomic_o_sharer_tmo`: fails with "skipped:": the case (an ATOMIC of a DIR_O line whose owner answers while a sharer's Inv-Ack times out, row AT3) needs three MESI-class ports (owner, silent sharer, requester) and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::err_grant_mem_moesi`: fails with "skipped:": the case (the O owner's GetM, row GM6, keeps its GRANT M at a memory timeout of its speculative read) needs two MESI-class ports, the O owner and a sharer, and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::err_grant_mem_early_moesi`: fails with "skipped:": the case (the O owner's GetM, row GM6, keeps its GRANT M at a memory timeout of HN_TMO_MEM 1, which may come before the lookup's action) needs two MESI-class ports, the O owner and a sharer, and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::err_grant_snp_moesi`: fails with "skipped:": the case (the O owner's GetM, row GM6, keeps its GRANT M at a snoop timeout of a silent sharer's Inv) needs two MESI-class ports, the O owner and the silent sharer, and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::err_grant_snp_late_moesi`: fails with "skipped:": the case (the O owner's GetM, row GM6, keeps its GRANT M at a snoop timeout of a sharer's Inv, and the sharer's late INV_ACK is dropped and reported) needs two MESI-class ports, the O owner and the late sharer, and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::iop_ar_latency_idle`: misses `iop_ar_latency_idle` at 9: the requirements' 6 cycles from a request's arrival at an idle home to the memory AR channel, measured for a 64-byte I/O read from the I/O port's AR handshake to ARVALID on the memory port: the I/O bridge alone takes 5 cycles (skid register, decoded burst, first piece, GetV queue: doc/units/iobridge.rst, Latency) before the ingress, the tracker and its speculative read take the path a coherent GetS takes (ar_latency_idle 5); no attempt at the figure in this revision
- test `soc-cluster::iop_ar_latency_idle`: misses `iop_ar_latency_idle` at 9: as in edge-pair
- test `edge-pair::sf_lookup_rate_top`: misses `sf_lookup_rate_top` at 0.378: lookups/cycle against 1.0 with one MESI-class port releasing its lines: the single port's PutE stream is limited by admission and response turnaround; soc-cluster meets 1.0
- test `soc-cluster::deep_outstanding`: fails with "port 2: a read took" or "port 3: a read took" or "port 6: a read took" or "port 7: a read took": reads of ports 2, 3 and 6 took 689 to 703 cycles against the test's starvation bounds of 548 to 667; by reasoning, not traced: each line costs two admitted requests (GetS, PutE) and the ingress admits one request per cycle, so a weight-4 port gets about 0.1 lines/cycle, not the 0.19 its bound assumes from its expected entries
- test `soc-cluster::read_miss_throughput_random`: misses `read_miss_throughput_random` at 0.873: against 0.9 (second attempt: 0.872 and 0.874 before; 1.001 with lines alternating memory ports); by a queueing model the memory ports' load imbalance with every entry held costs about 4 to 5 %; 0.874 on the previous revision, 0.873 after the memory interface took one read input per memory port and direct transfer's offer gave a line back at once (not traced further)
- test `soc-cluster::atomic_throughput`: misses `atomic_throughput` at 0.2467: against the project's aim of 0.2549, which follows CCP_WD_SLOTS (doc/units/atomic.rst): with four write-data slots per port instead of two the aim doubled and the rate went from 0.1276 to 0.2435, and to 0.2467 with the atomic unit's independent return and write-back; not traced
- test `edge-pair::stalled_client_kinds`: misses `stalled_client_rate_ratio` at 0.0: one requester that stops taking DAT stops the other port's atomics (0.000; reads 0.976, forwarded lines 0.681): the atomic unit's return buffer is shared by every port and fills after two returns to the stalled requester (doc/units/atomic.rst); direct transfer's per-destination line store is specified, not built
- test `soc-cluster::stalled_client_kinds`: misses `stalled_client_rate_ratio` at 0.0: as in edge-pair, the other ports' atomics stop (0.000; reads 1.001, forwarded lines 1.000)
- test `edge-pair::inj_sf_way`: fails with "expected WAY": the fault record of an SF_DBL injected into way 1 to 3 carries WAY 0: the snoop filter's uncorrectable-error record does not yet carry its set and way (doc/units/safety.rst, Fault records), the test checks the locating fields the safety work asks for
- test `soc-cluster::inj_sf_way`: fails with "expected WAY": as in edge-pair
- test `edge-pair::inj_link_rsp`: fails with "watchdog: no transaction completed": a CCP_PAR injection on the RSP link drops the COMP_ACK, and the entry then waits until reset (a weakness the safety page lists: no recovery of a dropped completion)
- test `soc-cluster::inj_link_rsp`: fails with "watchdog: no transaction completed": as in edge-pair
- test `edge-pair::iop_read_throughput_single_id`: misses `iop_read_throughput_single_id` at 0.1054: 16-beat single-ID I/O bursts against the I/O bridge page's aim of 0.1125: the pieces of one burst leave with idle cycles between them (the back-to-back pieces were built and taken out with the admission change below)
- test `soc-cluster::iop_read_throughput_single_id`: misses `iop_read_throughput_single_id` at 0.6964: against 0.9, as in edge-pair
- test `edge-pair::stalled_client_full_pool`: fails with "HN_POOLCAP is not in the register description": the per-port cap on the shared pool is not in this revision (built and taken out: see Features not yet built, Admission)
- test `soc-cluster::stalled_client_full_pool`: fails with "HN_POOLCAP is not in the register description": as in edge-pair
- test `edge-pair::deep_outstanding_io`: fails with "HN_IOCFG is not in the register description" or "HN_POOLCAP is not in the register description" or "share 0." or "a read took": I/O requests are not counted by admission in this revision (the I/O class was built and taken out), so the I/O masters take entries beside the coherent ports (I/O share 0.465) and the weighted shares and a read's bound are missed
- test `soc-cluster::deep_outstanding_io`: fails with "HN_IOCFG is not in the register description" or "HN_POOLCAP is not in the register description" or "share 0." or "a read took": as in edge-pair
- test `edge-pair::iso_release_mesif_fwd`: fails with "skipped:": the case (a MESIF forwarder isolated, reset and released, then its own read and another port's read of its clean lines) needs three MESI-class ports and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::atomic_snp_stall_mem_tmo`: fails with "skipped:": the case (ATOMICs of lines another port holds in S while that port stalls its SNP link longer than HN_TMO_MEM) needs two MESI-class ports (the requester and the sharer) and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::iso_getm_relay`: fails with "skipped:": the case (a GetM answered DATA with ack count 2 whose requester is isolated before the second relayed INV_ACK) needs three MESI-class ports (the requester and two sharers) and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::iso_getm_relay_rsp_stop`: fails with "skipped:": the case (as iso_getm_relay, the isolated requester no longer taking RSP) needs three MESI-class ports and edge-pair has one; the test runs in soc-cluster only
- test `edge-pair::err_relay_snp_moesi`: fails with "skipped:": the case (a GetM answered RSPH_ERR at the snoop timeout of its silent O owner while the two sharers' relayed Inv-Acks wait on the requester's held RSP link) needs four MESI-class ports (the requester, the silent owner and two sharers) and edge-pair has two coherent ports; the test runs in soc-cluster only
- test `edge-pair::err_relay_late_sharer`: fails with "skipped:": the case (a GetM answered RSPH_ERR at the snoop timeout of its silent O owner while a silent sharer answers its Inv only after that RSPH_ERR) needs four MESI-class ports (the requester, the owner and two sharers) and edge-pair has two coherent ports; the test runs in soc-cluster only
- metric `cover_points_hit` in `edge-pair` at 47: 47 of the 48 cover points hit in edge-pair, where coverage is collected (this revision's .ci/run): no test sends a DATA beat with the error flag
- metric `mutants_killed` in `edge-pair` at 21: 21 of 30 deliberate test bugs killed in edge-pair (target: every row killed but at most two waived); of the 9 survivors (rows 1, 6, 11, 17, 18, 22, 26, 28, 29) rows 1, 18, 22 and 28 ran against a test that by reasoning does not reach the line, row 29 needs a test that forwards a poisoned line, row 26 (killed on the previous revision by dir_error_mesi) survives since that test's stored-row finder was rewritten (not analysed), rows 6, 11 and 17 are not analysed

Missed targets (also listed above as failing tests where a test checks them):
iop_ar_latency_idle in both configurations (an I/O read reaches the memory AR channel in 9
cycles of its AR handshake at an idle home against the requirements' 6; a coherent GetS takes
5); read_miss_throughput_evict in soc-cluster (0.173 against 0.9: full-rate eviction not built);
read_miss_throughput_random in soc-cluster (0.873 against 0.9, third attempt); the project's
atomic aim in soc-cluster (0.2467 against 0.2549); sf_lookup_rate_top
in edge-pair (0.378 against 1.0); the port-independence aims of stalled_client_evict (0.148)
and stalled_client_kinds (0.0, atomics) against 0.9; iop_read_throughput_single_id (0.1054
and 0.6964 against the I/O bridge page's aims); hold before placement in edge-pair (-2.0 ps at BC: flops
straight into the register-file macros' write pins with their 50 ps hold; an ideal-clock
figure that the flow's clock-tree hold repair addresses, not run after clock-tree synthesis);
direct transfer at 118,942 cells at soc-cluster parameters against the aim of at most half its
earlier 147,490 (73,745), by a unit synthesis before placement (second attempt; edge-pair
parameters 129,972 cells, 76 % in two line parks whose 4,096-bit RAMs stay flops); the tracker
at 107,926 cells at TRK_DEPTH 128 (hierarchical count, 66 % of the previous 162,373) against
the aim of half; the memory interface at about 72,000 cells for its one port in edge-pair (a
unit synthesis of this revision with whole-line hits, not make synth) against the aim of
30,000 a memory port; direct transfer at 123,505 cells at edge-pair parameters (flat unit
synthesis) against 25,000; the mutant figure above; CI time: 3,461 s on 8 cores against 30 minutes (missed;
the previous revision's 1,798 s), on two cores not measured against 100.

Features not yet built:
- Full-rate eviction (specified in doc/protocol.rst, Full-rate eviction): a request that
  evicts waits for its victim's Inv/recall round trip and a way-free event and then looks up
  again (three lookups per evicting miss), so streams far beyond the filter's capacity run
  below one line per cycle; the victim reserve is 4 entries in soc-cluster (sized for
  progress), which also bounds eviction bandwidth. Built in this revision: one waiter woken
  per full-set event (the oldest of the set, which passes the turn on; victim waiters one at
  a time), woken and new lookups in turn, no second eviction in a set with a way being
  emptied (read_miss_throughput_evict in soc-cluster 0.031 to 0.173). Not built: install in
  the same update, a victim buffer of its own with a per-port share, the registered victim
  compare, the next-pLRU fallback, a bound on WAIT_NOW.
- Direct transfer's line store (specified in doc/units/direct_transfer.rst, Line store): one
  SRAM store with a free list and per-destination lists is not built; lines still park per
  tracker entry and memory stream. Built: the atomic unit's old-line return and its result
  write-back leave independently, with one return register per coherent port; the forwarded
  lane's write-back register lets lines without a write-back pass a full write-back buffer;
  a line that loses its offer gives the stream back at once; the dead victim path is gone.
  The atomic unit's return buffer is still shared (stalled_client_kinds above).
- Memory interface: built in this revision: one read input per memory port (the tracker's one
  read path folded onto them in ehn_top), writes of one line in order under one AWID (low line
  bits) without waiting for the older B, a write lost after its retry kept poisoned until a
  newer write of the line, the write timeout from HN_TMO_MEM, per-beat poison; a read of a line
  wholly in the write-back buffer still goes to memory (answering it from the buffer made
  mem_read_interleave see fewer interleaved beats than its evidence count and was left out);
  the fault outputs of a lost or timed-out write (flt_b_kind, flt_b_ent, flt_b_tmo) are not
  yet read by the safety manager. Arrays over 2,048 bits sit in macros (the RAM wrappers'
  MAX_FLOP_BITS, default 2,048).
- Safety: HN_STATUS's occupancy bits of the snoop unit, direct transfer, the memory interface,
  the I/O bridge and the atomic unit follow the tracker's idle until those units' own outputs
  are built (TRK_IDLE and ING_IDLE are the units' own); the fault records of the other units
  do not yet carry their set, way or intact fields; the atomic done carries no entry
  generation.
- Safety: the injections of HN_ERRINJ1 (a chosen way and word, the RSP, DAT and
  snoop-answer links, SNP and MEM timeouts, a chosen entry) and MEM_RESP, IOP_PROTO and
  DIR_STATE are run by the inj_* tests (doc/test_plan.rst) in both configurations (the
  failures are listed above); a CCP_PAR on the RSP link that drops a COMP_ACK
  leaves its entry waiting until reset; the IOP_PROTO record carries the I/O port but no
  address; the fault campaign does not inject CCP_PAR on the RSP and DAT links or a stray
  response for an I/O slot. The scrubber's uncorrectable error is still logged with zero
  port, entry and address (no set or way), and a write abandoned after its BRESP retry is
  logged MEM_RESP with its line but in the same class (UNCORR) as a retried one.
- Ingress recovery: no test issues the soft reset (HN_PORTRST) or checks the port clear by
  isolation; the pairing bounds and the credit window were run only at HN_TMO_ING's reset
  value (1024 cycles).
- Admission: I/O requests are not counted by the ingress's admission, so many of them can
  fill the request entries and hold off coherent admissions until they free (nothing is
  lost), and there is no per-port cap on the shared pool. An earlier version with an I/O
  reserve lowered edge-pair's stalled_client ratio to 0.708 and was not merged. In this
  revision the I/O requests were built as one more class of the credit accounting (shared
  pool entries only, a limit and a weight in a register HN_IOCFG, per-class room flags to the
  bridge) with a per-port cap (HN_POOLCAP), and taken out again before landing: held to the
  shared pool, soc-cluster's iob_throughput fell from 0.9951 to 0.8167 lines/cycle against its
  0.9 aim, a test that passed before (by count the pool's 100 entries at about 113 cycles per
  I/O read allow at most about 0.86 lines/cycle, so an I/O class must borrow idle reserved
  entries with a bound, not yet designed); the I/O bridge's back-to-back burst pieces and its
  write-line RAM in macros (33,185 cells a port against 75,717) were built in the same change
  and went out with it.
- Tracker: no skid register at the request input (in_ready_o still depends on lk_ready_i in
  the same cycle; built on a side branch, where the tracker bench's in_ready_o check does not
  yet follow it); its timing at TRK_DEPTH 128 was not run to the end.
- Synthesis: soc-cluster was not re-synthesized after this revision's changes (the run started
  on the previous revision was stopped for memory while the units were being built). make pnr
  is built (doc/synthesis.rst, Layout); its units over 50,000 cells (direct transfer, the I/O
  bridge, the memory interface in edge-pair) are listed and not laid out; of the others one was
  laid out (doc/synthesis.rst, Layout), so the layout sign-off has not been run to its end; the
  netlist simulation (make gls) is not built.
- Coverage: collected in edge-pair only (soc-cluster's simulator is built without it to keep
  CI within its time), so lines that only soc-cluster's parameters build (one-port snoop-filter
  banks, for example) are not counted; the unit benches are not in it; no exclusion is
  written.

Weaknesses:
- CI time: the last .ci/run took 3,461 s against 30 minutes (missed, listed above; the
  previous revision's 1,798 s). The cause of the difference was not measured: soc-cluster's
  simulations ran about three times as long as the durations table gives (random_mix_shared
  alone: 174 s, and 250 s on a build with the previous port checker, against 51.8 s), while
  edge-pair's ran as long as the table gives (random_mix_shared alone: 14 s against 15.2 s);
  this revision adds 8 top-level tests to each configuration. Edge-pair's coverage build about doubles the CPU time of each of its
  simulations (CPU seconds of one simulation, same tree and seed, without and with coverage:
  share_mesi 42 and 70, reg_map 74 and 135, many_lines_mesi 200 and 420; with
  --coverage-line alone share_mesi 71 and reg_map 143: the line and branch counters carry the
  whole cost), and edge-pair's long tests run more repetitions than soc-cluster's (litmus 60
  against 20, litmus kinds 8 against 2, many_lines 12,000 operations against 1,600).
- Two tests fail at a 4-port parameter point with all four ports MESI-class, 32 entries and a
  64 x 4 filter (not a shipped configuration), alike on the RTL before and after this
  revision's timeout and isolation changes, not analysed: fault_mem_tmo (its third injection
  finds the second's MEM_TMO or MEM_RESP still logged, irq_fault not raised within 459 cycles,
  the log naming port 2 and entry 3 where 3 and 4 were expected; by reading its logs, the
  second injection's GetS meets a full set and its re-lookup's read is slow too) and
  safety_snp_tmo_example.
- Gate: METRIC lines that a passing test prints as MISSED (targets stated for the other
  configuration) and the fault campaign's totals are printed, not judged (each kind's test
  is); a test's failures are compared with its line only as the environment logged them (or
  the simulator's %Error lines), so a failure raised outside EhnEnv.error is seen only as
  the results file's first line.
- CI time: the top-level builds make public only what dv/tb/ehn_tb_public.vlt lists, but
  that includes every RAM wrapper and macro model of the design (the directory-error tests
  reach the snoop filter's arrays through them), so soc-cluster's symbol table keeps about
  12,000 generate-scope parameters of the wrappers (an 11.8 MB constructor file).
- The coherent port's encoding table (doc/coherent_port.rst, Encodings, and
  dv/tests/cases/ccp_encodings.txt, checked against rtl/include/ehn_defs.vh by a pure-Python
  test) was typed from the header itself, since the page had no numeric encodings: it guards
  against a later change of either, not against a value that was wrong from the start.
- The end-of-test idle check reads HN_STATUS's unit fields and HN_CRD_STATUS; in ehn_top the
  tracker and the ingress drive occupancy outputs, the five other unit fields follow the
  tracker's, and the sweep status is the snoop filter's isolation sweep: state leaked in the write-back buffer, the snoop
  queues, direct transfer, the I/O bridge or the atomic unit is still seen only through the
  links the check watches.
- Fault counting: a port with two events of one source in one cycle (errors on two of its
  links, two kinds of illegal message) counts once in HN_FLT_CNTn, and two or more late memory
  completions in one cycle count two; HN_FLT_OVF.LOST is set in both cases. Only one record
  is kept (no fault queue).
- The isolation sweep takes at most one lookup slot in eight (about 16,384 cycles for
  soc-cluster's 2,048 sets under full load, by construction); a way it finds with no victim
  entry free waits for one, which the bound does not cover. Each swept line logs its own
  SNP_TMO (HN_FLT_OVF set with several); no test aims at the sweep's own cases (DIR_O ways,
  abandoned sweep reads, no victim room, taken slots).
- Full-set waits: one waiter is woken per event (the oldest of its set, or of the victim
  waiters, and the woken set waiter passes the turn on), and woken lookups and new requests
  alternate; but the oldest is by age class, the lowest index within a class, so the wait
  has the age classes' bound, not a count of events; WAIT_NOW has no bound under same-set
  traffic; when the pLRU way is not eligible the victim is the lowest eligible way, not the
  next pLRU choice (specified in doc/protocol.rst, Back-invalidation; the snoop filter's unit
  bench still checks the lowest eligible way); no skid register at the tracker input
  (in_ready_o still depends on lk_ready_i in the same cycle), the free report does not wait
  for an entry's chain wake, chain wakes serve the lowest freed head first (a high-index head
  and its chain can wait without bound) and allocation takes the lowest free index (the
  tracker unit bench's reference model states all four as they are); a woken set waiter that is closed
  by isolation before its next action passes no turn on, so the set's other waiters wait for
  the set's next way-free event.
- Directory-error recovery recalls every MESI-class port one round trip at a time (N
  MESI-class ports: N snoop round trips in one victim entry, its request timer running across
  them); a request of the line accepted between the recovery and its victim entry, and a
  request of a recoverable way's line when no victim entry is free, is answered RSPH_ERR.
  With no victim entry free a recoverable way stays until a later lookup of the set. A miss in
  a fenced set is answered RSPH_ERR with a Put's data written poisoned until software clears
  the way (fatal by default). SF_SGL/SF_DBL flip the word of the way HN_ERRINJ1 selects on
  the read of one lookup (the next looked-up set); the record does not name the way.
- After a snoop timeout or isolation the entry's snoop may still be queued at the silent port
  (the snoop's hid carries no generation: CCP_HID_W = 7 = TRK_W at 128 entries). Its late
  answer is counted off by the snoop unit's per-entry, per-port count of unanswered snoops
  (two, then saturated), which relies on the port answering in order: a client that never
  answers a snoop leaves its count, so that many of its later answers for the entry are taken
  as the late ones, and from a saturated count none is counted (those transactions time out)
  until the port is isolated with an empty snoop queue. Forwarded-line events reach the count
  a few cycles after RSP answers: a stale data answer followed within a cycle or two by an
  SNP_ACK (directory-error recovery only) can have the SNP_ACK counted off instead, and
  likewise an INV_ACK (found by reasoning, no test): an entry that timed out with its
  Fwd-GetS still queued at a port that stalls its SNP link, reused for another line with an
  Inv to that port, can count off the port's INV_ACK that follows its late data answer, so
  the Inv stays expected and SNP_TMO names a port that answered; two answers of one port
  naming one entry in one cycle count as one. Each entry that forwards to
  an isolated port logs its own SNP_TMO.
- The error completion's directory repair does not cover: a Put answered RSPH_ERR by
  its write's timeout (the directory says I while the client keeps the line), a Get answered
  RSPH_ERR only because of isolation (the requester stays recorded until the sweep), and an
  RmvI of an EM line whose named port is a sharer but not the owner (row RI10: left
  recorded). A silent owner that answers late keeps its copy
  without the directory knowing (it must be isolated and reset, doc/integration.rst).
- A requester that never takes DAT again holds its lines, entries and DAT slot (its reads'
  memory timers stopped at their arrival), and other ports' requests of those lines wait
  behind them, until its request timeout reports REQ_TMO and software isolates the port. A
  GetM answered GRANT or DATA while a silent sharer's Inv-Ack timed out completes, and that
  sharer's copy stays stale until the port is isolated and reset. The memory timer still runs
  for the few cycles between a read's last R beat at the memory port and its arrival at
  direct transfer (3 or more), so a report can still drop such a line.
- A snoop timeout made due at once (the forward target isolated) a few cycles after the
  target's line was committed in direct transfer's lane can still reach that line in the
  decided-line register while it waits for the write-back register: its DAT side is already
  done, but the write-back is then poisoned (by reasoning, not traced or tested).
- Isolation: a line already on an isolated port's DAT link waits for the client without a
  bound (holding only that port's DAT slot); a dead isolated client holds its entries for up
  to 256 cycles before its responses and relays are dropped. Relays and responses already in
  an isolated port's RSP queues stay there until its client takes them, so a client that is
  reset after it stopped taking RSP receives them after its reset (seen in an uncommitted
  probe with four MESI-class ports). In MESI the sweep would rewrite a corrupt
  code-4 (DIR_F) way that names the isolated port to DIR_S, hiding its DIR_STATE fault (the
  sweep has no mode input). Every ATOMIC with a forwarded line now passes through the
  forwarded lane's park (about 5 cycles more).
- A late atomic done can end the wait of a newly allocated ATOMIC in the same entry. The
  atomic unit's return buffer is shared
  by all requesters (direct transfer's old-line return now has a register per port), so one
  requester that stops taking DAT with more than two returns in flight stalls atomics on
  every port (stalled_client_kinds).
- Selections follow age classes of TRK_DEPTH/4 allocations each: within a class the order is
  round robin, not allocation order.
- A REQ with bad parity is answered RSPH_ERR with its received txnid, so one whose txnid
  was the corrupt field answers another transaction of the client (the tests ingress_errors
  and fault_ccp_parity expect that answer); the ingress's own bounds and clear answer only
  intact txnids. One whose opcode field was corrupt leaves the port waiting for write data,
  or a line without a request, until the pairing bound (2 to 3 periods of HN_TMO_ING).
- A line retired by its bound after its request was retired by the head bound gives that
  txnid a second RSPH_ERR (both after a CCP_TMO of the port).
- A client that resets without the home keeps its unused credits counted as taken entries
  until the window reclaims them (2P to 3P cycles, up to CRD_OUT_MAX per window): measured
  in edge-pair, the other port's rate over that time is 0.818 of its baseline
  (ingress_client_reset). The soft reset (HN_PORTRST) and the port clear by isolation are not
  exercised by a test, and the pairing bounds and credit window were run only at the
  period's reset value. Not injected: a
  flipped cdat beat, byte-enable or opcode field (the page does not say how a beat with bad
  control parity whose beat or opcode field is the corrupt one is filed).
- A tracker entry freed while requests wait for credits stays idle about eight cycles before
  the credited resend arrives.
- Every read goes to memory, also for a line wholly in the write-back buffer (the buffered
  bytes replace the memory data). Writes of lines that share their low eight line bits share
  an AWID and are ordered together. A B that never comes costs its AWID's 2-bit count of owed
  late B responses, which clears only when they arrive: later writes of that AWID wait behind
  it and end by timeout, and once three are owed each further write of the AWID keeps its
  buffer entry until one arrives. Lost lines beyond the 16-line record stay in the buffer (at
  most WBB_DEPTH - 4); beyond that an overflow flag poisons every read and partial write of
  the port until a block reset (against the design rule that fault state has a path back
  without one; it is reported only as that line's MEM_RESP); a partial write of a recorded
  lost line is poisoned. The write-room flag (3 entries free) lags a cycle and does not count
  forwarded-line and atomic writes, so a selected write can still wait in the tracker's write
  register behind a full port and hold the other ports' writes until an entry frees; a write
  waiting for room has no timer of its own (the request timeout reports it).
  Selects of the write channel (the timed-out entry's line; the owed late-B counts of the
  BID, of the due entry's AWID and of the AWID being issued, 256-way) are indexed
  part-selects, not one-hot AND-OR selects, and the write channel's timing is not measured.
  Paths found by reading, not timed: the unregistered B input through a 64-entry BID match,
  a one-hot encode, indexed selects, a decode and a 64-way line select into the lost-line
  record in one cycle (memory interface); 128 per-entry XOR folds of the line feeding the
  tracker's write selection in the same cycle (ehn_top; the port could be stored at
  allocation); the forward lane's lookup with the target-port and answer-word select at 128
  entries (direct transfer).
- The register block's crossing (``ehn_cdc_rr``) and its SDC exceptions have not been through
  synthesis or timing (the earlier crossing's run in doc/synthesis.rst is of replaced cells).
  An access in flight during a core reset may have been executed before the reset and is
  answered PSLVERR, or with its response when the APB side saw that before it saw the reset
  (the reset clears its effect either way); a request whose level is still in the core
  side's synchronizer at an APB reset may be executed after it (once, its response discarded);
  after a core reset a transfer waits up to about six to eight APB cycles for the core side to
  be up. The core side's return after its reset counts changes of an APB-side toggle: with a
  core clock slower than the APB clock or within about a factor of two of it, it can miss them
  and come back much later (near an even ratio, not for a long time), transfers being answered
  PSLVERR meanwhile; the random bench's any_ratio group allows those aborts from the earliest
  time the page allows them until the core side's first take, so it would not catch a core
  side that never comes back, and the page sets no bound on that return. The toggle changes
  at every APB edge (power). The proofs and the random bench model the
  synchronizers with either resolution of a changed level, but both are zero-delay: the hazard
  of a word read raw across the domains rests on the design and the SDC's max-delay paths.
- Scan test mode (`test_mode_i` of ehn_top) bypasses the two reset synchronizers; the SDC has
  no case analysis for it and the scan flow itself is not run here.
- The snoop-filter bench's storage model was read against doc/units/snoop_filter.rst and finds
  depth-tiled banks; its ECC tests have been run only at the two shipped sizes.
- many_lines in soc-cluster requires only 400 back-invalidations (1,600 operations), not the
  thousands that the edge-pair runs reach (2,806 to 2,859); edge-pair evicts no DIR_F line
  (one MESI-class port).
- The SPIN bound is two MESI-class clients and one RC client with one or two lines; a search
  with three MESI-class clients did not finish; partial-line writes, poison, error responses
  as messages (the one-line bound's request that no client of its class may send is refused
  at once), Retry, timeouts and the I/O bridge are not modelled. `make formal` models the
  present eviction flow; the specified install flow is checked only by `run_spin.py --evict-flow
  install` at the eviction bound (doc/test_plan.rst); the bound has no GetS from a third
  MESI-class client, so the busy-forwarder race is outside it.
- The credit counters are proved at edge-pair's size and at 6 entries, not at soc-cluster's
  (8 ports, 128 entries: k-induction undecided there, the credit arbiter's wait bound not
  inductive without invariants of its own); the Put reserve of the pool (Gets never take the
  last RSV_PUT entries) has no property, and a planted fault against it passed the proofs
  (doc/test_plan.rst, Formal proofs of control blocks).
- The RC litmus model lets an RC thread's plain accesses perform out of order between fences;
  an RC thread's loads in the agent still perform in program order.
- Timing of the logic added in the last two revisions (safety record stage and decision
  between timeouts and lines, snoop queues and relay credits, direct-transfer parks, atomic
  unit, I/O bridge, isolation sweep, age classes and chain wake) has not been measured in ASAP7
  at the top level; direct transfer alone at soc-cluster parameters: WNS +235.2 ps (WC) and
  hold -42.8 ps (BC, input ports to the line RAMs, only with the unit as top) before placement.
