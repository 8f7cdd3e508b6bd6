Test plan
=========

The block is verified at the top level with pyuvm on cocotb 2.1 and Verilator 5.052, from the
specification pages (``doc/architecture.rst``, ``doc/coherent_port.rst``,
``doc/protocol.rst``, ``doc/registers.rst``, ``doc/integration.rst``) and the include files;
expected values come from the reference model (``dv/model``, through the scoreboard) or from
an independent computation in the test (the initial memory pattern and the test's own
stores), never from the design.

Sections below say what was run when each was written; several say that soc-cluster was not
run. The merged revision was then run whole: every top-level test in both configurations, the
unit benches, the deliberate test bugs and coverage in edge-pair (README, Set-up and Known
issues give the results and the failures, in both configurations).

Running
-------

``make test`` runs the top-level tests of every selected configuration and the unit benches
with one call, ``build/venv/bin/python dv/run.py --config soc-cluster --config edge-pair
--coverage edge-pair --unit`` (``CONFIG=`` selects one; ``MUTANTS=edge-pair``, as in
``.ci/run``, adds ``--mutants edge-pair``: the deliberate test bugs in the same pool). One
test or seed::

   build/venv/bin/python dv/run.py --config edge-pair --test read_miss [--seed 7] [--jobs 2]
   build/venv/bin/python dv/run.py --list

The runner starts every build of the run at once: each configuration's simulator
(``build/sim/<config>/``), from ``rtl/ehn_top.f``, ``rtl/common/common_sim.f``,
``dv/assertions/assertions.f`` (every file it lists must exist) and the wrapper
``dv/tb/ehn_tb.v``, with ``--assert``, ``--x-assign unique``, ``--x-initial unique`` and the
configuration's ``-G`` lines; with ``--unit`` every parameter set of every unit bench (the
cases each pytest entry ``dv/tests/unit/<unit>/test_*_unit.py`` lists in its
``pool_cases()``); with ``--mutants`` the mutant copy. Verilator splits its C++ into files and
functions of about 4,000 statements (``--output-split``, ``--output-split-cfuncs``) and each
build runs that many g++ processes at a time as the machine has cores (cocotb's runner alone
passes at most four), through ``ccache`` with its cache in ``build/ccache`` (``.ci/run``
installs ccache; a fresh clone starts with an empty cache, and CI's time is measured
without hits). As soon as a build is done its simulations go to one pool of ``--jobs``
processes (default ``os.cpu_count()``) shared by the top-level tests, the unit benches and
the mutant rows: each top-level test in its own simulator process with
``+verilator+rand+reset+2`` and the test's fixed seed (``SEED`` in the test file, printed;
``--seed`` overrides it), longest first by the durations of the previous run
(``build/sim/<config>/durations.json``; a test without one first of all); a mutant row as
soon as its test has passed unmutated in the same run. The pure-Python tests
(``dv/tests/selftest``, ``dv/tests/model``, ``dv/tests/litmus``) run under pytest in one more
process beside them (log ``build/sim/python_tests.log``).

The gate (``dv/known_issues.py``, the one parser of ``README.md``'s "## Known issues" that
``make test``, ``make coverage``, ``make mutants`` and the unit benches' pytest entries use;
``python3 dv/known_issues.py test <case> --pass|--fail <text>`` is its command line for the
Makefile's recipes). A known-issue line excuses one failure, in one of three forms:

- ``- test `<case>`: fails with "<text>"[ or "<text>"]: <reason>``: the test fails and every
  failure it reports holds one of the texts (the items of the environment's "N test
  error(s)" summary, of which it prints the first 20; the simulator's ``%Error`` lines when a
  bound checker's assertion stopped the simulation);
- ``- test `<case>`: misses `<metric>` at <value>: <reason>``: every failure it reports names
  that metric, and the metric's value in its ``METRIC`` line is missed by no more than the
  listed value;
- ``- metric `<name>` in `<config>` at <value>: <reason>``: a gate's figure (coverage,
  mutants) misses its target by no more than the listed value.

Any other failure of a listed test, a worse value, a listed test or figure that passes
(its line must go), a listed test of a configuration the run covered that the run did not
see (a stale line), a line of these forms that does not parse, a build error, a crash, a
missing results file, a failing pure-Python test or zero tests makes the exit status
non-zero. Every ``METRIC`` line ends with the configuration it was measured in
(``METRIC <name> <value> <unit> target <op><value> <met|MISSED> config <name>``; merged
figures name their configurations joined by ``+``); a line not in that format fails its
test. ``METRIC`` lines that a passing test prints as ``MISSED`` (targets stated for the
other configuration) and the fault campaign's totals are printed, not judged: each kind's
test is. The build uses ``-Wno-fatal`` so that a default Verilator warning in any compiled
file does not stop every test; each warning is printed after the build (the lint target is
where warnings fail).

Measured (edge-pair only; soc-cluster was not built or run): the 23 tests of the previous
suite took 97 s of wall-clock time with ``--jobs 4`` on the 8-core machine with the simulator
already built (its build took about 100 s on a quiet machine). With the back-invalidation
tests added (33 simulations) one run took 1,679 s with ``--jobs 4``, 636 s of it the build,
while the machine's load average was 30 to 55 from other builds; with ``--jobs 8`` and the
simulator already built, at a load average near 13, 245 s (the litmus tests, about 4 minutes
each, are the longest). ``make test`` as a whole (with soc-cluster and the unit benches) was
not timed.

CI time (``.ci/run``). The previous revision's whole run took 4,320 s on 8 cores. Where it
went, by its parts: the soc-cluster simulator build (about 16 minutes, g++ on a few large
files, four at a time) before any soc-cluster test; the unit benches after the top-level
pool; ``make mutants`` building the edge-pair copy from scratch after ``make test`` and
running the 17 tests of the table unmutated again before their 30 rows, the rows of one test
one after another; ``make formal``'s proofs and searches one after another (about 25 to 30
minutes), beside the rest. Now every build of ``make test`` starts at once (soc-cluster,
edge-pair with coverage, the mutant copy, the eight unit-bench builds), each with as many g++
as cores on output split at 4,000 statements; one pool runs every simulation; a mutant row
starts as soon as its test has passed in that pool, rows of one test side by side; lint and
elab run as many at a time as there are cores; ccache keeps its cache in ``build/ccache``
(empty in a fresh clone: nothing here counts on its hits).

Measured on 2026-12-20 on the 8-core machine while seven other builds ran (load average 20
to 30: wall-clock figures are two to four times a quiet machine's, CPU time is the
comparable figure; none of these runs is a fresh clone's whole ``.ci/run``):

- edge-pair coverage build with an empty cache, as before (Verilator's default split, 62
  C++ files, g++ four at a time): 618 s, 19.1 CPU-minutes;
- the same with the output split at 4,000 statements (205 files, g++ three at a time, at a
  higher load): 2,061 s, 20.4 CPU-minutes;
- ``make lint CONFIG=edge-pair`` 96 s (27 CPU-seconds), ``make elab CONFIG=edge-pair`` 44 s
  (16); ``make lint-soc-cluster`` 580 s (92), ``make elab-soc-cluster`` 535 s (94);
- soc-cluster build, split (815 files), g++ four at a time: verilation about 5 minutes; its
  two precompiled headers of the 17 MB root class header about 40 minutes (7.8 CPU-minutes
  each), before any other file; then 132 of the 815 files in 12 minutes, when the build was
  stopped to free the machine (its whole time was not measured);
- fault_dir_state, fault_iso_auto and sf_lookup_rate_top in edge-pair, two at a time, on the
  earlier coverage build: 471, 500 and 185 s of wall-clock time, 3.1 CPU-minutes in all;
- the pool with unit benches beside reg_access (``--unit``, limited by the script that ran it
  to the atomic bench's 16-entry set, and then to the snoop-filter bench's tb_sf_rate): the
  atomic build 115 s, both its tests passed, tb_sf_rate passed with ``METRIC sf_lookup_rate
  1.0000 lookups/cycle target >=1.0 met config unit-sf-1``;
- the mutant flow with its copy built (``--mutants edge-pair``, limited to row 27): the copy's
  edge-pair build without coverage 1,364 s (11.2 CPU-minutes with the rest of that run);
  reg_access passed in the product's build and row 27 then killed it in 6 s.

By the split, the edge-pair build's C++ costs about 7 % more CPU time (each file loads the
precompiled header) and spreads over three times as many files, so on eight cores its g++
no longer waits on a few large files; on two cores the split gains nothing, and its cost on
soc-cluster's 815 files was not measured. The pool takes the unit benches (60 simulations;
the 54 of an earlier revision took 4 min 18 s four at a time) and the mutant rows off the end
of ``make test`` and the 17 unmutated runs of the table's tests out altogether; the copy's
build runs beside the others instead of after them.

Estimate for the whole ``.ci/run`` (arithmetic on the figures above and the previous run's,
not a measurement; the soc-cluster suite's per-test times, the figure it most depends on,
were not measured here): on 8 cores, lint and elab about 2 minutes; ``make test`` bounded by
the soc-cluster build (verilation about 5 minutes, its precompiled headers about 8, its files
over eight cores about 10) and then its suite, with edge-pair, the unit benches and the
mutant rows filling the cores meanwhile: about 35 to 45 minutes in all, above the 30-minute
target; ``make formal`` beside it (25 to 30 minutes when its tasks ran one after another).
On two cores, the sum of the CPU times over two: the builds (edge-pair with coverage about
20 CPU-minutes, the mutant copy about 11 to 16, the unit benches about 10, soc-cluster an
estimated 60 to 90), the edge-pair suite, unit benches and mutant rows (about 20, 15 and 20),
the soc-cluster suite (an estimated 60 to 100), ``make formal`` (about 30) and lint and elab
(4): about 2 to 2¾ hours, above the 100-minute target. What remains slow, and why: the
soc-cluster build, whose 17 MB root class header (every signal kept by cocotb's blanket
``--public-flat-rw``) makes its precompiled headers a serial 8 minutes and every one of its
files slow to compile; the soc-cluster simulations (ten to twenty times edge-pair's cost
per cycle); the credit-counter proofs that run to their time limits. The next step is a control
file with ``public_flat_rw`` for only the signals the tests reach by hierarchy (listed in
``README.md``, Known issues) and the build without the blanket flag. ``dv/run.py
--save-durations`` records a run's per-test times in ``dv/tests/top/durations.json`` so that a
fresh clone's pool starts its longest simulations first; no such table is committed yet.

End of every top-level test (``EhnBaseTest.drain``): every client request complete; the
memory write latency plus 50 cycles; the memory agents polled until no burst is in flight;
then ``check_home_idle``: HN_STATUS (doc/registers.rst) read over APB until IDLE and every
unit's idle field (TRK_IDLE, ING_IDLE, SNP_IDLE, DTX_IDLE, MEM_IDLE, IOB_IDLE, ATOM_IDLE) read
1 and SWEEP_BUSY 0, and HN_CRD_STATUS until PORTS reads 0 (no port holds credits or retried
requests), each within 10 reads 100 cycles apart; no valid on the SNP, RSP and DAT links the
home drives on any coherent port, no ARVALID or AWVALID, no memory burst outstanding. A leaked
tracker entry, unit state, credit, a queued snoop or response or a memory request left behind
fails the test; so does a field the register description lacks. Then the fault check
(``EhnBaseTest.check_end_faults``): HN_FLT_STATUS must hold exactly the sources the test
declares it leaves set (``END_FAULTS``, none by default: a test that injects and clears
declares nothing), ``irq_fault`` must be high exactly when it declares one, and ``fault_n`` low
exactly when a declared source is set in HN_FLT_FATAL (read at the same time). A spurious
fault in a traffic test therefore fails it. Declared: safety_isolation (SNP_TMO: the forwards
to the isolated owner or the sweep's recalls of its lines end in a snoop timeout).
Tests that need the snoop filter's clearing sweep over
(the latency, race and set-pressure tests) watch the filter's ``lk_ready_o`` through the
hierarchy (``EhnBaseTest.wait_sweep``; a sweep longer than SF_SETS cycles fails the test)
instead of waiting a fixed time.

Testbench structure
-------------------

=======================  ==================================================================
Part                     Function
=======================  ==================================================================
``dv/tb/ehn_tb.v``       Wrapper of ``ehn_top``: every per-port vector split into per-port
                         signals in generate blocks (``g_ccp[n]``, ``g_mem[m]``,
                         ``g_iop[i]``), because writing a part of a shared packed vector
                         from several Python agents is awkward in cocotb 2.1 with
                         Verilator; plus ``ccp_fire``, the valid-and-ready flags of all
                         coherent-port links, read once per clock. No logic is added.
``dv/agents/ccp``        Coherent client agent per port: driver, monitor (six analysis
                         ports and a combined one, ``CcpMsg``), Python client cache
                         (MESI-class I/S/E/M with silent E-to-M upgrade, the O and F
                         states and the snoop answers of "Client behaviour on snoops";
                         release-consistency V/I with GetV and PutV with byte enables),
                         even parity on everything driven, checked on everything received;
                         one shared per-clock loop (``CcpLinkEngine``).
``dv/agents/mem``        Memory agent per memory port on cocotbext-axi's channel classes
                         with its own latency queues: an AR accepted every cycle, first R
                         beat 100 cycles after the AR handshake, B 20 cycles after the
                         last W beat (both settable, with a random spread per burst); R
                         bursts in AR order, or of different IDs out of order
                         (``read_reorder``) or interleaved beat by beat
                         (``read_interleave``); B in write order or out of order
                         (``write_reorder``); one ID's responses always in order; a write
                         becomes visible in the store only when its B is offered; optional
                         random backpressure on all five channels, injected SLVERR/DECERR
                         per address range; initial contents from
                         ``ehn_mem_pattern.line_pattern``; ``MemMsg``.
``dv/agents/apb``        cocotbext-apb ``ApbHost`` (APB4: PSTRB, PPROT, PSLVERR) on
                         ``apb_pclk``.
``dv/env``               ``EhnEnv`` (agents, cocotbext-axi ``AxiMaster`` on the I/O ports,
                         created and unused, scoreboard, message log, watchdog),
                         ``EhnBringup`` (register sequences; ``coherent(proto)`` programs
                         HN_MODE.PROTO = MESI, MOESI or MESIF with the configuration's
                         classes), ``EhnMsgLog`` (every coherent-port message, for the race
                         and metric tests; with ``EHN_MSG_TRACE=<file>`` also a trace file),
                         ``EhnWatchdog``, ``EhnTbCfg``.
``dv/tests/top``         One top-level test per file; ``ehn_base_test.py`` (reset, bring-up
                         in the test's mode, drain), ``ehn_traffic.py`` (random traffic on
                         disjoint lines with a data shadow), ``ehn_share_traffic.py``
                         (random traffic on a shared pool with per-port slices),
                         ``ehn_race.py`` (the race tests, run per mode by their files),
                         ``ehn_litmus_top.py`` (the litmus files on the design).
``dv/tests/selftest``    Pure-Python tests run in every ``make test``: the agent's
                         encode/decode and parity loopback; the runner's zero-test,
                         file-list, failure-text and pool-order handling; the gate
                         (``test_gate.py``: a failure its line does not name, a worse
                         figure, a listed test or figure that passes, a third waived
                         mutant and an unwaived survivor each fail; the command line
                         the Makefile calls).
=======================  ==================================================================

Clocks: ``clk`` 2 ns, ``apb_pclk`` 10 ns started 3.141 ns after it (asynchronous). Reset:
both resets low together for 8 APB cycles (the integration guide asks for at least 4 of the
slower clock), released at a core falling edge.

Every test has a cycle watchdog (``EhnWatchdog``): it fails the test when no transaction
completes (a client request, a memory burst or an APB access) for ``watchdog_cycles``
(20,000 by default; the snoop filter's clearing sweep after reset stalls requests for up to
SF_SETS cycles).

Client agent rules
------------------

Per port: distinct txnids among outstanding requests, at most one request per line, at most
``CCP_WD_SLOTS`` requests with data outstanding, WR_DATA lines in request order, snoop
answers before queued WR_DATA lines (never splitting a line), COMP_ACK after DATA or GRANT
and all relayed Inv-Acks (the grant is installed only then), PutS/PutE/PutM/PutO on
replacement. Backpressure (random tests): valid gaps of 1 to 4 cycles after 30 % of the
transfers on REQ, crsp and cdat (none between the two beats of a line), and ready on SNP,
hrsp and hdat in random runs of 1 to 4 cycles, high with probability 0.7. Checked by the
monitor: parity on all six links, beat order and identical control fields on both beats of
a line. Checked by the client cache: every DATA, GRANT, PUT_ACK, COMP and INV_ACK belongs to
an outstanding request of the right kind, the grant is one the request may receive
(GetS: S, E, F; GetM: M; GetV: V; ATOMIC: none), relayed INV_ACKs only to a GetM and never
more than its ack count, GRANT only to a client still holding the line in O (rule GM6).

Retry and credit (``dv/agents/ccp/ccp_retry.py``, from ``doc/coherent_port.rst`` "Retry and
credit"): on RETRY the request stays outstanding and waits in its class (Get: GetS, GetM,
GetV, ATOMIC; Put: PutS, PutE, PutM, PutO, PutV); a request with data leaves its write-data
slot. On CREDIT of a class the oldest retried request of that class is resent unchanged with
``crd`` = 1, followed by its WR_DATA line again, once a slot is free (resends in credit
order, behind requests already queued, so WR_DATA keeps the order of the request messages).
Checked: RETRY only for an outstanding, unanswered request not already retried and not sent
with a credit, with the request's class; CREDIT with txnid, hid and ack count 0, of a known
class, only while a retried request of that class waits. The REQ ``crd`` bit is covered by
the REQ parity (least significant bit). A wrapper without the ``req_crd`` signal is accepted
(no credited resend is then possible, and one raises).

Snoops, as ``doc/protocol.rst`` "Client behaviour on snoops" gives them, in every mode:
Fwd-GetS to M or E moves to S (MESI, MESIF) or O (MOESI) with SNP_DIRTY from M and
SNP_CLEAN from E; O stays O with SNP_DIRTY; F moves to S with SNP_CLEAN; Fwd-GetM to M or O
answers SNP_DIRTY, to E SNP_CLEAN, and ends in I; Inv to S, F or I answers INV_ACK and ends
in I. A snoop is answered in the cycle it is received, in the order received, never
waiting for the client's own requests. While a Put is outstanding the line keeps its
pre-Put state and data until PUT_ACK and the snoop is answered from that state; an Inv to a
line whose GetM from S or F is outstanding moves it to I and the DATA that follows is
installed as the whole line. A Fwd-GetM to S, F or I answers SNP_ACK and ends in I (the
table's row for the recovery of a directory error: the client cannot tell that recall from
another Fwd-GetM, and an injected SF_DBL recovers a line no test names; whether the home may
send it is the model's check). Any other snoop (a Fwd-GetS to I or S, Inv to E, M or O, a
snoop to an RC client) is a test error; the client still answers it (SNP_ACK for a
forward, INV_ACK for an Inv) so that the run reaches its end-of-test checks. The client
view given to the scoreboard is the state the client may use: the pre-Put state while a Put
is outstanding (as changed by the snoops it answers), the state held before a Get until its
DATA or GRANT and all Inv-Acks have arrived.

Directed timing (race tests only): the driver can hold ready low on SNP, hrsp or hdat and
hold WR_DATA lines back (snoop answers still go); each hold is released after a fixed
number of cycles, never on the client's own request.

Line placement
--------------

The disjoint-line tests (random_mix, reset_traffic) place at most one line in any set, taking
the set index as the low log2(SF_SETS) bits of the line address (doc/units/snoop_filter.rst);
set_pressure puts exactly SF_WAYS lines in each of its sets, RC lines included although the
directory does not track them; the shared-pool tests use at most SF_WAYS lines in all; the
litmus tests hold at most four lines at once. These tests need no eviction. The many-line,
back-invalidation race and directory-error tests (below) need it and fill sets on purpose.
The far-atomic and I/O-port tests (section below) keep their lines in regions of their own,
each line in its own set or well within a set's ways.
The upgrade race is not run in MOESI: in edge-pair the only MESI-class port cannot reach S
in MOESI (the RC port's GetV moves its E line to O), and the soc-cluster variant of that
race in MOESI is not written.

Tests
-----

All tests run in both configurations (``make test``) from random initial state, with the
protocol checkers of ``dv/assertions`` bound and the scoreboard connected. The mode is MESI
unless the test names another.
=========================  =====  ===========================================================
Test                       Seed   What it checks
=========================  =====  ===========================================================
read_miss                  1101   GetS to a line no one holds: DATA with grant E and the
                                  initial pattern, client in E, exactly one memory read
                                  (flow "Read miss", rule GS1).
write_back                 1202   GetM, a store, PutM: PUT_ACK, client in I, memory holds
                                  the stored bytes after B, exactly one memory write (rules
                                  GM1, PM1).
read_after_write_back      1303   With B delayed 400 cycles, a GetS right after a PutM returns
                                  the written line from the write-back buffer; again after B.
                                  The memory agent makes a write visible only at its B, so
                                  before the B memory still holds the old line and only the
                                  buffer can answer with the new one.
random_mix                 1404   400 random loads, stores and replacements per port (four
                                  threads per port, several lines outstanding) with
                                  backpressure on every link and memory channel; every load
                                  against the data shadow, memory after a final flush, and
                                  the scoreboard. The edge-pair RC port issues GetV/PutV.
random_mix_shared          1431   random_mix's own-line traffic (160 operations per port)
                                  together with a shared pool of min(8, SF_WAYS) lines that
                                  every port loads, stores and replaces (160 per port,
                                  per-port slices as the sharing tests), backpressure on
                                  every link and memory channel, in MESI, MOESI and MESIF in
                                  turn (a reset of the home and fresh lines per mode). Per
                                  mode: loads against the shadow and the slice values,
                                  memory after a flush, the scoreboard, the home idle, and
                                  at least one Fwd-GetS, one Fwd-GetM and one Inv on the SNP
                                  links (fails otherwise).
reset_traffic              1505   Both resets asserted under random traffic with
                                  backpressure: from a random cycle on, at the first cycle
                                  in which a line is held and a request is outstanding
                                  (checked every cycle while the traffic runs; the test
                                  fails when none comes); after the MESI bring-up, every
                                  line held or in flight at the reset is first read from
                                  another port, then traffic on the same lines, port p on
                                  the lines port p+1 used before, runs to completion and is
                                  checked as above,
                                  each line's expected value starting from the memory
                                  agent's contents at the reset. The scoreboard is told
                                  through ``on_reset(mem_line)``.
reg_bringup                1909   Reset values (register model), HN_ID and HN_CFG_INFO0/1
                                  from the configuration; the requirements' bring-up
                                  (HN_MODE.PROTO=MOESI; HN_PORTCFG5.CLASS=RC, port 1 in
                                  edge-pair; HN_TMO_SNP=4096; HN_TMO_REQ=65536;
                                  HN_FLT_EN=all; HN_CTRL.EN=1) and every value read back.
                                  MOESI is only programmed and read back.
reg_access                 2010   PSTRB (bytes 0 and 2 only), PSLVERR on unlisted addresses
                                  (0x00C, HN_PORTCFGn for n = N_CCP) and on writes to HN_ID
                                  and HN_STATUS, HN_ID unchanged. The other register
                                  tests are under "Register block and driver tests".
ar_latency_idle            1606   After the snoop filter's sweep, GetS misses one at a time
                                  from the first and last MESI port: cycles from REQ
                                  valid-and-ready to ARVALID. Metric below; the test fails
                                  when the target is missed.
iop_ar_latency_idle        1608   After the sweep, 64-byte INCR reads one at a time from the
                                  first and last I/O port: cycles from the I/O port's AR
                                  handshake to a memory port's ARVALID; data the initial
                                  pattern, OKAY. Metric below; the test fails when the
                                  target is missed.
rc_getv_putv               1707   RC port (edge-pair port 1; soc-cluster port 5 programmed
                                  RC): GetV (GRANT_V, initial data), stores, release with
                                  PutV carrying exactly the dirty byte enables, COMP, merged
                                  line in memory, acquire self-invalidates, GetV returns the
                                  merged line; a store to a line not held refills by GetV.
mem_read_error             1808   SLVERR and DECERR on reads of chosen lines: DATA poisoned,
                                  HN_FLT_STATUS.MEM_RESP set, irq_fault_o high, fault_n_o high
                                  (MEM_RESP not fatal at reset), cleared by writing 1.
mem_read_interleave        3101   Random traffic as random_mix on 16 lines per port
mem_read_reorder           3102   (backpressure everywhere, data shadow, final flush,
mem_b_reorder              3103   scoreboard) against a memory that uses an AXI4 slave's
mem_latency_spread         3104   freedoms, one per test: R beats of different IDs
                                  interleaved beat by beat, switching bursts whenever another
                                  read is due (latency 60 to 140 cycles);
                                  whole R bursts out of order (20 to 220); B responses out of
                                  order (20 to 300 cycles after the last W beat); read latency
                                  30 to 250 and B latency 10 to 250 cycles with responses in
                                  order. Each fails unless the agents counted at least 20
                                  interleaved beats, reads overtaking older reads, B responses
                                  overtaking older writes' or distinct read latencies.
read_miss_throughput       3201   Every coherent port streams reads (GetS; GetV on an RC
                                  port) of its own distinct lines, all queued at once (the
                                  client keeps up to 64 outstanding), against the fixed
                                  100-cycle memory; each port's lines alternate memory ports
                                  (k-th line of port p on memory port (p+k) mod N_MEM by the
                                  memory interface's interleave). Footprint within the snoop
                                  filter (at most SF_WAYS - 1 lines per set): 128 lines per
                                  port in soc-cluster, 96 in edge-pair. Every DATA against
                                  the initial pattern and the scoreboard. Metric below.
                                  read_miss_throughput_random (seed 3202) is the same with
                                  each port's lines shuffled.
read_miss_throughput_evict 3204   The streams of read_miss_throughput (same line counts,
                                  lines alternating memory ports) on a footprint far beyond
                                  the ways of the sets it uses: every line in one of a few
                                  sets (one set per 8 x SF_WAYS lines of the MESI-class
                                  ports, at most 8, with distinct low set-index bits: 7 sets
                                  in soc-cluster, 3 in edge-pair), so that nearly every GetS
                                  miss evicts a line another port holds in E (at most one
                                  line in 8 fits the ways). Fails besides the metric when the
                                  scoreboard's model applied fewer back-invalidations than
                                  the footprint forces (per set, its allocating lines minus
                                  SF_WAYS). Metric below.
write_back_throughput      3203   Every port first takes its lines dirty (full-line stores:
                                  GetM, or GetV on an RC port); once memory is quiet, every
                                  port queues the replacement of all its lines (PutM or PutV;
                                  at most CCP_WD_SLOTS outstanding per port) with B 100 cycles
                                  after the last W beat; memory checked line by line after the
                                  last B. Metric below.
stalled_client             3301   Port independence (doc/architecture.rst design rule: no
                                  resource one client can stop is shared). The other ports
                                  run a fixed closed loop (four threads per port, two lines
                                  each: a load, then a store, each followed by the line's
                                  replacement); their completions per cycle over 2,000 cycles
                                  with the first MESI port idle are the baseline. Then that
                                  port holds, in turn, hrsp ready low with N PutE waiting for
                                  PUT_ACK, SNP ready low with N snoops from the other ports'
                                  requests for lines it holds in M, and hdat ready low with N
                                  GetS misses waiting for DATA (N = min(12, TRK_DEPTH/2));
                                  after 150 cycles the others' completions are counted over
                                  2,000 cycles, and none of the held port's N requests may
                                  complete; then the hold is released and every result is
                                  checked. Metric below (worst of the three ratios).
dat_stall_stream           3302   The other ports stream read misses (a load and the line's
                                  replacement in a loop, (TRK_DEPTH - B)/ports - 2 threads
                                  per port); DATA lines per cycle with the first MESI port
                                  idle are the baseline; then that port holds hdat ready low
                                  with B = max(2, TRK_DEPTH/(2 N_CCP)) read misses waiting,
                                  and the others' DATA rate is measured again. Metric below.
deep_outstanding           3401   Every port keeps 40 reads outstanding (GetS, GetV on an RC
                                  port; each followed by its PutE) for 5,000 cycles with
                                  HN_PORTCFGn.WEIGHT 3, 1 (edge-pair) or 1, 2, 3, 4, 1, 2, 3,
                                  4 (soc-cluster): tracker full, Retry and credits flowing.
                                  Checks: every DATA against the pattern and the scoreboard;
                                  at least 20 RETRYs, every credit used by one resend, none
                                  left waiting; each port's share of the DATA lines in cycles
                                  1,500 to 5,000 within 0.08 of the share the ingress page's
                                  accounting gives all-Get traffic (RSV_PORT reserved entries
                                  plus the weighted part of SHR - RSV_PUT, with REQ_ENTRIES =
                                  TRK_DEPTH - max(2, TRK_DEPTH/32)); every read within
                                  2 x 40 / E_n x 120 + 120 cycles (E_n: the port's expected
                                  entries; no starvation).
ingress_errors             3501   On every port in turn (crsp and cdat cases: first, last and
                                  first RC port) (doc/units/ingress.rst, "Parity and
                                  illegal messages"; doc/coherent_port.rst, "Error response",
                                  "Write data"), each case followed by loads, stores and
                                  write-backs on the port's own lines: raw REQs (txnids 56 to
                                  63 kept from the client cache) with each field flipped
                                  (opcode, txnid, addr, aop, asize, crd, par), opcodes 9 and
                                  15, crd = 1 without a credit, and a write-back with a
                                  flipped address and its WR_DATA: one RSPH_ERR with the
                                  received txnid, no DATA, the line unchanged in memory. A
                                  COMP_ACK with opcode, hid or parity flipped: dropped (the
                                  line's next request waits 300 cycles, then a correct
                                  COMP_ACK lets it finish); crsp opcode 5 and hid TRK_DEPTH
                                  dropped. WR_DATA with dpar, cpar or poison flipped: written
                                  poisoned with the data sent; cdat opcode 3 and a WR_DATA id
                                  with bit 6 set: dropped. Each case's fault output pulses
                                  with exactly the port's bit (read through the hierarchy);
                                  no other fault pulses; memory equals the shadow at the end.
                                  The scoreboard's model expects each of these answers and
                                  drops (reference model, "ingress errors"). Passes in
                                  edge-pair; soc-cluster not run here.
ingress_link_errors        3511   Every link error kind on every port (doc/units/ingress.rst,
                                  "Recovery", "Parity and illegal messages"; doc/coherent_port
                                  .rst, "Error response", "Write data"), HN_TMO_ING.PERIOD
                                  P = 64: a raw GetS with each REQ field flipped (one RSPH_ERR,
                                  received txnid); a raw COMP_ACK with opcode, hid or parity
                                  flipped (dropped); a write-back with dpar, cpar or poison
                                  flipped (written poisoned); a write-back whose WR_DATA beat
                                  0 id is flipped (RSPH_ERR 2P to 3P after the REQ, CCP_TMO,
                                  nothing written, the line written back again later); a raw
                                  write-back with its txnid flipped and its true-id line
                                  (paired by order, no flt_dat_illegal, RSPH_ERR with the
                                  flipped txnid); a WR_DATA line with no request (RSPH_ERR
                                  with its id 2P to 3P after it, CCP_TMO); a credited resend
                                  with its crd bit flipped, after every port reads
                                  REQ_ENTRIES / N_CCP + 4 lines at once, answered by memory
                                  400 cycles after AR so that the pool fills (RSPH_ERR, its
                                  credit reclaimed 2P to 3P after the last credit use before
                                  the reclaim: each use clears the credit age, and credits
                                  granted after the reclaim are used after it; CCP_TMO).
                                  Each case:
                                  the fault outputs pulse with the port's bit only, then
                                  loads, stores and write-backs on every port at once
                                  complete, ing_crd_busy_o (HN_CRD_STATUS) bit n reads 0 and
                                  HN_FLT_STATUS has the case's sources. At the end memory
                                  equals the shadow, raw lines unchanged, no stray fault,
                                  ing_crd_busy_o 0, ing_idle_o 1, and over APB HN_CRD_STATUS
                                  0 and HN_STATUS.ING_IDLE 1 (a register the description
                                  lacks fails the test); the model expects every answer.
                                  P = 64, or 1024 (the reset value) without HN_TMO_ING in
                                  the register description.
ingress_client_reset       3521   The RC client holds its credited resends, reads 8 lines at
                                  once while the MESI-class port's 12-thread loop fills the
                                  pool, and resets (client only) once it has a RETRY, a
                                  credit and nothing admitted unanswered; P = 256 (1024, the
                                  reset value, where HN_TMO_ING is not in the register
                                  description). The first reclaim (CCP_TMO pulse for the
                                  port) 2P to 3P after its first CREDIT, ing_crd_busy_o
                                  (HN_CRD_STATUS) bit n at 0 within 64 / CRD_OUT_MAX windows;
                                  then the client's own traffic completes. Metric
                                  client_reset_rate_ratio: the MESI-class port's completions
                                  per cycle from the reset until the bit reads 0 (at least
                                  2,000 cycles) against its baseline, aim >= 0.9
                                  (stalled_client's port-independence aim; the pages give
                                  none of their own). Not run: the soft reset (HN_PORTRST is
                                  in no register description yet).
atomic_misaligned          4511   From every port, ATOMICs at offsets not aligned to their
                                  size (both sizes, both beats, five aops): RSPH_ERR, only
                                  flt_req_illegal_o with the port's bit, HN_FLT_STATUS
                                  CCP_ILLEGAL and HN_FLT_LOG0 {CCP_ILLEGAL, port}, the line
                                  unchanged, then an aligned ADD at the same word returns the
                                  unchanged line and leaves the reference ALU's result. No
                                  size is illegal at the 1-bit asize (a flipped asize is a
                                  parity case of ingress_link_errors).
share_mesi                 2111   Random loads, stores and replacements from every coherent
share_moesi                2112   port (two threads per port, 2400 operations over all
share_mesif                2113   ports) on one shared pool of min(8, SF_WAYS) lines, in
                                  MESI, MOESI and MESIF, with backpressure on every link and
                                  memory channel.
                                  Each port stores only to its own slice of a line (64/N_CCP
                                  bytes), each store a value naming port, line and sequence
                                  number: a load returns the port's own last store and, in
                                  every other slice, a value that port stored, no older than
                                  the one this port saw last and no newer than that port's
                                  last store; memory after a final flush is the
                                  concatenation of the last stores; the scoreboard checks
                                  every grant. Lines move through Fwd-GetS, Fwd-GetM, Inv,
                                  relayed INV_ACKs and (MOESI) GRANT; in edge-pair the
                                  sharing is between port 0 and the RC port's GetV and PutV
                                  (with acquire before half its loads and release after half
                                  its stores).
race_putm_fwd_getm         2211   A PutM crossing a Fwd-GetM (flow "Write-back crossing a
race_putm_fwd_getm_moesi   2212   forward"), in MESI, MOESI and MESIF, two timings: (a) the
race_putm_fwd_getm_mesif   2213   owner's SNP ready held low while the Fwd-GetM is valid and
                                  the owner sends PutM, released 40 cycles later; (b) the
                                  owner's PutM sent with its WR_DATA held, the requester's
                                  request sent once the PutM REQ has been taken, WR_DATA
                                  released 40 cycles later. Requester: a second MESI port's
                                  GetM (rule GM5), in edge-pair the RC port's PutV (PV3).
                                  Fails unless the messages show the race: the PutM REQ
                                  before the Fwd-GetM at the owner, the Fwd-GetM before the
                                  PUT_ACK, SNP_DIRTY answering it, (b) the PutM REQ before
                                  the requester's request and the Fwd-GetM before the
                                  WR_DATA, the requester's DATA carrying the forward's hid,
                                  and the model explaining the PUT_ACK by row ST3. Then the
                                  requester's line, memory after it gives the line up.
race_inv_upgrade           2311   Inv arriving before data on an S-to-M upgrade (flow
race_inv_upgrade_mesif     2313   "Upgrade with an earlier invalidation"), in MESI and MESIF:
                                  two holders, the upgrader in S; the upgrader's SNP ready is
                                  held low; the other holder's GetM (GM2 or GM3; edge-pair:
                                  the RC port's PutV, PV2) sends Inv; once the Inv is valid
                                  the upgrader sends GetM; 40 cycles later SNP ready is
                                  released. Fails unless the upgrader's GetM REQ comes before
                                  the Inv, the Inv (of the other transaction) before its
                                  DATA, no GRANT, DATA with grant M installed as the whole
                                  line (the client saw the Inv with its GetM outstanding).
                                  Then the upgrader's line and memory after both give the
                                  line up.
fwd_gets_latency_idle      2411   After the snoop filter's sweep, the first MESI port takes a
                                  fresh line in M; 50 idle cycles; a read from another port
                                  (the second and last MESI port: GetS, GS6; the RC port:
                                  GetV, GV3): cycles from its REQ valid-and-ready to Fwd-GetS
                                  valid on the owner's SNP link. Metric below; the test
                                  fails when the target is missed or the first snoop is not
                                  Fwd-GetS.
litmus_mesi                2511   Every file of ``dv/tests/cases/litmus`` (2_2W, MP, R, S,
litmus_moesi               2512   SB, SB+mfences) on the design through the litmus runner in
litmus_mesif               2513   each of MESI, MOESI and MESIF, 60 repetitions per file in
                                  edge-pair and 20 in soc-cluster (about 30 times slower per
                                  cycle), with random timing, random placement over every
                                  coherent port
                                  (edge-pair: ports 0 MESI and 1 RC; soc-cluster: port 5
                                  programmed RC, the others MESI) and backpressure on every
                                  link; fails on any final state SC forbids (listing file,
                                  state, repetition seed and placement); the scoreboard
                                  checks every message. After each file every port gives its
                                  lines up.
set_pressure               2611   SF_WAYS lines in each of a few snoop-filter sets (sets 0, 8,
                                  SF_SETS-1, SF_SETS/2+5, in soc-cluster also SF_SETS/3 and
                                  2*SF_SETS/3+2), set index the low log2(SF_SETS) bits of the
                                  line address (doc/units/snoop_filter.rst); per set, tags
                                  T0+k and (T0^TOP)+k, so that lines 2j and 2j+1 differ only
                                  in tag bit 0 and lines k and k+SF_WAYS/2 only in the top tag
                                  bit; MESI, backpressure on every link and memory channel.
                                  With an RC port (edge-pair port 1) the third set's odd lines
                                  and the fourth set's last line are its own lines (GetV,
                                  PutV), counted within the set's SF_WAYS. Phase A: each set's
                                  operations one at a time, the sets at once: every line taken
                                  in order, random loads, stores and replacements from random
                                  MESI ports (GetS, GetM, silent upgrades, PutS, PutE, PutM;
                                  Fwd-GetS, Fwd-GetM and Inv in soc-cluster), then every
                                  holder gives every line up. The test places lines in ways by
                                  the page's rule (lowest empty way; DIR_I empties) and counts,
                                  from the REQ messages seen, hits per way, misses into a set
                                  holding other lines, full sets, RC lookups of a set holding
                                  lines and lookups of one line of each one-bit tag pair while
                                  the other is held; it fails unless each way above 0 that the
                                  set's MESI lines fill was hit, each set had at least (MESI
                                  lines - 1) such misses, each all-MESI set was full, and
                                  every pair was looked up; every miss must come with no snoop
                                  of the line and the grant of GS1 (E), GM1 (M), GV1 (V) or
                                  PV1 (COMP). Phase B: the lines split among the ports, four
                                  threads per port (lookups of one set from several ports at
                                  once; REQs of a set within 2 cycles of the previous one are
                                  counted and logged). Every load against the data shadow,
                                  memory after a final flush, the scoreboard at every grant.
race_evict_mesi            2811   A snoop-filter back-invalidation racing a new request from
race_evict_moesi           2812   the evicted sharer (doc/protocol.rst, Back-invalidation), in
race_evict_mesif           2813   MESI, MOESI and MESIF. Per variant a fresh set is filled by
                                  the first MESI-class port E (L0 first, shared right after
                                  it by another client: a second MESI port's GetS, edge-pair
                                  the RC port's GetV), so that by the page's PLRU rule L0's
                                  way is the victim (the test computes it; any other victim
                                  fails the test); E's read of one more line of the set
                                  evicts L0. Variants: before (E's store to L0, a GetM
                                  upgrade, sent 6 cycles after the trigger's REQ: its REQ
                                  before the back-invalidation snoop), flight_upgrade (E's
                                  SNP ready held; once the snoop is valid E sends the GetM
                                  upgrade; released 40 cycles later; GM1 must follow),
                                  flight_put (L0 in M, no sharing: the recall Fwd-GetM held,
                                  E's PutM sent; SNP_DIRTY, then ST3), after (E's GetS once
                                  it has answered the snoop; GS1). Each fails unless its
                                  order is seen in the messages. Then another client reads
                                  L0 (the test's own stores), every holder gives the set up
                                  and memory is compared; the scoreboard applies the EVICT
                                  rows at every step.
many_lines_mesi            2911   The sharing traffic (per-port slices, values named by port
many_lines_moesi           2912   and sequence) on a pool far larger than the filter:
many_lines_mesif           2913   edge-pair 4 x SF_SETS x SF_WAYS = 1,024 consecutive lines
                                  (16 per set), soc-cluster 4 sets of 64 lines; four threads
                                  per port, 12,000 operations in edge-pair and 1,600 in
                                  soc-cluster over all ports, backpressure everywhere. Fails
                                  unless the scoreboard's model applied at least 2,000
                                  (edge-pair) or 400 (soc-cluster) back-invalidations and one
                                  of every directory state the mode and the clients can
                                  make (EM; S with two MESI ports, or in MESI and MESIF with
                                  an RC port; O in MOESI; F in MESIF with two MESI ports).
                                  In MESIF with two MESI ports a directed DIR_S eviction
                                  follows the random traffic (A reads X, B reads X: GS8, B's
                                  PutS: PS4 gives DIR_S; A reads lines of X's set until X's
                                  way is evicted): DIR_S is made there only by PS4 and
                                  becomes DIR_F at the next reader (GS2), so the random
                                  traffic rarely evicts one (soc-cluster's last run evicted
                                  none; the directed eviction not run in soc-cluster); the
                                  counts per state are printed (edge-pair: MESI 2,859, of them S 295
                                  and EM 2,564; MOESI 2,841, EM 2,518 and O 323; MESIF
                                  2,806, S 328 and EM 2,478). soc-cluster's 400 is short
                                  of the thousands per configuration the back-invalidation
                                  work asks for (a longer soc-cluster run not made).
                                  Edge-pair has one MESI-class port, so F
                                  (and S in MOESI) is never evicted there.
dir_error_mesi             3011   A double-bit error forced on the state word of a held
dir_error_moesi            3012   line X's way in the RAM model's storage (through the
dir_error_mesif            3013   hierarchy; the row's place computed from the page's storage
                                  and row layout, the way the one whose two code words match;
                                  its tag word good: a recoverable way), in
                                  each state: EM and S (MESI), EM and O (MOESI), EM, S and
                                  (three MESI ports) F (MESIF). EM and O: the owner's PutM or
                                  PutO with its dirty data; S and F: a read by a client that
                                  does not hold X. Checked: exactly one RSPH_ERR to the
                                  requester (its line is the recoverable way's), a Put's data
                                  not written; X recalled from every MESI-class port (each
                                  holds I within 4,000 cycles); the dirty data in memory,
                                  unpoisoned, written by the recall; HN_FLT_STATUS.SF_UNCORR
                                  alone of SF_UNCORR, DIR_STATE and DIR_TAG, and irq_fault;
                                  the directory fault event ``flt_dir_*`` of ehn_top with the
                                  requester's port, the set and the way; no stale copy (the
                                  requester stores new bytes to X and every client reads them
                                  over X's recovered value); afterwards a second held line of
                                  the set given up normally and a new line of the set read.
dir_error_other_mesi       3021   The issue's measured case and its relatives: X's way damaged
dir_error_other_moesi      3022   as above (two bits of its state word), or its state word
dir_error_other_mesif      3023   rewritten with good ECC and a code the mode lacks (EM with
                                  DIR_O, DIR_F in MOESI: DIR_STATE); X in EM (the first
                                  MESI-class port holds it in M with new data), S, O (MOESI)
                                  or F (MESIF, three MESI ports); then a client that is not
                                  X's owner or holder reads a line Y of the same set. Checked:
                                  Y served with memory's data and no RSPH_ERR (the recovery
                                  acts on X's line, the lookup looks up again); X recalled
                                  from every MESI-class port; the owner's dirty data in
                                  memory; SF_UNCORR (DIR_STATE for the code case) alone;
                                  the fault event with the requester's port, the set and X's
                                  way; no client reads X stale afterwards (as above). F and
                                  S in MOESI are not reached in edge-pair (one MESI-class
                                  port); S in MOESI in no configuration.
dir_error_tag              3031   Two bits of a held line X's tag word inverted (X in M at
                                  the MESI-class port E, a good way Z of the same set held by
                                  E in E). Checked: HN_FLT_FATAL has DIR_TAG (source 11) at
                                  reset; the set fenced: a read of a line Y no way holds
                                  answered RSPH_ERR (twice, before and after the report), E's
                                  PutM of X answered RSPH_ERR with its data written poisoned;
                                  a read of Z (a good way) served; HN_FLT_STATUS.DIR_TAG,
                                  irq_fault, fault_n low, flt_dir_tag_o with the set and the
                                  way; the software clear (HN_SF_CLR, BUSY polled) ends the
                                  fence: Y read with memory's data, E's PutM of X meets ST3,
                                  and no flt_dir_tag_o in two idle scrub passes.
sf_lookup_rate_top         2711   Random non-conflicting lookups at the top level: per round
                                  fresh lines in random sets, at most SF_WAYS of a round in a
                                  set (no eviction); every MESI-class port reads its lines
                                  (GS1, E), then gives all of them up at once with PutE (PE1,
                                  a request offered every cycle) while the RC ports read fresh
                                  lines with GetV (GV1, at most 4 outstanding). The filter's
                                  accepted lookups are counted through the hierarchy; fails
                                  when the metric misses its target or a round has fewer
                                  lookups than PutEs. Four rounds of 128 lines in edge-pair,
                                  two of 7 x 48 in soc-cluster.
race_evict_sweep_mesi      6121   The eviction races of doc/protocol.rst (Back-invalidation,
race_evict_sweep_moesi     6122   Races; Full-rate eviction, item 6) at every crossing cycle,
race_evict_sweep_mesif     6123   in MESI, MOESI and MESIF: per point a set is filled by the
                                  first MESI-class port E (L0 first, its sharer's read, then
                                  the other ways), E's read of one more line evicts L0, and
                                  E's own request R for L0 is sent at every delay from 0
                                  cycles after the trigger's REQ until three points in a
                                  row fall after E's answer (at most 40; putm: PutM from M;
                                  puts: PutS or PutO from S or O; upgrade: GetM from S or
                                  O) or 0 to 7 cycles after E's answer to the eviction's
                                  snoop (gets: GetS from I; in soc-cluster the MESI-class
                                  sharer's SNP held 40 cycles so its Inv is in flight).
                                  Each point classified from the messages
                                  (other victim, R first, crossing, after); a crossing Put
                                  must meet ST3, a crossing upgrade GM1, every GetS GS1;
                                  each of putm, puts and upgrade must have a crossing point,
                                  every gets point must be a crossing where the sharer is
                                  MESI-class and "after" where it is the RC port. L0 read
                                  back by another client and memory compared per point.
                                  About 55 points in edge-pair; reads 20 cycles.
dir_error_hit_mesi         6111   A held line X's way damaged as in dir_error_other (each
dir_error_hit_moesi        6112   state the mode and the ports allow: EM dirty, E clean, S,
dir_error_hit_mesif        6113   O, F, and a code the mode lacks) while another line Z of
                                  the same set is dirty (M) at a MESI-class port other than
                                  the requester; the requester, which holds neither, reads
                                  Z: a hit on a good way of a set with a bad way, served
                                  with the owner's line, not poisoned, no RSPH_ERR. X
                                  recovered as in dir_error_other (recall from every
                                  MESI-class port, dirty data in memory, fault and event);
                                  no client reads X or Z stale afterwards; memory holds Z's
                                  dirty line after every holder gives it up.
stalled_client_evict       6131   Every port streams evicting GetS misses (GetV on an RC
                                  port) over a footprint far beyond the filter (min(8,
                                  2 x N_CCP) sets, every line new, never given up); the
                                  other ports' DATA lines per cycle over 2,000 cycles are
                                  the baseline; then the first MESI-class port holds SNP
                                  ready low (it keeps streaming) and the others' rate is
                                  measured again after 150 cycles, the window ending before
                                  HN_TMO_SNP's reset value. Fails when no snoop waited at
                                  the held port, when no back-invalidation happened, and
                                  on the metric. In edge-pair the only other port is RC
                                  (its GetV allocates no way), so shared eviction bandwidth
                                  is measured in soc-cluster only.
stalled_client_kinds       6141   One requester (the first MESI-class port) holds hdat
                                  ready low while the other ports stream, in turn, reads
                                  (closed loop, a load and its replacement), forwarded
                                  lines (the others read 64 lines per port that the held
                                  port stored in M before its hold) and far atomics (64-bit
                                  ADD on their own lines, old line checked against the
                                  test's image); its own held requests are loads, loads of
                                  lines a second MESI-class port holds in M (soc-cluster;
                                  memory loads in edge-pair, which has none) and atomics.
                                  None may complete while held. Ratio per kind, the worst
                                  printed as stalled_client_rate_ratio.
hot_line_write_throughput  6151   Hot ports (the MESI-class ports, or the lower half
                                  without an RC port) run four threads each on two hot
                                  lines: an 8-byte store (GetM), PutM and a 64-bit far ADD
                                  in a loop; cold ports (the RC ports, or the upper half)
                                  write back lines of their own (full-line store and PutM
                                  or PutV) in a loop. B 100 cycles after the last W beat.
                                  The cold ports' completions per cycle with the hot
                                  traffic over their rate alone (2,000-cycle windows); hot
                                  lines' memory copies compared with the model's memory
                                  image at the end.
wbb_read_before_b          6101   With reads at 100 cycles and B 400 cycles after the last
                                  W beat (the memory agent makes a write visible only at
                                  its B): a full-line PutM then a read by the writer and by
                                  another port, two PutMs of one line then a read, and (RC
                                  port) an 8-byte PutV then a GetV: each read returns the
                                  newest data, unpoisoned, while memory still holds the old
                                  line and no write of it is visible; memory holds the new
                                  line once every B has come.
mem_bresp_lost_poison      6102   A PutM whose write is answered SLVERR on its first attempt
                                  and on its retry: the write issued twice; every port's
                                  next read of the line returns DATA poisoned; the first-
                                  error log names MEM_RESP, its class and the line's
                                  address; HN_FLT_CNT counts two MEM_RESP events; MEM_RESP
                                  declared at the end.
mem_late_b_same_awid       6161   HN_TMO_MEM 800; memory makes a write visible at its B and
                                  answers B in AXI4 order. An RC port's full-line PutV of
                                  line A whose B is held 1,200 cycles (past its write
                                  timeout: HN_FLT_CNT one MEM_RESP), then a full-line PutV
                                  of line B (same AWID, same memory port) whose B is held
                                  600 cycles; after A's late B and before B's own B (and
                                  its timeout), a MESI port's GetS of B: B's new data,
                                  unpoisoned; the late B reported (two MEM_RESP events,
                                  still two at the end); line A reads poisoned; memory holds
                                  B's data at the end; first-error log MEM_RESP with A's
                                  address. Preconditions checked.
mem_late_b_same_line       6162   As mem_late_b_same_awid with the second full-line PutV of
                                  line A itself: the read of A returns the second write's
                                  data, unpoisoned (the merged row enables all 64 bytes);
                                  the late B reported.
mem_lost_fill              6163   Memory port 0 answers SLVERR to the write and the retry
                                  of 64 (WBB_DEPTH) distinct lines, each a full-line PutV
                                  of an RC port (COMP each; 128 MEM_RESP events); then
                                  HN_TMO_MEM 2000, a PutV of another line of memory port 0
                                  and (two memory ports) an RC port's PutV of a line of
                                  memory port 1: the latter COMP within 500 cycles and in
                                  memory; the former COMP within HN_TMO_MEM + P + 108
                                  cycles and in memory (entries stay for writes); two
                                  lost lines read poisoned.
                                  The memory port 1 part needs two memory ports and is
                                  left out in edge-pair.
=========================  =====  ===========================================================

Far-atomic and I/O-port tests
-----------------------------

Written from ``doc/units/atomic.rst``, ``doc/units/iobridge.rst``, ``doc/protocol.rst`` (rows
GV1 to GV5, PV1 to PV4, AT1 to AT4) and ``doc/coherent_port.rst`` (ATOMIC and its operand
layout, ordering rules), never from ``rtl/atomic`` or ``rtl/iob``.

Reference model parts:

- ``dv/model/ehn_atomic.py``: the ALU of the page's operation table (ADD modulo the size,
  AND, OR, XOR, SWAP, CAS with the swap value at the same lanes of the other beat, SMIN and
  SMAX as two's-complement numbers of the size, UMIN, UMAX), the word by ``addr[5:2]`` or
  ``addr[5:3]`` with the bits below the size ignored, and the poison rules (a poisoned line
  or operand: nothing computed, the line written back unchanged and poisoned, the old line
  returned poisoned; an illegal aop 10 to 15: unchanged, unpoisoned, returned poisoned). The
  reference model (``ehn_model.py``) uses it at every ATOMIC: the whole line written back
  (all strobes) with that poison, the old line returned with the operand's poison, and an
  ATOMIC with an illegal aop expected to be answered RSPH_ERR like an illegal opcode.
- I/O requesters in ``ehn_model.py`` (``EhnModel(..., n_iop)``, ``io(iop, msg)``): an I/O
  port is requester ``n_ccp + iop`` of class RC; its GetV and PutV are serialized and
  checked by the same rows as a coherent port's (data of every GetV line, PutV memory
  writes under the byte enables, the owner's line first for PV3 with SNP_DIRTY, snoops,
  COMP_ACK), the PutV's data paired by txnid. The messages come from
  ``dv/env/ehn_iob_monitor.py``, which reads the ports of the bridge instance ``u_iob`` by
  the page's names (``iob_req_*``, ``dat_*``, ``hrsp_*``, ``cack_*``, ``wd_rd_*``; the
  write data one cycle after ``wd_rd_valid_i``); a missing instance or port fails the test.
- ``dv/model/ehn_iob_model.py``: AXI4 beat addresses (INCR, WRAP, FIXED of one beat), the
  bytes of a beat (an unaligned first beat up to the size boundary), line pieces (a new
  piece at each line boundary and at the wrap point), the page's burst check table (first
  match decides) and a byte image of memory written under strobes masked to each beat's
  bytes.

Pure-Python tests (``dv/tests/model/test_model_atomic.py``, ``test_model_iob.py``), values
typed in by hand: 37 ALU cases (carries across the 32-bit halves, signed against unsigned
compares at both sizes, CAS match and near misses in either half) each at every word
position with the low address bits clear and set; the operand lanes of both beats; every
aop x size x position under each poison combination and the illegal aops; rows AT1, AT2
(Inv to the requester too), AT3 (the owner's dirty line computed on, one write), a poisoned
operand and a memory read error; negative flows (a wrong result, a missing write, the new
line returned, an unpoisoned answer to a poisoned operand, DATA for an illegal aop) each
fire. AXI4 beat addresses, pieces and the check table on hand-worked bursts; GV1, GV3, PV1,
PV2 and PV3 of an I/O requester, PV3 merging under the owner's line; a lost owner line and
an unanswered PutV fire.

Client agent: ``CcpClientCache.atomic(addr, aop, asize, operand, swap, opd_poison)``
(operand at the word's lanes of beat ``addr[5]``, the swap value at the same lanes of the
other beat, byte enables on those lanes; a MESI-class client holding the line in E, M or O
writes it back first, an RC client writes its dirty bytes back and drops the line). I/O
ports: cocotbext-axi ``AxiMaster`` (INCR from byte ranges), or with ``cfg.iop_raw``
``dv/agents/iop/iop_raw.py`` on cocotbext-axi's channel classes (any burst type, size,
strobes and WLAST; responses matched per ID in request order; RLAST checked; random
pauses on all five channels).

=========================  =====  ===========================================================
Test                       Seed   What it checks
=========================  =====  ===========================================================
atomic_alu                 4101   Every legal aop x size, one line each, an atomic at every
                                  word position in turn from the coherent ports in turn;
                                  operands: corner values, the old word (CAS match, equal
                                  compares) or random. Every old line against the test's
                                  image (the model's ALU), the final line read back.
atomic_illegal_aop         4501   aop 10 to 15 from every port: RSPH_ERR, line unchanged,
                                  then a legal ADD on it.
atomic_poison              4601   A poisoned operand and a memory read error (SLVERR): old
                                  line poisoned, nothing computed, the write poisoned
                                  (scoreboard); a clean atomic between them is clean.
atomic_held_mesi           4201   Atomics to lines held dirty (AT3, SNP_DIRTY), by a clean
atomic_held_moesi          4202   owner (AT3, SNP_CLEAN), shared (AT2; MOESI: the GetV left
atomic_held_mesif          4203   an O owner, AT3), shared with the requester a holder (AT2
                                  with Inv to itself), and held V dirty by the RC client
                                  (AT1, its later PutV keeps the atomic's bytes); every old
                                  line and final line against the image; per mode.
atomic_dir_o_sharer        5731   MOESI: port A takes a line in M and stores, port B reads it
                                  (GS7: A in O, B in S), then B sends ATOMIC (AT3 with the
                                  requester a holder: Fwd-GetM to A, Inv to B itself); at two
                                  word positions. Checked: A and B end in I, the old line is
                                  A's data, the final line read back, the row's snoops by the
                                  scoreboard. Needs two MESI-class ports: skipped (cocotb
                                  skip, with a printed reason) in edge-pair, where no
                                  MESI-class sharer of a DIR_O line exists; written for
                                  soc-cluster and not yet run there.
atomic_hammer              4301   Every port on one line: ADD +1 on a counter, CAS-loop
                                  increments of a second word, ordinary stores and SWAPs of
                                  a slot per port. The ADDs' old values are exactly init to
                                  init+K-1, the successful CASes' likewise, each SWAP
                                  returns its port's previous slot value, the final line is
                                  the serial result. Backpressure on.
atomic_throughput          4401   ADDs to distinct lines from every port at once (at most
                                  CCP_WD_SLOTS outstanding per port, rule 5): METRIC
                                  atomic_throughput.
iob_random                 4701   AxiMaster, 4 threads (IDs) per I/O port in their own
                                  regions: random writes of 1 to 300 bytes at random starts
                                  and transfer sizes, reads of overlapping and random
                                  ranges, byte for byte against the image; OKAY.
iob_bursts                 4801   IopRaw: INCR, WRAP, FIXED of one beat, every size, all /
                                  beat / random strobes (lanes outside the beat ignored),
                                  exclusive accesses (OKAY), and the table's SLVERR cases
                                  (reserved type, size above the width, FIXED of more than
                                  one beat, WRAP of 3 beats or unaligned, INCR across 4 KiB):
                                  BRESP and RRESP, read lanes against the image, error
                                  reads zero. Pauses on all channels, backpressure on.
iob_order                  4901   Reads and writes with 8 IDs x 4 bursts outstanding per
                                  port, memory latency 100 to 400 cycles with reordered R:
                                  each burst's data its own, per-ID order, and at least one
                                  burst completing before an older one of another ID.
iob_merge                  5001   An I/O partial write merging with the owner's dirty line
                                  (PV3) at each crossing: after the owner's store; the
                                  owner's PutM k cycles before or after (k -24 to 36); the
                                  owner's SNP held 300 cycles; its PutM's WR_DATA held; its
                                  GetM outstanding (k 0 to 120). Line read back through the
                                  I/O port and by the owner.
iob_race                   5101   Coherent ports (MESI-class loads, stores, replacements; RC
                                  acquire-load and store-release) and I/O reads and writes
                                  on 6 shared lines, a 4-byte slice per writer with
                                  sequence numbers: no slice goes back in any reader's
                                  order, writers see their last write, final slices are the
                                  writers' last values. Backpressure on.
iob_merge_moesi            5002   iob_merge in MOESI and MESIF, with one more case,
iob_merge_mesif            5003   owner_shared: another port reads the owner's dirty line
                                  first (GetV: O in MOESI, row GV2; S after a write-back in
                                  MESIF, GV3), then the I/O partial write (PV3 from O, PV2
                                  from S).
iob_race_moesi             5102   iob_race in MOESI and MESIF.
iob_race_mesif             5103
iob_decerr                 4811   IopRaw: legal burst shapes at addresses with bits set
                                  between PA_W and the I/O address width: DECERR (reads
                                  AxLEN + 1 zero beats), no memory AR or AW for them, each
                                  followed by the alias inside the range served normally and
                                  unchanged; IOP_PROTO in HN_FLT_STATUS and the log's first
                                  record {UNCORR, IOP_PROTO, PORT = the I/O requester}. Fails
                                  when the I/O address is not wider than PA_W.
iob_full_line              4821   Full-line I/O writes (64 aligned bytes) to a line held
                                  dirty by the MESI-class port, held clean, and not held:
                                  exactly one memory write of the line, unpoisoned (no merge
                                  with the owner's forwarded line); a 63-byte write as the
                                  control (merged). Read back by the I/O port and the owner.
iob_throughput             5201   Full-line writes, then reads, 32 per I/O port
                                  outstanding: METRIC iop_write_throughput and
                                  iop_read_throughput.
litmus_kinds_mesi          5301   Every litmus file with every assignment of its threads to
litmus_kinds_moesi         5302   MESI-class, RC (plain accesses) and I/O agents, each final
litmus_kinds_mesif         5303   state against its placement's model (Litmus tests).
litmus_rc_same_port        5311   Every litmus file with all threads on the RC port (fenced
                                  mapping), so stores and acquires of one port interleave.
atomic_inv_stall           5741   MESI, a line held in S (two MESI-class ports read it; with
                                  one, edge-pair, the MESI port reads it and the RC port's
                                  GetV leaves it S, row GV3). Sharer stalled: a holder holds
                                  its SNP link not ready 600 cycles (ordering rule 3, below
                                  HN_TMO_SNP) and the other (or the RC port) sends ATOMIC
                                  ADD (AT2). Requester stalled: the first MESI-class port,
                                  in S, stalls its own SNP link and sends the ATOMIC (Inv
                                  to itself). Checked: the ATOMIC's DATA (GRANT_NONE, ack
                                  count 0) after the INV_ACK of every port sent the Inv
                                  (doc/protocol.rst, Rule table: for ATOMIC the home
                                  collects the Inv-Acks itself), every memory write of the
                                  line after it too, the old and final lines against the
                                  image, the holders in I.
litmus_mp_atomic_stall     5743   MP, directed: writer ATOMIC ADD on D, then a store to flag
                                  F (an RC writer releases it); the reader holds D in S and
                                  stalls its SNP link 500 cycles; once the writer is done
                                  the reader reads F, then D. Forbidden and checked: the new
                                  flag with the old D. Writer the first MESI-class port and
                                  reader the second; edge-pair: writer the RC port, reader
                                  the MESI port.
=========================  =====  ===========================================================

Run (edge-pair, ``build/venv/bin/python dv/run.py --config edge-pair --test NAME``, on this
branch with the bridge wired, the tracker's I/O hooks and direct transfer's I/O streams, and
the atomic unit not yet connected to the tracker and direct transfer): iob_merge and
iob_race pass. iob_random, iob_bursts, iob_order and iob_throughput fail: ``ehn_top`` ties
the tracker's write txnid (``trk_mw_txnid``) to 0, so the memory interface reads the
bridge's write slot 0 for every I/O PutV; with two or more PutVs of a port outstanding a
line is written with another slot's data (the model: "I/O write data read for no PutV
waiting for it", GetV data differing from the memory image; the AXI side: read bytes
differing from the image). iob_order counted 77 bursts completing before an older burst of
another ID. litmus_kinds_mesi, _moesi and _mesif fail for the same cause: every file passes
except R, whose final state 1:EAX=2, x=2, y=1 (forbidden by every model) appears in 3, 1 and
2 of its 72 repetitions, each time with both threads on the I/O port (two PutVs of the port
outstanding); the other eight placements of each file showed no forbidden state, and the
scoreboard reports the slot-0 reads there as well. litmus_rc_same_port passes.
iob_throughput printed ``METRIC iop_write_throughput 0.1 lines/cycle target
>=0.1125 MISSED`` and ``METRIC iop_read_throughput 0.0656 lines/cycle target >=0.1125
MISSED`` (with the corrupted writes; edge-pair does not fail on the aim).

The I/O tests added with the bridge's rework were run in edge-pair on the RTL before that
rework: iob_merge_moesi, iob_merge_mesif, iob_race_moesi and iob_race_mesif pass
(iob_merge and iob_race still pass); iob_decerr fails because it cannot run (the I/O address
is PA_W bits wide there); iob_full_line fails on its owned cases (two memory writes for a
full-line write: the full-line flag not taken), its shared, idle and partial cases pass.
On a scratch merge of the reworked I/O bridge (DECERR reachable, the full-line PutV
skipping the merge; not committed as such), with the reference model's full-line rule:
iob_decerr, iob_full_line, fault_iop_proto, iob_merge, iob_merge_moesi, iob_merge_mesif,
iob_race_mesif and iob_random pass.

The far-atomic tests were run in edge-pair on a scratch copy of the atomic unit's wired tree
(the unit connected to the tracker and direct transfer) with this branch's dv/ beside that
tree's checkers (not committed): atomic_alu, atomic_illegal_aop, atomic_poison and
atomic_throughput pass (``METRIC atomic_throughput 0.0329 atomics/cycle target >=0.0319
met``); atomic_held_mesi, atomic_held_moesi, atomic_held_mesif and atomic_hammer stop on the
snoop unit's bound checker ``snp_act_fwd_no_inv`` ("Inv and forward to the same port in one
action"): for row AT3 the protocol engine sends the owner both Fwd-GetM and Inv, where
doc/protocol.rst sends Inv to the holders other than the forwarded owner (and, for AT2 and AT3,
the requester). soc-cluster was not run.

Not covered: DECERR (``ehn_top`` gives the bridge IOP_ADDR_W = PA_W, so no address bit at
or above PA_W exists on the port); a COMP, ERR or DATA for an I/O slot without a request
(the home does not send one); WLAST disagreement (IopRaw can make it, no test does yet);
an I/O read answered RSPH_ERR or with poisoned data (the memory agent's error ranges would
do it for a read; not yet in a test).

Atomic unit testbench (``dv/tests/unit/atomic``, ``build/venv/bin/python -m pytest -q
dv/tests/unit/atomic``): ``ehn_atomic`` alone, built per parameter set (TRK_DEPTH 16 and 128,
PA_W 40) with ``--assert`` and random initial state, from the page's Ports and the port
declarations; the bench (``at_bench.py``) plays the tracker, the ingress's slot read, direct
transfer and both output sinks, and checks every output against the model's ALU:
``op_wd_*`` equal to ``op_port_i`` / ``op_slot_i``, ``op_rel_*`` one cycle after each
capture, ``wb_*`` (entry, line, result line, poison) and ``rt_*`` (entry, port, txnid, old
line, poison) in line-arrival order with valid held and payload stable, one ``done_*`` one
cycle after each write-back handshake, nothing unexpected. tb_at_random (seed 5401): 1,200
operations in three rounds of output backpressure (both ready, 70 %, 30 / 60 %), aop 0 to 15
(8 % of draws over all sixteen), both sizes, random addresses with the bits below the size
set at random, junk in the WR_DATA bytes off the operand lanes, corner operands and the old
word in 30 %, 5 % poisoned lines and 5 % poisoned operands. tb_at_rate (seed 5402):
TRK_DEPTH captures, then their lines back to back with both outputs ready: ``METRIC
atomic_unit_line_rate`` (target >= 1.0, the page's one line per cycle) and every write-back
exactly 4 cycles after its line handshake. Run: all four cases pass (edge-pair and
soc-cluster depths). Deliberate test bugs, each a one-line change to a copy of the tree,
never committed: the signed compare applied to SMIN only (``alu_signed`` without SMAX) made
both tests fail; ``rt_valid_o`` without its "taken" flag (a double offer) made tb_at_random
fail.

I/O bridge unit testbench (``dv/tests/unit/iob``, ``build/venv/bin/python -m pytest -q
dv/tests/unit/iob``): ``ehn_iob`` in the wrapper ``ehn_iob_tb.v`` (per-port AXI signals split
out with cocotbext-axi's names, no logic), built for edge-pair's port (N_IOP 1, 64 bits,
TRK_DEPTH 16) and soc-cluster's four (128 bits, 128), with ``--assert`` and random initial
state. IopRaw masters on every port (pauses on all channels) and a home model
(``iob_home.py``, from the page's Ports and flows): request ready at random; every request
matched in order with the line piece the bench expects (line, opcode, source, txnid bit 5,
no txnid reused while outstanding, the full-line flag); GetV lines on the port's data stream
after 3 to 60 cycles with home IDs from a pool, 2 % poisoned, 2 % of requests answered
RSPH_ERR, one COMP_ACK event per line with its home ID; PutV slots read 2 to 60 cycles
later, data and byte enables compared with the piece's bytes under their strobes (masked to
the beat), merged into the home image, then COMP. tb_iob_random (seed 5501): per port 4
threads x 60 bursts (INCR to 80 beats, WRAP, FIXED of one beat, every size, three strobe
kinds, 10 % exclusive, 10 % refused by the check table), BRESP and RRESP as the table and
the answers give them, R lanes against the home image, zero data on error beats,
``flt_proto_o`` once per refused burst and ``flt_excl_o`` once per exclusive one, a cycle
watchdog. Run in edge-pair's shape: passes (201 GetV, 188 PutV, 22 refused and 16 exclusive
bursts at the seed). A deliberate test bug applied to a copy of the tree (the W merge taking
strobes outside the beat's lanes, never committed) made it fail on the first PutV's byte
enables.

Register block and driver tests
-------------------------------

Written from the register description ``rtl/regs/ehn_regmap.rdl``, ``doc/registers.rst`` and
the crossing and "Register table as built" sections of ``doc/units/register_block.rst``,
never from the RTL or ``rtl/include/ehn_regmap.vh``.

The register model (``dv/env/ehn_regmodel.py``) compiles the description with
systemrdl-compiler when it is imported: names, offsets, fields, software access,
write-one-to-clear, single-pulse fields, reset values and the encodings (``ehn_proto_e``,
``ehn_class_e``, ...). Typed in from ``doc/registers.rst``, each with its section named in the
file: the registers not built yet ("Built registers"), the HN_CFG_INFO0/1 fields as functions
of the configuration's parameters, HN_PORTCFGn.CLASS reset from ``CCP_RC_MASK``, and the
refusals of "Errors". ``RegMirror`` predicts PSLVERR and PRDATA of every access in one
configuration and holds the value each register must read back; the refusal rule it applies
to a write is: PROTO 3 in the value the write would leave, or a change of PROTO or a CLASS
while HN_CTRL.EN is 1 or the home is not idle (a write whose strobes leave PROTO unwritten
is taken whatever its data). ``dv/env/ehn_regbus.py`` (``RegBus``) makes each access with the
cocotbext-apb host and takes PSLVERR and PRDATA from its own recorder of completed transfers
(falling edge of ``apb_pclk``), so an access that completes twice or a completion for another
address is an error. ``EhnBringup`` (``dv/env/ehn_bringup.py``) and the register tests take
their addresses, fields and reset values from the model; the other tests still use the names
of ``dv/env/ehn_defs.py``. ``dv/tests/selftest/test_regmodel.py`` (pure Python, in every
``make test``) compares the model with figures typed from the register pages (offsets, reset
values, HN_CFG_INFO0/1 of both configurations) and tries the mirror on the access rules.

=========================  =====  ===========================================================
Test                       Seed   What it checks
=========================  =====  ===========================================================
reg_map                    2720   Every register of the description out of reset (built ones
                                  at their reset values, HN_CFG_INFO0/1 from the parameters;
                                  PSLVERR for HN_FLT_LOG0-2, HN_FLT_OVF, HN_ERRINJ, HN_ISO and
                                  HN_PORTCFGn, n >= N_CCP); every writable register with all
                                  ones, all zeros and each PSTRB value 0-15, read back; 300
                                  random writes (100 in soc-cluster) over all of them with
                                  HN_CTRL.EN changing at random; every word of the 4 KiB
                                  window not in the map (soc-cluster: every word below 0x200,
                                  every 16th above),
                                  offsets +1/+2/+3 of every register, writes to read-only and
                                  not-built registers: PSLVERR, PRDATA 0, map unchanged;
                                  HN_FLT_STATUS write-one-to-clear with bit MEM_RESP set by a
                                  memory read answered SLVERR (kept by a write of 0, of the
                                  bit without its byte's strobe and of every other bit;
                                  cleared by the bit with its strobe).
reg_mode_lock              2730   HN_MODE.PROTO and HN_PORTCFGn.CLASS changes: taken with EN 0
                                  and idle; refused with EN 1 (alone and with a WEIGHT change
                                  in the same write); refused while a GetS waits for a
                                  3,000-cycle memory read, with EN 1 and with EN 0
                                  (HN_STATUS.IDLE read 0 before and after them); taken again
                                  once IDLE reads 1. PROTO 3 refused; a write of the current
                                  PROTO taken with EN 1; WEIGHT-only updates taken with EN 1
                                  and while busy.
reg_apb_reset              2740   apb_presetn alone (core reset released), 96 rounds (48 in
                                  soc-cluster; ``ehn_reg_reset.py``): between accesses, and 0
                                  to 93 ns (3 ns steps; 6 ns in soc-cluster) into a write of
                                  HN_TMO_SNP or a read of HN_TMO_REQ, after HN_TMO_SNP,
                                  HN_TMO_REQ and HN_CTRL.EN = 1 were written. Afterwards:
                                  registers kept (they are in the core domain), no completion
                                  while the reset is held, HN_TMO_REQ reads its value (no
                                  stale read word), HN_TMO_SNP the old or the interrupted
                                  value; then three writes and reads whose words all differ
                                  and HN_TMO_SNP read again (no replay, no read one access
                                  behind)
reg_core_reset             2741   rst_n alone (APB reset released, held 2 to 8 core cycles),
                                  the same 96 rounds (48 in soc-cluster) and 8 more. The access
                                  in flight completes exactly once within 200 APB cycles and is
                                  never executed after the reset (the register block page's
                                  table): a read returns its old value (executed before) or
                                  PSLVERR with PRDATA 0; after a write every register reads its
                                  reset value. Between accesses: the whole map at its reset
                                  values (HN_CTRL.EN written 1 just before: the replay once
                                  measured). A write started 0 to 7 core cycles into a
                                  10-cycle core reset: PSLVERR, PRDATA 0, not executed. Then
                                  the same sequence of differing words
reg_driver                 2750   ``sw/ehn_drv.c`` against the RTL (route below): ehn_read_info;
                                  ehn_bringup with the requirements' values (write order,
                                  resulting registers against a model given those values by
                                  the test); ehn_bringup refused with EN 1 (EHN_ERR_BUS) and
                                  for a port the build lacks (EHN_ERR_ARG, no write);
                                  ehn_fault_status, ehn_fault_clear; ehn_fault_log_read,
                                  ehn_fault_log_clear, ehn_inject (SF_DBL),
                                  ehn_inject_selftest, ehn_isolate: EHN_ERR_BUS, nothing
                                  changed (registers not built).
=========================  =====  ===========================================================

Route of the driver test: ``sw/ehn_drv.c`` is compiled by the test with
``gcc -std=c11 -O2 -Wall -Wextra -Werror -shared -fPIC`` into ``build/sw/<config>/libehn_drv.so``
and loaded with ctypes. Each driver call runs in a thread started by cocotb's ``bridge``; its
``read32``/``write32`` hooks are Python callbacks that run one APB access in the simulation
through cocotb's ``resume`` and return nonzero on PSLVERR. A build error of the driver fails
the test. The driver's fault-log, injection and isolation calls are expected to return
EHN_ERR_BUS until the safety manager exists; the injection self-test's detection path has
not run.

Run so far (edge-pair only, ``build/venv/bin/python dv/run.py --config edge-pair --test
NAME``): reg_map, reg_mode_lock and reg_driver pass; reg_apb_reset fails. From the second
round on (an APB reset after an odd number of accesses) every access returns the answer of
the access before it, whether the reset fell between accesses or into one. This fits the
header of ``ehn_cdc_hs`` (read, not traced in a waveform): each side's handshake toggle
resets with its own side's reset only, so an APB-only reset after an odd number of accesses
leaves the request and acknowledge toggles of both crossings unequal, which each crossing
takes for a word in flight (``doc/units/register_block.rst`` lists a one-sided reset as a
known weakness). soc-cluster was not run.

Run on the revision with the crossing ``ehn_cdc_rr`` and register-map revision 2.0 (edge-pair,
``dv/run.py --config edge-pair``): reg_apb_reset, reg_map, reg_bringup, reg_mode_lock,
reg_access, reg_driver and reg_driver_selftest pass; reg_core_reset fails on two answers
that differ from the register block page (README, Known issues: a read whose transfer starts
as a short core reset is asserted is executed after the reset; a write started during the
core reset is answered PSLVERR with PRDATA 1). On the RTL before the crossing was replaced,
reg_core_reset failed from its second round on (a core reset after an odd number of
accesses: every later read one access behind), the failure once measured. soc-cluster was
not run.

Deliberate test bugs for these tests, each a one-line change to ``rtl/regs/ehn_regs_core.v``
applied to a copy of the tree (never committed), run with the named tests in edge-pair:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Old text
     - New text
     - Result (edge-pair)
   * - ``assign cfg_locked = ctrl_en_q || !sts_idle_i;``
     - ``assign cfg_locked = ctrl_en_q;``
     - Caught by reg_mode_lock: "write HN_MODE = 0x00000001 strb 0xf (EN 0 busy: PROTO):
       PSLVERR 0, expected 1". reg_map passed (it never writes while the home is busy).
   * - ``{8{rq_strb[1]}}, {8{rq_strb[0]}}};`` (end of ``rq_bmask``)
     - ``{8{rq_strb[0]}}, {8{rq_strb[1]}}};``
     - Caught by reg_map: "read HN_MODE (after a write with PSTRB 0x1): PRDATA 0x00000000,
       expected 0x00000001". reg_driver passed (the driver writes whole words).
   * - ``(rq_wdata[FLT_N-1:0] & rq_bmask[FLT_N-1:0])`` (``flt_clr_bits``)
     - ``rq_wdata[FLT_N-1:0]``
     - Caught by reg_map: "read HN_FLT_STATUS (after the bit without its strobe): PRDATA
       0x00000000, expected 0x00000080". mem_read_error passed (it clears with every strobe).

Not covered by these tests: the fault-event path into HN_FLT_STATUS for sources other than
MEM_RESP (the testbench raises no other source at the top level), ``irq_fault`` and ``fault_n``
(checked by mem_read_error for MEM_RESP only), PPROT (not decoded), an APB master that drops
PSEL before PREADY, and the register tests in soc-cluster.

Safety and fault tests
----------------------

Written from ``doc/units/safety.rst`` (fault sources and classes, fault collector, timeouts,
error injection, port isolation), ``doc/registers.rst``, ``doc/units/ingress.rst`` ("Parity
and illegal messages", Safety) and ``doc/coherent_port.rst`` ("Error response"), never from
the RTL of the safety manager, snoop unit or tracker. Registers are reached through the
register model (``dv/env/ehn_fault_regs.py``: HN_FLT_STATUS, HN_FLT_LOG0-2 decoded,
HN_FLT_OVF, HN_ERRINJ, HN_ISO, HN_FLT_FATAL, the timeouts; ``FaultPins`` keeps the cycle of
every change of ``irq_fault`` and ``fault_n``). The scoreboard's model is told what a fault
does to a line: ``expect_fault_line`` (a line a fault made lost: any answer of its requests is
accepted, RSPH_ERR included, and its data, directory and snoop findings become notes; a
request never answered is still an error), ``expect_drop_next`` (the next REQ of a port is
dropped by an injection), ``expect_dir_error`` (as the directory-error tests).

Fault campaign (``dv/tests/top/ehn_fault_campaign.py``, the kinds in ``ehn_fault_kinds.py``):
one test per fault kind, so that a kind whose RTL is not built fails alone. Each runs 20
injections (soc-cluster: 4, for its simulation speed) in each of MESI, MOESI and MESIF (the
home reset and brought up again between modes; the model restarts in the new mode), on the
ports the kind applies to in turn; a timeout kind programs its own timer short (HN_TMO_SNP 64;
HN_TMO_MEM 400; HN_TMO_REQ 1000 with HN_TMO_MEM 0), the others keep their reset values (a slow
background operation raises no other timeout; a change restarts the time base, so the bound
holds for timers started after the write); in MOESI the kind's
source is added to HN_FLT_FATAL (CLASS FATAL, ``fault_n`` low). Background traffic runs on
every port throughout (loads, stores and replacements of four lines of its own against a data
shadow; the memory answers reads out of order by ID so that a slow read holds only its own ID);
kinds that act on "the next" lookup or REQ pause it around the injection. Per injection, on
fresh lines:

- detected: ``irq_fault`` rises within the kind's bound, counted from the event that starts
  it (below);
- logged: the source's HN_FLT_STATUS bit (and no bit the injection does not raise),
  HN_FLT_LOG0-2 {VALID, CLASS, SRC, PORT, TRK, ADDR} as the page's table says the source
  supplies them (a "--" field reads zero), ``fault_n`` low exactly for class FATAL; every
  fourth injection leaves the log uncleared and the next must find it unchanged with
  HN_FLT_OVF.OVF set;
- contained: the faulted request has its one expected answer, every port completes two more
  background operations within 4,000 cycles, and no test or model error appeared meanwhile;
- hang: the faulted request unanswered after 20,000 cycles (the mode's injections stop; the
  cycle watchdog then ends the test).

Then HN_FLT_STATUS and the log are cleared and ``irq_fault`` must fall. Metric lines per kind:
``fault_injections_<kind>`` (target >= 60 in edge-pair, 12 in soc-cluster: at least 500
injections over the nine kinds and both configurations, 540 of them in edge-pair),
``fault_detected_frac_<kind>`` and ``fault_contained_frac_<kind>`` (== 1.0),
``fault_hangs_<kind>`` (== 0); the campaign's figures are the sums over the kinds. The test
fails unless all four are met.

Bounds. Message faults (parity, illegal, CCP_PAR): 8 cycles from the message's handshake (9
from a line's last beat): the unit's registered event, the record stage and the collector
(event register in t, ``irq_fault`` in t+3: safety page, Latency), the rest for the ingress
path, which its page does not count. MEM_RESP: 8 cycles from the R last beat with the error.
Timeouts: 8P + 2 to 9P + 1 cycles to the due register, P = ceil(HN_TMO / 8) (the page's
mechanism: first tick 1 to P cycles after the start, eight more steps, one cycle for the
register; 4098 to 4609 for HN_TMO = 4096 as the page says), plus 4 to ``irq_fault``, counted from the start the test
sees (the snoop's handshake, the AR, the REQ) with 4 cycles either way for the unit's
registered start event. SF and TMO injections: 24 cycles from the REQ handshake of the
request that takes them (admission, allocation, lookup, collector).

=================  =====  ================================================================
Test               Seed   Kind (what is injected; what is expected)
=================  =====  ================================================================
fault_ccp_parity   4101   raw REQ with each field flipped (ERR, received txnid); raw
                          COMP_ACK with opcode, hid or parity flipped (dropped); WR_DATA
                          with dpar, cpar or poison flipped (written poisoned). CCP_PARITY,
                          PORT
fault_ccp_illegal  4102   raw REQ opcode 9-14 (ERR), crsp opcode 5-7 and cdat opcode 3
                          (dropped), GetS with crd = 1 and no credit (ERR). CCP_ILLEGAL,
                          PORT
fault_mem_resp     4103   SLVERR / DECERR on a read: DATA poisoned. MEM_RESP, TRK = ARID,
                          ADDR
fault_mem_tmo      4104   a read answered 900 cycles after AR: RSPH_ERR; MEM_TMO with PORT,
                          TRK = ARID, ADDR; the late R reported (MEM_RESP, OVF)
fault_snp_tmo      4105   the first MESI-class port silent for a line it holds in M;
                          another port reads it (Fwd-GetS), takes it (GetM) or writes it
                          back (RC PutV, Fwd-GetM): RSPH_ERR, the line written to memory
                          poisoned; SNP_TMO with PORT = the silent port, TRK = the snoop's
                          hid, ADDR
fault_req_tmo      4106   HN_ERRINJ TMO then a read, and a read answered 1500 cycles after
                          AR (HN_TMO_REQ 1000): report only, the read gets its DATA; REQ_TMO
                          with PORT, TRK = ARID, ADDR; SEL back to NONE
fault_sf_corr      4107   HN_ERRINJ SF_SGL then a read: normal answer; SF_CORR, CLASS CORR
                          (PORT, TRK and ADDR not checked: the page's table marks them
                          "--" while its record list gives the lookup's fields)
fault_sf_uncorr    4108   HN_ERRINJ SF_DBL then a read: served (SF_DBL flips way 0's state
                          word of the read's set: a line way 0 holds is recovered, recalled
                          from every MESI-class port, which the model takes as the
                          injection's recovery, ``expect_sf_dbl``); SF_UNCORR, FATAL at
                          reset, PORT, TRK = ARID, ADDR; SEL back to NONE
fault_inj_ccp_par  4109   HN_ERRINJ CCP_PAR for the port, then a raw GetS with good parity:
                          RSPH_ERR; CCP_PARITY with PORT; SEL back to NONE
fault_iop_proto    4110   IopRaw on each I/O port: AR and AW with AxBURST 3 or AxSIZE above
                          the width, FIXED of 4 beats, WRAP of 5, INCR across 4 KiB
                          (SLVERR), exclusive read and write (OKAY, normal data).
                          IOP_PROTO, PORT = {1, I/O port}, TRK and ADDR zero; counted
                          from the AR or AW handshake (8 cycles)
fault_mem_bresp    4111   a write-back (PutM, or PutV at the RC port's release) whose first
                          B is SLVERR or DECERR: MEM_RESP with ADDR, TRK zero; retried once
                          (two memory writes, the retry not poisoned); every fourth both
                          attempts fail (reported again: HN_FLT_OVF; the line lost).
                          Counted from the B (8 cycles)
fault_iso_auto     4112   HN_CTRL.ISO_AUTO = 1, CCP_PARITY in HN_FLT_FATAL: a raw GetS with
                          bad parity (RSPH_ERR), CCP_PARITY FATAL with PORT, HN_ISO bit of
                          the port set; the port's next read fenced (RSPH_ERR, no other
                          source); the client reset, HN_ISO_SWEEP.BUSY read until 0,
                          HN_STATUS.IDLE until 1, HN_ISO_CLR of the port and HN_ISO read
                          back 0, a read of a fresh line answered normally
fault_dir_state    4113   the MESI-class port's dirty line: its directory way rewritten
                          (test-only force of the RAM model, good ECC) to a state code
                          the mode has no state for (O in MESI and MESIF, F in MOESI);
                          another port reads it: DIR_STATE (FATAL at reset) with ADDR
                          (TRK not checked: the lookup's entry is not seen without an AR
                          or a snoop), the read answered once
=================  =====  ================================================================

Campaign totals: ``dv/run.py`` prints, after every test's METRIC lines,
``METRIC fault_injections`` (target >= 500 over the configurations run),
``fault_detected_frac`` and ``fault_contained_frac`` (== 1.0) and ``fault_hangs`` (== 0),
summed from the kinds' lines by ``dv/tests/top/ehn_fault_totals.py``; a selected kind's
test that printed no figures counts as none made and makes every total MISSED.

Other safety tests:

=========================  =====  ===========================================================
Test                       Seed   What it checks
=========================  =====  ===========================================================
safety_snp_tmo_example     4201   The requirements' example exactly: their bring-up (MOESI,
                                  HN_PORTCFG5.CLASS RC, HN_TMO_SNP 4096, HN_TMO_REQ 65536,
                                  HN_FLT_EN all, EN 1); entries 0 to 40 filled with reads
                                  answered 3,000 cycles after AR (their ARIDs must be 0 to
                                  40: the tracker takes the lowest free entry); port 3
                                  holds a line in M and goes silent; port 0's read takes
                                  entry 41 (Fwd-GetS hid 41); HN_FLT_LOG0-2 = {UNCORR,
                                  SNP_TMO, port 3, trk 41, addr} within 4098 to 4617 cycles
                                  of the snoop, irq_fault high, fault_n high, HN_FLT_STATUS
                                  SNP_TMO only, RSPH_ERR to port 0, the line written
                                  poisoned. edge-pair (two ports, 16 entries): the silent
                                  port is 0 (its only MESI-class port), the requester the RC
                                  port 1 (GetV, row GV2), the waiting entry 9 (41 mod 16)
                                  after nine filler reads; the log must read {UNCORR,
                                  SNP_TMO, port 0, trk 9, addr}
safety_isolation           4202   HN_ISO written for the first MESI-class port while the
                                  others run background traffic and it holds a line in M,
                                  one in E and three slow reads: the reads answered
                                  RSPH_ERR, a new request answered RSPH_ERR with no fault
                                  event, no snoop reaches it, another port's reads of its
                                  lines answered within 3,000 cycles and its dirty line
                                  written poisoned, the others complete at least 5
                                  operations each in 3,000 cycles; then its client is reset,
                                  the sweep waited for, HN_ISO_CLR of the port, HN_ISO reads
                                  0, and it reads and writes back fresh lines. Ends with
                                  SNP_TMO set (declared)
safety_iso_sw_hw           4205   HN_ISO written while the hardware isolates (ISO_AUTO, fatal
                                  CCP_PARITY): port I holds 128 lines in M, the memory's AW
                                  held (the sweep's poisoned write-backs wait); the driver's
                                  read-modify-write isolating O with I's automatic isolation
                                  between its read and its write: HN_ISO reads I and O;
                                  HN_ISO_SWEEP.BUSY and HN_STATUS.SWEEP_BUSY read 1; writes of
                                  0 and of the driver's release of I release nothing;
                                  HN_ISO_CLR of I during the sweep: PSLVERR, HN_ISO unchanged,
                                  BUSY 1 again after it; I's new read fenced; AW released:
                                  SETS_LEFT never rises while busy, 0 after, every owned line
                                  written poisoned; clients reset, HN_ISO_CLR of I and of O
                                  taken, fresh reads of both answered with memory's data
safety_two_faults          4206   ISO_AUTO, fatal CCP_PARITY: one raw GetS with bad parity on
                                  ports 0 and 1, taken in the same cycle (checked): one
                                  RSPH_ERR each; HN_ISO reads both; HN_FLT_STATUS CCP_PARITY
                                  only; HN_FLT_LOG0 {FATAL, CCP_PARITY, port 0}; HN_FLT_CNT's
                                  CCP_PARITY count 2; HN_FLT_OVF.OVF 1 with LOST bit
                                  CCP_PARITY; irq_fault 1, fault_n 0; both released (HN_ISO_CLR)
                                  and their fresh reads answered normally
safety_log_clear_race      4207   56 trials: fault A (port 0 parity) logged; HN_FLT_OVF written
                                  with CLR_LOG alone and fault B (port 1 parity) sent 0 to 55
                                  core cycles after the write's start: CCP_PARITY count 2, and
                                  either B logged (OVF 0) or the log empty with OVF 1 and LOST
                                  CCP_PARITY, never B with only its status bit; both outcomes
                                  must occur
safety_tmo_race            4203   A snoop timeout against the late answer: HN_TMO_SNP 64,
                                  the owner's forward handed to its client 52 to 99 cycles
                                  after the snoop (one trial each), the report watched on
                                  ehn_top's ``sm_tmo_err_valid``/``_kind``/``_trk``: without
                                  a report the read gets the owner's data and no fault; with
                                  one, exactly one RSPH_ERR, SNP_TMO, CCP_ILLEGAL exactly for
                                  an answer whose first beat came in the report's cycle or
                                  later, and then the line written poisoned. Fails unless
                                  some answer falls in the report's very cycle and trials
                                  fall on both sides of it
safety_mem_tmo_race        4204   A memory timeout against its late R: HN_TMO_MEM 400; a read
                                  of a fresh line per trial whose R comes L cycles after AR,
                                  L chosen so that the R's last beat falls -16 to +6 cycles
                                  from the report cycle predicted from the time base's phase
                                  (seen in the first trials' reports); ``sm_tmo_err_*``
                                  watched. Exactly one answer: RSPH_ERR with MEM_TMO and the
                                  late R reported (MEM_RESP) exactly when a report named the
                                  read's entry, else DATA with the memory's bytes and no
                                  status; one decision point (every DATA trial's R earlier,
                                  relative to its report, than every RSPH_ERR trial's). Fails
                                  unless both outcomes appear among the predicted trials
reg_driver_selftest        2751   ``ehn_inject_selftest`` of the C driver (route of
                                  reg_driver) with reads running on port 0: EHN_OK,
                                  HN_FLT_STATUS 0 afterwards; ``ehn_inject(SF_SGL)`` then
                                  ``ehn_fault_log_read`` gives SF_CORR; log and status
                                  cleared; ``ehn_isolate`` on and off read back in HN_ISO.
                                  Reads of the hooks are not checked against the register
                                  model (hardware changes SEL, status and log)
fwd_stray_other_port       5751   MESI, HN_TMO_SNP 200, ISO_AUTO with SNP_TMO fatal: port A
                                  owns L1 dirty, port B L2; A holds its SNP link; reader 1's
                                  read of L1 times out (error answer, A isolated); reader 2's
                                  read of L2 reuses the entry (checked from the snoops' hid)
                                  and waits at B (SNP held 150 cycles); A then answers its
                                  queued Fwd-GetS of L1 with L1's line. Checked: reader 2
                                  gets B's line of L2, unpoisoned, never L1's; CCP_ILLEGAL
                                  in HN_FLT_STATUS for the stray (doc/units/snoop.rst,
                                  Faults); A leaves isolation. Readers ports 2 and 3, or
                                  (fewer than four MESI-class ports) the I/O port; edge-pair
                                  programs port 1 MESI-class (HN_PORTCFG1.CLASS).
fwd_stray_same_port        5753   As fwd_stray_other_port with A owning both lines and no
                                  isolation: reader 2's Fwd-GetS of L2 queues behind the
                                  timed-out one of L1 with the same hid; A answers both, the
                                  late one first. Checked: reader 2 gets A's line of L2,
                                  never L1's; CCP_ILLEGAL for the late answer.
iso_dat_beat0_held         5761   MESI, the first MESI-class port P, a GetS of a fresh line.
iso_dat_beat1_held         5763   beat0: P holds its DAT link not ready with beat 0 on offer;
iso_comp_ack_held          5765   beat1: P takes beat 0 and holds the link before beat 1;
                                  comp_ack: P takes both beats and holds its COMP_ACK; then
                                  HN_ISO bit P. For 300 cycles the offered beat must stay
                                  offered with its payload unchanged (sampled each cycle;
                                  the bound link checkers check the same); then the hold is
                                  released. Checked: the line completes and the GetS gets
                                  exactly one answer, its DATA (no RSPH_ERR besides it:
                                  doc/coherent_port.rst, ordering rule 9); P leaves
                                  isolation; SNP_TMO at the end (the sweep's recall of P's
                                  E line meets the isolated owner).
mesif_fwd_clean_tmo        5771   MESIF, HN_TMO_SNP 256: port B reads L (E), port A reads it
                                  (A F, B S); A takes its snoops of L and never answers; the
                                  requester's GetS (a third MESI-class port, or B after its
                                  PutS: edge-pair programs port 1 MESI-class) is forwarded
                                  to A and times out. Checked: the requester answered
                                  (RSPH_ERR, or memory's line unpoisoned); no memory write
                                  of L after the request and memory's copy unchanged (an F
                                  line is clean: doc/units/safety.rst, Timeouts, poisons
                                  only for an owner); SNP_TMO at the end.
=========================  =====  ===========================================================

Run of atomic_inv_stall, litmus_mp_atomic_stall, fwd_stray_other_port, fwd_stray_same_port,
iso_dat_beat0_held, iso_dat_beat1_held, iso_comp_ack_held and mesif_fwd_clean_tmo on the RTL
before direct transfer waited for an ATOMIC's snoop collection, compared the forwarded line's
port with the forward's target, kept an isolated port's DAT offer and a committed DATA's
single answer, and told a MESIF forwarder from an owner (``dv/run.py --config edge-pair``
and ``--config quad-small``, the small point with four MESI-class ports): all eight fail in
both, each at its own check. atomic_inv_stall: the ATOMIC's DATA at cycle 633 (edge-pair) and
693 (quad-small), the holder's INV_ACK at 1012 and 1072, the line's memory write two cycles
after the DATA; litmus_mp_atomic_stall: the new flag, then the old D; both fwd_stray tests:
reader 2's read of L2 returns L1's value unpoisoned; iso_dat_beat0_held and _beat1_held:
the bound hdat checker (valid dropped before ready); iso_comp_ack_held: DATA, then RSPH_ERR
22 cycles later; mesif_fwd_clean_tmo: one poisoned memory write of L. soc-cluster was not
run (its simulator is built only at integration).

The same eight on the RTL with those repairs (a merge of the direct-transfer and tracker
repairs, ``dv/run.py --config edge-pair``): all eight pass. On an earlier state of those
repairs (without the late-answer count per entry and port and without the isolated port's
DAT offer), in edge-pair and quad-small: atomic_inv_stall, litmus_mp_atomic_stall,
fwd_stray_other_port, iso_comp_ack_held and mesif_fwd_clean_tmo pass; fwd_stray_same_port
fails at the data (reader 2 gets L1's value); iso_dat_beat0_held and iso_dat_beat1_held stop
at the hdat checker. quad-small was not run on the final state of the repairs.

Run on the revision with HN_ISO set and release, counts and lost flags and timers at one
eighth (edge-pair, ``dv/run.py --config edge-pair``, every bound checker): safety_two_faults,
safety_log_clear_race (56 trials: 49 with B logged, 7 with B flagged lost), safety_isolation,
safety_snp_tmo_example, safety_mem_tmo_race, fault_ccp_parity, fault_snp_tmo, fault_mem_tmo,
fault_req_tmo (60 injections each, detected, contained 1.0, no hang) pass, each with the
end-of-test fault check; safety_iso_sw_hw fails (the sweep status reads 0: the snoop filter's
sweep status inputs are tied 0 in ``ehn_top``, README, Known issues) and fault_iso_auto fails
as listed (the sweep's SNP_TMO beside CCP_PARITY, fault_detected_frac_iso_auto 0.55). On the
RTL before this revision safety_two_faults read HN_ISO 0x1 (only port 0 isolated: the merged
record) and safety_iso_sw_hw read HN_ISO 0x2 after the read-modify-write (the automatic
isolation undone), the failures the review found. A deliberate test bug applied to a copy of
``ehn_sm_flt.v`` (never committed: an event that finds the log full no longer sets LOST and
OVF) made safety_log_clear_race fail ("B neither logged nor reported lost", 14 of 56
trials). soc-cluster was not run.

Run so far (edge-pair only, ``build/venv/bin/python dv/run.py --config edge-pair --test
NAME``), on the RTL of this revision with the safety manager's timeouts, injection receivers,
isolation and records, the tracker's error completion and isolation, direct transfer's
timeout and isolation part and the directory-error recovery all built:

- pass: safety_snp_tmo_example, fault_snp_tmo, fault_mem_resp, fault_req_tmo and
  ingress_errors (fault_snp_tmo, fault_mem_resp, fault_req_tmo: 60 injections each,
  detected, logged and contained 1.0, no hang). Run on the same RTL before direct transfer's
  part was merged, and passing there: fault_ccp_parity, fault_ccp_illegal, fault_inj_ccp_par,
  fault_sf_corr, fault_sf_uncorr, reg_driver_selftest, reg_driver; the whole edge-pair suite
  was run once before the tracker's part was merged, and no test that passed before failed.
  These were not run again on the final RTL.
- fault_mem_tmo: every timeout detected, logged and contained; the late R after it is
  dropped but not reported (HN_FLT_STATUS without MEM_RESP, HN_FLT_OVF.OVF clear), which the
  safety page asks for ("a late answer ... reported as MEM_RESP (stray R or B)").
- safety_tmo_race: of 48 trials the sweep has trials without a report, with the forward's
  answer event (fwd_done, five cycles after the answer's first beat) in the report's cycle,
  and after it. Late answers one or two cycles after the report are not reported CCP_ILLEGAL
  and no poisoned write follows, and in some trials the read gets its DATA and then RSPH_ERR
  (two answers for one request).
- safety_isolation: the isolated port's three reads outstanding at the HN_ISO write get
  neither their DATA nor RSPH_ERR within 3,000 cycles (their memory lines come 2,000 cycles
  after AR and are discarded for the isolated port; no error answer follows), so the requests
  stay open; the scoreboard then reports the client's txnids reused after its reset.

Run on the same RTL (before the safety and I/O bridge work of that revision) with the
campaign's new kinds, ``dv/run.py --config edge-pair --jobs 2``:

- pass: fault_snp_tmo and fault_mem_resp again (60 injections each, 1.0, 1.0, 0), fault_ccp_parity,
  mem_read_error; fault_mem_bresp and fault_iso_auto after two testbench fixes (the model did
  not know the memory interface's one retry of a write answered BRESP SLVERR or DECERR; the
  reset client answered recalls of lines it had held before its reset with an error, where the
  safety page's reset client answers without data); see the note on fault_iso_auto below.
- fail, for functions this RTL does not have: fault_dir_state (no DIR_STATE event: irq_fault
  never rises); fault_iop_proto in its first version (the log's ADDR reads zero; the safety
  page's table now marks IOP_PROTO's ADDR "--", and the test expects zero); safety_tmo_race as
  rewritten (DATA and RSPH_ERR for one read, no CCP_ILLEGAL, no poisoned write);
  safety_mem_tmo_race (a report after the line was delivered: DATA then RSPH_ERR; the late R
  not reported MEM_RESP).

Not covered: a silent Inv-Ack sharer in edge-pair (one MESI-class port cannot make a line S;
soc-cluster's fault_snp_tmo has the ports but runs only reads, GetM and PutV); CCP_PAR
injection on the RSP and DAT links (the kind injects on REQ only, as the safety page's Error
injection section states it); a stray COMP, ERR or DATA for an I/O slot (the home never sends
one, and a test-only force of the bridge's inputs was not written); the WLAST disagreement
of IOP_PROTO. soc-cluster variants were not run here (the project does not build its
simulator in this work).

Requests closed by the error response
-------------------------------------

Written from ``doc/coherent_port.rst`` (Error response: RSPH_ERR closes the request, and a Get
so answered leaves the line as the client held it; ordering rule 9), ``doc/units/tracker.rst``
(Answers with the error response; Error completion, MEM and SNP kinds), ``doc/protocol.rst``
(Directory errors, rules 1 and 3), ``doc/units/safety.rst`` (Timeouts, Error injection, Port
isolation) and ``doc/integration.rst`` (Interrupt and fault handling; Memory ports: a memory
that stores poison answers reads of such a line SLVERR), never from the RTL. Shared parts:
``dv/tests/top/ehn_err_close.py`` (every wait for an answer bounded: a request left unanswered
is a failed check naming it, and the test then skips its drain, which would wait for that
request until the cycle watchdog), ``ehn_atomic_err.py``, ``ehn_tmo_holder.py``. The lines a
timeout makes lost are ``expect_fault_line`` lines for the scoreboard's model, so on them the
answers, data and poison are checked by the tests themselves (the model's directory and data
findings there are notes).

=========================  =====  ===========================================================
Test                       Seed   What it checks
=========================  =====  ===========================================================
atomic_err_recover         3417   A line held E alone; HN_ERRINJ1 WAY (the line's way, found
                                  in the filter's stored row), WORD STATE; SF_DBL; another
                                  port's ATOMIC ADD of the line (rule 1): RSPH_ERR once, the
                                  recovery's recall answered by every MESI-class port within
                                  4,000 cycles (the holder in I), HN_STATUS.IDLE 1 again; a
                                  second ATOMIC ADD served with the old line (memory's), the
                                  sum read back (the model's ALU). MESI
atomic_err_fence           3419   Two lines X, Z held E; WORD TAG on X's way, taken by
                                  another port's read of Z (a good way: served); an ATOMIC of
                                  a line Y of the set that misses (rule 3): RSPH_ERR once,
                                  HN_STATUS.IDLE 1 again; HN_SF_CLR of X's way (BUSY to 0);
                                  then the holder's read of Y served with memory's line within
                                  4,000 cycles, a second ATOMIC of Y with its old value, the
                                  sum read back. MESI
snp_tmo_inv_after_data     3451   MOESI, HN_TMO_SNP 256: A stores (M), B reads (GS7: A O, B
                                  S), B silent for the line, C's GetM (GM7): DATA grant M,
                                  ack count 1, A's line; SNP_TMO logged with B; the Inv-Ack
                                  relayed once; COMP_ACK; no other answer to C's txnid in
                                  800 cycles after it; C in M; after B's isolation, reset and
                                  release, A and B read C's line. Needs three MESI-class
                                  ports: skipped in edge-pair with a printed reason
tmo_holder_snp_mesi        3431   Per variant on a fresh line, HN_TMO_SNP 256: the first
tmo_holder_snp_moesi       3433   MESI-class port O stores (M) and is silent for the line;
tmo_holder_snp_mesif       3437   the second, Q, sends one GetM (MESIF also one GetS, row
                                  GS8): the forward to O, RSPH_ERR once, Q in I, SNP_TMO
                                  with O, the line written poisoned; memory then answers the
                                  line's reads SLVERR; O isolated, reset, released; Q's read,
                                  a third port's and O's each answered DATA, poisoned, within
                                  3,000 cycles. Needs two MESI-class ports: skipped in
                                  edge-pair (its one is the silent owner, and an RC requester
                                  is never a holder) with a printed reason
tmo_holder_mem             3441   HN_TMO_MEM 100, memory latency 20; a GetS and then a GetM of
                                  an uncached line answered 600 cycles after AR: RSPH_ERR
                                  once, MEM_TMO with the requester, the late R reported
                                  (MEM_RESP); then the requester's read and another port's
                                  (edge-pair: the RC port's GetV) each answered DATA with
                                  memory's line, unpoisoned. MESI
=========================  =====  ===========================================================

Run on the revision before the tracker's error-completion repair (``dv/run.py``'s build of
each configuration; edge-pair and quad-small, the small parameter point with four MESI-class
ports, 32 entries and a 64 x 4 filter; soc-cluster not run): every test fails there, each for
the fault it is written for:

- atomic_err_recover (edge-pair, quad-small): "0 recalls of 0x640001340 answered in 4000
  cycles (expected 1, one per MESI-class port); ... port 0 holds E (expected I)" (quad-small:
  expected 4, port 3) and "HN_STATUS.IDLE not 1 in 100 reads after the ATOMIC's RSPH_ERR";
- atomic_err_fence (edge-pair, quad-small): "HN_STATUS.IDLE not 1 in 100 reads after the
  ATOMIC's RSPH_ERR" and "another port's read of the line after the software clear ... not
  answered in 4000 cycles";
- snp_tmo_inv_after_data (quad-small): "port 2 client: RSP opcode 6 at cycle 911 for txnid 0,
  which has no outstanding request" and "port 2's GetM txnid 0 answered again after its
  COMP_ACK (cycle 907): hrsp opcodes [(6, 911)]" (the model: "ERR answers no outstanding
  request");
- tmo_holder_snp_mesi, _moesi, _mesif (quad-small): "GetM after a snoop timeout: the requester
  that got RSPH_ERR: port 1's read of 0x650000000 answered RSPH_ERR ..., expected DATA";
- tmo_holder_mem (edge-pair, quad-small): "GetS after a memory timeout: the requester that
  got RSPH_ERR: port 0's read of 0x650001000 answered RSPH_ERR ..., expected DATA".

Run on the revision with the tracker's error-completion repair (the ATOMIC's done wait, no
RSPH_ERR for a committed line, the directory repair steps RmvI and RmvS) merged, with the
scoreboard's model change of this section's revision (a lost line's COMP_ACK of an answer no
row of the model's stale entry explains is a note): every test above passes in edge-pair
(atomic_err_recover, atomic_err_fence, tmo_holder_mem) and quad-small (all seven);
tmo_holder_snp_moesi failed there before the model change ("port 0: COMP_ACK hid 1 matches no
DATA or GRANT awaiting it": the released owner's GetS met an illegal row of the model's entry,
which still named it owner). With the model change, safety_snp_tmo_example, safety_tmo_race,
safety_mem_tmo_race, fault_snp_tmo, fault_mem_tmo, dir_error_mesi and random_mix pass in
edge-pair on both revisions; in quad-small fault_snp_tmo fails before the repair ("store to
line 0x680000100 not performed after 4 requests": the requester of the GetM answered RSPH_ERR
stays owner, and its retries meet an illegal row) and passes after it, and
safety_snp_tmo_example fails on both ("port 3 txnid 0 line 0x6c00000c0 row GS1: RSPH_ERR for
a request its row GS1 serves", a filler read of the example's arrangement at this parameter
point; not traced). soc-cluster was not built or run.

In edge-pair the snoop-timeout holder tests and snp_tmo_inv_after_data are skipped (one
MESI-class port), as the README's known issues list. Not covered: the tracker unit bench's
model has no atomic unit and no directory-error action (only ``act_err``), so the repair's
change of the ATOMIC's done wait is tested at the top level only; the scoreboard's model
takes a timed-out line as lost (``expect_fault_line``), so the directory after a timeout is
checked only through the answers the tests read, not by the model.

Isolation release and response home IDs
---------------------------------------

Written from ``doc/units/safety.rst`` (Port isolation, Leaving isolation),
``doc/units/snoop_filter.rst`` (Isolation sweep), ``doc/coherent_port.rst`` (Links, RSP home
to client; ordering rule 9).

=========================  =====  ===========================================================
Test                       Seed   What it checks
=========================  =====  ===========================================================
iso_release_mesif_fwd      3307   MESIF. Ports A, B, C (the first three MESI-class ports):
                                  four clean lines read by B (E) then A (A in F, B in S); A
                                  isolated, its client reset, the sweep and HN_STATUS.IDLE
                                  waited for, HN_ISO_CLR of A accepted; then at once A GetS
                                  L0, C GetM L1, B GetM L2, C GetS L3. Every request answered
                                  within 3,000 cycles, none RSPH_ERR; both GetS get memory's
                                  data unpoisoned, with a memory read of the line after the
                                  release and no Fwd-GetS of it (no port holds it in F).
                                  The model is told of the release (``release_port``: A
                                  out of the lines' sharers, F without A becoming S).
                                  Skipped where fewer than three MESI-class ports exist
                                  (edge-pair: one), with its reason printed
rsp_hid_zero               3801   PUT_ACK of a PutE and of a PutM (first MESI-class port),
                                  COMP of a PutV (first RC port; port 5, or the last port, is
                                  programmed RC where none is), and with a second MESI-class
                                  port an INV_ACK relayed to a GetM from S: each seen, and
                                  every RSP home-to-client message other than GRANT carries
                                  hid 0. The relay step is not run in edge-pair (one
                                  MESI-class port; the test prints NOT RUN with the reason)
iso_rsp_burst              3802   MESI. The first MESI-class port sends 8 GetS of distinct
                                  lines (12 where TRK_DEPTH is 32 or more, as soc-cluster's
                                  128), answered by memory 400 cycles after AR; its client
                                  takes RSP and DAT in every cycle; HN_ISO of the port is
                                  written once every read has reached memory. Every read is
                                  answered exactly once (its DATA or RSPH_ERR, by txnid)
                                  within 3,000 cycles; then the port leaves isolation.
                                  Ends with SNP_TMO (the sweep's recalls of the lines the
                                  port was granted E meet the isolated port)
=========================  =====  ===========================================================

Bound property (``ehn_ccp_port_chk``, every coherent port, every test): ``ccp_hrsp_hid_zero``,
an RSP home-to-client message other than GRANT has hid 0 (PUT_ACK, INV_ACK, RETRY, CREDIT,
COMP, RSPH_ERR).

Run on the RTL before the repairs these checks were written for (``dv/run.py --config
edge-pair``; the three-port cases also at a small parameter point with four MESI-class ports,
N_CCP 4, N_MEM 2, TRK_DEPTH 32, SF_SETS 64, SF_WAYS 4, which is not a shipped configuration;
soc-cluster was not built):

- rsp_hid_zero fails in both: ``ccp_hrsp_hid_zero`` stops the simulation at the PutE's PUT_ACK
  with hid 1 (an earlier version without the held read stopped at a relayed INV_ACK with hid
  1 at the four-port point, and passed in edge-pair, where every answer took entry 0).
- iso_rsp_burst fails in both: 2 of 8 reads (edge-pair) and 3 of 12 (four ports) get neither
  DATA nor RSPH_ERR within 3,000 cycles.
- iso_release_mesif_fwd (four ports): the released port's GetS is answered RSPH_ERR and the
  other port's GetS is forwarded to it as Fwd-GetS although it holds the line in I; the run
  then stops at ``ccp_hrsp_hid_zero`` (a relayed INV_ACK with hid 1). Skipped in edge-pair.
- The existing edge-pair tests with the new property (82 of the 132 run; the run was stopped
  to free the machine for the builds of the repaired tree): 56 stop at
  ``ccp_hrsp_hid_zero`` (a PUT_ACK, COMP or relayed INV_ACK with its tracker entry, first
  entries 1 to 13): litmus_kinds_mesi, litmus_kinds_moesi, litmus_kinds_mesif,
  litmus_rc_same_port, litmus_mesi, litmus_moesi, litmus_mesif, many_lines_mesi,
  many_lines_moesi, many_lines_mesif, fault_mem_tmo, fault_req_tmo, share_mesi, share_moesi,
  share_mesif, fault_iso_auto, random_mix, random_mix_shared, fault_sf_uncorr, fault_snp_tmo,
  fault_dir_state, fault_mem_bresp, ingress_link_errors, fault_sf_corr, fault_mem_resp,
  fault_ccp_parity, fault_inj_ccp_par, set_pressure, fault_iop_proto, race_evict_sweep_mesi,
  race_evict_sweep_moesi, race_evict_sweep_mesif, ingress_errors, deep_outstanding_io,
  atomic_hammer, sf_lookup_rate_top, fault_ccp_illegal, inj_tmo_req, stalled_client_kinds,
  iob_race, iob_race_moesi, iob_race_mesif, inj_sf_way, inj_sf_tag, ingress_client_reset,
  iob_merge, iob_merge_moesi, iob_merge_mesif, atomic_alu, deep_outstanding,
  mem_latency_spread, mem_b_reorder, inj_dir_state, inj_link_parity, inj_tmo_snp and
  rsp_hid_zero; 23 pass (among them write_back, read_miss, rc_getv_putv, safety_isolation,
  safety_iso_sw_hw, reg_core_reset: no response other than GRANT with a hid other than 0
  reached the checker in them);
  inj_link_rsp fails with its listed watchdog. The other 50 were not run with the property
  on this RTL.

Run on a scratch merge of these tests with the repairs of the isolation sweep, the tracker's
response drop, the home IDs and the crossing (not committed; the same two builds): edge-pair
rsp_hid_zero, iso_rsp_burst, write_back, read_miss, random_mix, rc_getv_putv,
safety_isolation, share_mesi and reg_core_reset pass (iso_release_mesif_fwd skipped), and of
the tests the property stopped on the present RTL litmus_mesi, many_lines_mesi, fault_req_tmo,
share_moesi, share_mesif, fault_snp_tmo, ingress_errors, random_mix_shared,
race_evict_sweep_mesi, atomic_alu, mem_b_reorder, iob_race and safety_iso_sw_hw pass and
fault_iso_auto fails with its listed known issue only; at the
four-port point rsp_hid_zero, iso_rsp_burst, iso_release_mesif_fwd, write_back and share_mesi
pass; the pure-Python tests (``dv/tests/model``,
``dv/tests/selftest``) pass.

Committed lines at a timeout or an isolation
--------------------------------------------

Each request gets exactly one answer (DATA or RSPH_ERR) when a line of its entry is on its
way to the requester at a snoop timeout or an isolation, and an owner's dirty line is not lost
(``doc/units/safety.rst``, Timeouts and Port isolation; ``doc/units/direct_transfer.rst``;
``doc/coherent_port.rst``, ordering rule 9). A timeout of what an answer does not need leaves
the answer as it is: the O owner's GetM (row GM6, GRANT, no line) keeps its GRANT M at a
memory timeout of its speculative read and at a snoop timeout of a sharer's Inv
(``doc/units/tracker.rst``, Error completion), and the owner's later Put is answered PUT_ACK.
Expected values from the pages and the reference model (its ALU; for GM6 its rows, with a
silent sharer's Inv counted as answered by the timeout, ``expect_snp_tmo``).

=========================  =====  ===========================================================
Test                       Seed   What it checks
=========================  =====  ===========================================================
atomic_o_sharer_tmo        3467   MOESI. Owner A holds a line in O, sharer B in S and never
                                  answers snoops of it; C sends ATOMIC ADD (row AT3); A
                                  answers the Fwd-GetM at once. C answered once (DATA with
                                  A's line, or RSPH_ERR), SNP_TMO naming B, A's dirty line
                                  neither lost nor replaced by memory's older copy. Skipped
                                  where fewer than three MESI-class ports exist (edge-pair)
iso_dat_committed          3811   MESI. The first MESI-class port sends eight GetS of fresh
                                  lines while its client takes DAT one cycle in sixteen;
                                  HN_ISO of the port once the first line has reached it.
                                  Every read answered exactly once within 3,000 cycles, then
                                  the port leaves isolation
iso_atomic_held            3823   An ATOMIC of the first MESI-class port whose line waits for
                                  a sharer's Inv-Ack; HN_ISO of the requester meanwhile. The
                                  ATOMIC answered exactly once (RSPH_ERR or DATA)
err_grant_mem_moesi        4441   MOESI, memory reads in 10 to 30 cycles. P stores to L (M),
                                  S reads it (P in O, S in S), P reads four lines (E); then
                                  HN_TMO_MEM 200 and reads 400 to 450 cycles; P holds hrsp
                                  ready low 900 cycles, sends PutE of the four and 20 cycles
                                  later GetM of L (GM6). MEM_TMO with P and L seen during the
                                  stall; then GRANT M with ack count 1 (no RSPH_ERR), one
                                  Inv-Ack relayed, COMP_ACK, P in M, PutEs PUT_ACK, MEM_RESP;
                                  P's PutM of L answered PUT_ACK, memory holds P's line, S
                                  reads it; HN_FLT_STATUS exactly MEM_TMO and MEM_RESP. The
                                  model checks L in full
err_grant_mem_early_moesi  4449   As err_grant_mem_moesi with HN_TMO_MEM 1 (the read due 3
                                  to 10 cycles after its AR, perhaps before the lookup's
                                  action; the ports do not show which came first): the
                                  same checks
err_grant_snp_moesi        4443   As err_grant_mem_moesi with memory fast and HN_TMO_SNP 256,
                                  S silent for L (the model told: expect_snp_tmo): SNP_TMO
                                  with S and L seen during the stall; GRANT M, ack count 1,
                                  the missing Inv-Ack relayed once, COMP_ACK, P in M; S
                                  isolated, reset and released; P's PutM PUT_ACK, memory
                                  holds P's line, S reads it; HN_FLT_STATUS exactly SNP_TMO
err_grant_snp_late_moesi   4447   As err_grant_snp_moesi, and S sends its INV_ACK after the
                                  timeout, before the GRANT: CCP_ILLEGAL with S logged within
                                  200 cycles, one Inv-Ack relayed to P (not two);
                                  HN_FLT_STATUS exactly SNP_TMO and CCP_ILLEGAL. The four
                                  need two MESI-class ports: skipped in edge-pair
=========================  =====  ===========================================================

Results on the RTL before the repair of direct transfer's commits (edge-pair, and a 4-port
parameter point that is not committed): atomic_o_sharer_tmo not answered in 3,000 cycles;
iso_dat_committed 3 of 8 reads (edge-pair) and 6 of 8 (four ports) not answered exactly once;
iso_atomic_held 0 RSPH_ERR and 0 DATA. After it: all three pass in edge-pair (the first
skipped) and at the 4-port point, and in soc-cluster on the integration build with the earlier
crossing (``dv/run.py``, the iso_*, atomic_*, tmo_*, fault_*_tmo, safety_*, mem_*, race_* and
share_* tests: 63 pass, atomic_throughput at its listed figure).

Results of the four err_grant tests (``dv/run.py``; quad-small, a four-port all-MESI
parameter point with 32 entries and a 64 x 4 filter that is not committed, and edge-pair;
soc-cluster not built): on the RTL before the tracker's rule that a timeout fails only an
answer that needs what timed out, all four fail in quad-small: P's GetM answered RSPH_ERR
once the stall ended (err_grant_mem_moesi: "port 0 txnid 9 line 0x65a000000 row GM6: RSPH_ERR
for a request its row GM6 serves: expected GRANT, observed ERR"; MEM_TMO seen at cycle 852,
hrsp taken again at 1480, the ERR at 1488), P kept O, its PutO was answered RSPH_ERR and
HN_FLT_STATUS read 0xc2 (CCP_ILLEGAL, MEM_TMO, MEM_RESP) where 0xc0 was expected; the snoop
kinds the same with SNP_TMO. With that rule all four pass in quad-small. In edge-pair all four
are skipped, as the README's known issues list. A probe on the repaired RTL (not committed):
err_grant_snp_moesi without ``expect_snp_tmo`` fails on the model ("INV to port 1 not
answered"; SWMR {0: 'M', 1: 'S'}), so the model's timed-out Inv is exercised there.

Memory timer after memory's answer; relays to an isolated requester
--------------------------------------------------------------------

HN_TMO_MEM times AR or AW to the last R beat or B (``doc/registers.rst``; ``doc/units/
safety.rst``, Timeouts), so a line that memory has answered and that then waits for a
client's bounded stall (``doc/coherent_port.rst``, ordering rule 3) is answered with its DATA
and raises no fault. A GetM answered DATA with an ack count completes when that many
INV_ACKs have been relayed, and an isolated requester's DATA already offered is its one
answer (``doc/coherent_port.rst``; ``doc/units/safety.rst``, Port isolation). Common parts:
``ehn_dat_stall_tmo.py`` and ``ehn_iso_getm_relay.py``.

=========================  =====  ===========================================================
Test                       Seed   What it checks
=========================  =====  ===========================================================
dat_stall_mem_tmo          4519   MESI, HN_TMO_MEM 300, memory answering reads in 10 to 30
                                  cycles. The first MESI-class port holds DAT not ready for
                                  1,500 cycles and sends 8 GetS of fresh lines meanwhile:
                                  8 DATA with memory's values, no RSPH_ERR, HN_FLT_STATUS 0
dat_stall_mem_tmo_getv     4515   As dat_stall_mem_tmo on an RC client (8 GetV; the last
                                  port programmed RC where the configuration has none)
atomic_dat_stall_mem_tmo   4513   As dat_stall_mem_tmo with 4 ATOMIC ADD of fresh lines: each
                                  old line as DATA, memory holding the model's results,
                                  HN_FLT_STATUS 0
atomic_snp_stall_mem_tmo   4517   4 ATOMIC ADD of lines a second MESI-class port holds alone
                                  in S, that port's SNP link held 1,500 cycles (row AT2):
                                  as atomic_dat_stall_mem_tmo. Skipped where fewer than two
                                  MESI-class ports exist (edge-pair)
iso_getm_relay             4521   MESI. Ports B and C in S; B's SNP held 400 cycles; A's GetM
                                  gets DATA M with ack count 2 and C's INV_ACK; HN_ISO of A;
                                  A keeps taking RSP. The second INV_ACK reaches A, its GetM
                                  completes with one COMP_ACK, one DATA and no RSPH_ERR; A
                                  leaves isolation, the home is idle, HN_FLT_STATUS holds
                                  SNP_TMO only (the sweep's recall of L from its isolated
                                  owner, logged with port A and L). Skipped where fewer than
                                  three MESI-class ports exist (edge-pair)
iso_getm_relay_rsp_stop    4523   As iso_getm_relay, A's RSP link held not ready from the
                                  HN_ISO write on: HN_STATUS.TRK_IDLE within 3,256 cycles of
                                  B's INV_ACK (no hang), no RSPH_ERR after the DATA, and with
                                  A still stopped B's GetM of a line C shares (one INV_ACK
                                  relayed to B) completes; A then takes RSP again 200 cycles
                                  before its release. Skipped in edge-pair
=========================  =====  ===========================================================

Results on the RTL before the repairs (edge-pair and the 4-port parameter point that is not
committed): dat_stall_mem_tmo and dat_stall_mem_tmo_getv fail with 1 DATA and 7 RSPH_ERR and
HN_FLT_STATUS MEM_TMO and MEM_RESP; iso_getm_relay (4-port point) fails with the GetM not
complete 3,000 cycles after the other sharer's INV_ACK, one INV_ACK of two relayed;
atomic_dat_stall_mem_tmo, atomic_snp_stall_mem_tmo and iso_getm_relay_rsp_stop pass there
(an ATOMIC's held line restarts the memory timer, and the entry of a requester that stopped
taking RSP closed), so they guard the repairs rather than show the faults.
With the memory timer stopped at the read line's arrival in direct transfer: the four memory
timer tests pass in edge-pair (atomic_snp_stall_mem_tmo skipped) and at the 4-port point,
with 8 DATA and HN_FLT_STATUS 0.
With relays to an isolated requester sent while its client takes RSP (4-port point):
iso_getm_relay passes (INV_ACKs at cycles 587 and 882, COMP_ACK at 883, HN_FLT_STATUS SNP_TMO
only); iso_getm_relay_rsp_stop fails its fault check with HN_FLT_STATUS CCP_ILLEGAL and
SNP_TMO: the GetM's entry (hid 1) frees when the last Inv-Ack is counted while its relay
waits on A's held RSP link, port B's next requests take hid 1, and A's COMP_ACK after the
relay (cycle 1337, as ordering rule 6 asks) names B's entry. With an isolated port's COMP_ACK
that names another requester's entry no longer reported (``doc/units/tracker.rst``,
Isolation), on the integrated RTL at the 4-port point: iso_getm_relay, iso_getm_relay_rsp_stop,
the four err_grant tests, dat_stall_mem_tmo, atomic_snp_stall_mem_tmo, iso_comp_ack_held and
safety_isolation pass. The whole soc-cluster suite ran on the integrated RTL one commit before
that change (without the memory timer and relay tests): every test passed or failed only as
the README's known issues list.

No INV_ACK after the RSPH_ERR that closed its request
------------------------------------------------------

An RSPH_ERR closes its request and no INV_ACK with its txnid follows it on the RSP link,
whatever answered it RSPH_ERR: Inv-Acks relayed for the request come before it and later ones
are dropped, so a client that reuses the txnid at once counts only its new request's Inv-Acks
(``doc/coherent_port.rst``, Error response and ordering rule 10; ``doc/units/safety.rst``,
Timeouts and Port isolation). Common parts: ``ehn_err_relay_mem.py``, ``ehn_err_relay_iso.py``,
``ehn_err_relay_snp.py`` and, for the other paths by which a GetM is answered RSPH_ERR while
Inv-Acks are relayed for it, ``ehn_err_relay_paths.py``. Every test counts the answers of the
request's txnid on the requester's RSP and DAT links itself, besides the reference model and
the client agent.

=========================  =====  ===========================================================
Test                       Seed   What it checks
=========================  =====  ===========================================================
err_relay_mem              4931   MESI, HN_TMO_MEM 200, memory reads 400 to 450 cycles. B and
                                  C (edge-pair: A and B, port 1 programmed MESI-class) hold L
                                  and L2 in S; B's SNP held 1,000 cycles; A's GetM of L (GM2)
                                  answered RSPH_ERR (MEM_TMO). Then memory 10 to 30 cycles,
                                  HN_TMO_MEM 4096, C's SNP held 1,800 cycles (edge-pair: B's
                                  hold runs on) and A's GetM of L2 with the same txnid: no
                                  INV_ACK with it between the RSPH_ERR and that GetM, then
                                  exactly its ack count, each after one of L2's sharers'
                                  Inv-Acks, COMP_ACK after the last, A in M with its store;
                                  HN_FLT_STATUS MEM_TMO and MEM_RESP
err_relay_iso              4933   MESI; A holds its RSP link not ready 200 cycles; memory
                                  answers L after 720 cycles. Three MESI-class ports: B, C
                                  in S of L, A's GetM (two Inv-Acks relayed), HN_ISO bit A
                                  in the hold. Two (edge-pair, port 1 programmed MESI-class):
                                  A, B in S of L0 and L; A's GetM of L0 (DATA at once, its
                                  relayed INV_ACK the held link's first message), then its
                                  GetM of L (one relay), HN_ISO. Expected for L's txnid: one
                                  RSPH_ERR, no INV_ACK after it (ordering rule 10), no DATA;
                                  L0's GetM its DATA and one INV_ACK; after the release the
                                  home idle, HN_FLT_STATUS SNP_TMO only
err_relay_iso_pair         4934   err_relay_iso's two-port form in every configuration (the
                                  first two MESI-class ports, the others idle)
err_relay_snp_moesi        4953   MOESI, HN_TMO_SNP 256. O stores to L, S1 and S2 read it
                                  (O, S, S); O silent for L; R holds RSP not ready 700
                                  cycles and sends GetM (GM7). During the stall: Fwd-GetM
                                  and two Invs, both INV_ACKs, SNP_TMO logged with O and L.
                                  Then on R's RSP link for the txnid one RSPH_ERR, every
                                  INV_ACK before it, none after, no DATA; O's line written
                                  poisoned; HN_FLT_STATUS SNP_TMO only; O isolated, reset
                                  and released; R's read granted E, poisoned, no snoop
                                  (DIR_I); home idle. Skipped where fewer than four
                                  MESI-class ports exist (edge-pair)
err_relay_relook_mem       7491   MESI; ways of L's set damaged so that the GetM's lookups
                                  wait on their recovery, HN_TMO_MEM 1, memory 400 cycles, one
                                  sharer's SNP held 600 cycles: the re-lookup's read times out
                                  after its action. One RSPH_ERR and no INV_ACK after it; a
                                  GetM of L2 reusing the txnid completes after its own
                                  sharer's Inv-Ack; the directory repaired (a read served as
                                  DIR_I); SF_UNCORR, MEM_TMO and MEM_RESP logged
err_relay_auto_iso         7492   MESI; the requester's RSP link held 300 cycles, a REQ with
                                  bad parity from it with ISO_AUTO set: INV_ACKs only before
                                  the isolation's RSPH_ERR, the late sharer's Inv-Ack dropped;
                                  release, the poisoned recall, a read served as DIR_I
err_relay_late_sharer      7493   MOESI; a silent O owner and one silent sharer, HN_TMO_SNP
                                  256; the sharer's late Inv-Ack sent after the RSPH_ERR is
                                  not relayed; the txnid reused at once; CCP_ILLEGAL logged.
                                  Skipped where fewer than four MESI-class ports exist
                                  (edge-pair)
err_relay_grant_iso        7494   MOESI; six PutE ahead of an O owner's GetM (GM6), the RSP
                                  link held 180 cycles, software isolation: the pending GRANT
                                  becomes RSPH_ERR and no INV_ACK follows it
=========================  =====  ===========================================================

The protocol checker bound on every coherent port (``ehn_ccp_port_chk``) keeps, per txnid,
whether an RSPH_ERR closed the request and no REQ of the txnid taken with good parity has
reopened it; it fails ``ccp_inv_ack_after_err`` at an INV_ACK of a closed txnid, and
``ccp_inv_ack_count`` when a request is relayed more INV_ACKs than the ack count of its DATA
or GRANT. An ERR that may answer a REQ taken with bad parity closes nothing, and a txnid
reused while its previous request could still be relayed to (a client reset while the home
runs) is not checked until a clean reuse (the checker's header states these limits). The
client agent reports an INV_ACK that follows its txnid's RSPH_ERR before the txnid is reused.
Task ``rsp_order`` of the block proofs (Formal proofs of control blocks) proves the RSP output's
part of the rule.

Results on the RTL before the mend (edge-pair, and the 4-port MESI/MOESI parameter point that
is not committed): err_relay_mem fails in both (edge-pair: two INV_ACKs with the reused txnid
for an ack count of 1, at +1,007 and +1,008 from the first GetM; 4-port point: three for an
ack count of 2 and the COMP_ACK at +1,009 while port 2 still held L2 in S, single-writer
broken); err_relay_iso fails at the 4-port point (A's RSP link took INV_ACK at 808, RSPH_ERR at
809, INV_ACK at 810) and in its two-port form in edge-pair (RSPH_ERR at 879, INV_ACK at 880),
as err_relay_iso_pair does in both; err_relay_snp_moesi fails at the 4-port point (INV_ACK
1328, RSPH_ERR 1329, INV_ACK 1330); err_relay_relook_mem fails in both (two INV_ACKs for an
ack count of 1); err_relay_auto_iso fails at the 4-port point (INV_ACK 1198, RSPH_ERR 1200,
INV_ACK 1201) and passes in edge-pair (its one relay went first); err_relay_late_sharer and
err_relay_grant_iso pass (those paths had no fault). The task rsp_order fails there (a relay
written four steps before the chosen RSPH_ERR still queued when the RSPH_ERR leaves), and the
port checker's ``ccp_inv_ack_after_err`` fired at the 4-port point on copies with the relay
kill ignored. With the snoop unit dropping the relays of every entry answered RSPH_ERR
(``doc/units/snoop.rst``, Relays) and the RSP output holding a tracker RSPH_ERR behind the
relays queued before it (``doc/units/ingress.rst``, Response output), on the integrated RTL:
all eight tests pass in soc-cluster, in edge-pair (err_relay_snp_moesi and
err_relay_late_sharer skipped, as the README's known issues list) and at the 4-port point;
rsp_order passes (87 s) and its Verilator bench passes seeds 1 to 3; the whole soc-cluster
suite (171 simulations) and the whole edge-pair suite with its unit benches and pure-Python
tests passed or failed only as the README's known issues list. The port checker's final form
(each cycle updates only the txnids its transfers name) fired ``ccp_inv_ack_after_err`` on
err_relay_iso and ``ccp_inv_ack_count`` on err_relay_mem and err_relay_relook_mem in edge-pair
on the RTL before the mend, passed random_mix_shared and three of the tests above in
soc-cluster on the integrated RTL, and ran in both suites of the README's last .ci/run.

Admission and register-injection tests
--------------------------------------

Written from ``doc/units/ingress.rst`` (Admission, retry and credit; Configuration),
``doc/units/iobridge.rst`` (Sizes), ``doc/units/safety.rst`` (Fault sources and classes, Error
injection, Timeouts), ``doc/registers.rst`` and the register addresses agreed for this revision
of the map (HN_IOCFG 0x080: the I/O class's WEIGHT and LIMIT; HN_POOLCAP 0x084: CAP, the
per-port cap on the shared pool; HN_ERRINJ1 0x054: the way, word, entry or link an injection
selects). HN_IOCFG and HN_POOLCAP are not in this revision's register map (the admission
change that added them was taken out before landing: README, Known issues), so
deep_outstanding_io and stalled_client_full_pool fail on their names, listed. Registers, fields, SEL values and field encodings are taken from the register
description by name; a name it lacks fails the test with the names looked for (a check that
cannot run fails). Helpers: ``ehn_admit.py`` (the admission registers, the effective cap and
I/O limit, expected entries per requester by weight with caps, water filling) and
``ehn_reg_inject.py`` (the injection kinds, on the fault campaign's frame of
``ehn_fault_campaign.py``: background traffic on every port, MESI, MOESI and MESIF, MOESI
with the kind's source fatal, detection bound, log, containment and hang per injection).

==============================  =====  ========================================================
Test                            Seed   What it checks
==============================  =====  ========================================================
deep_outstanding_io             3411   deep_outstanding's 40 reads per coherent port and weights,
                                       beside 16 full-line reads outstanding per I/O port
                                       (AxiMaster, IDs 0 to 15), HN_IOCFG.WEIGHT 2, LIMIT and
                                       HN_POOLCAP.CAP at their defaults: each requester's share of
                                       the lines in cycles 1,500 to 5,000 within 0.08 of its
                                       expected entries (reserve plus weighted, capped pool part)
                                       over their sum, the I/O ports as one class; every coherent
                                       read within deep_outstanding's bound, every I/O read within
                                       2 x 16 x N_IOP / E_io x 120 + 120 cycles; all data against
                                       the initial pattern. Without HN_IOCFG the traffic still runs
                                       (I/O weight 1, not counted) and the coherent shares and
                                       bounds are checked
stalled_client_full_pool        3311   The first MESI-class port reads RSV_PORT + CAP + 2 fresh
                                       lines with hdat held (it must hold exactly RSV_PORT + CAP
                                       entries, the other two retried), then holds hrsp as well
                                       (PutE of lines it holds in E), then SNP as well (the other
                                       ports ask for lines it holds in M); the other ports'
                                       completions per cycle over 1,000 cycles at each step
                                       against their baseline: ``stalled_client_rate_ratio``
                                       (worst) >= 0.9; none of the stalled client's requests
                                       completes during the holds; after the release every
                                       result is checked, memory against the shadow
iop_read_throughput_single_id   5211   INCR bursts of 16 beats at the full width, all ARID 0, 12
                                       at a time per I/O port; R beats per cycle in the steady
                                       window as lines per cycle: ``iop_read_throughput_single_id``
                                       >= 0.9 x min(N_IOP x IOP_DATA_W / 512, N_MEM x 0.5) (0.1125
                                       edge-pair, 0.9 soc-cluster), failing in both; every beat
                                       against the initial pattern
inj_sf_way                      4321   SF_DBL with HN_ERRINJ1 WAY w and WORD STATE or SHARERS (in
                                       turn over the modes): a set filled by the first MESI-class
                                       port in M, another port reads one of its lines: SF_UNCORR,
                                       PORT the reader, ADDR the read's line, and WAY w with ASET 0
                                       (the round's requirement that a directory error's record
                                       names its way; the safety page's table gives SF_UNCORR no
                                       WAY); the read answered once
inj_sf_tag                      4322   As inj_sf_way with WORD TAG: SF_UNCORR and DIR_TAG set; a
                                       DIR_TAG record with WAY w, ASET 1 and ADDR the set index, or
                                       the SF_UNCORR record of inj_sf_way when it came first;
                                       HN_SF_CLR of the way, BUSY read until 0
inj_link_parity                 4323   CCP_PAR with HN_ERRINJ1 LINK REQ, DAT and SNP in turn per
                                       port (REQ and DAT on an RC port; SNP needs two MESI-class
                                       ports, so not in edge-pair): REQ one RSPH_ERR; DAT the write-
                                       back answered once, its line lost to the model (CCP_TMO
                                       allowed); SNP p's INV_ACK for q's write dropped, q answered
                                       once (SNP_TMO allowed); CCP_PARITY with PORT p
inj_link_rsp                    4330   CCP_PAR with LINK RSP on a MESI-class port: the COMP_ACK of a
                                       read dropped, CCP_PARITY with PORT p, the read has its DATA;
                                       the port's later traffic must complete and the home be idle
                                       at the end (the safety page lists the dropped COMP_ACK's
                                       waiting entry as a known weakness)
inj_tmo_req, inj_tmo_snp,       4324,  A read's entry seen first (its ARID, the memory answering 900
inj_tmo_mem                     4325,  cycles after AR; for the snoop kind its snoop's hid, the
                                4326   owner silent), then HN_ERRINJ1 ENTRY_SEL 1 and ENTRY, and
                                       HN_ERRINJ SEL TMO with KIND REQ, SNP or MEM: irq_fault within
                                       64 cycles of the HN_ERRINJ write's start; REQ_TMO report only
                                       (DATA), MEM_TMO RSPH_ERR and the late R as MEM_RESP with OVF,
                                       SNP_TMO RSPH_ERR and the owner's line written poisoned; PORT,
                                       TRK (the entry) and ADDR in the log
inj_mem_resp                    4327   SEL MEM_RESP with PORT the memory port of a read's AR: DATA
                                       poisoned, MEM_RESP with TRK the ARID and ADDR the line
inj_iop_proto                   4328   SEL IOP_PROTO, PORT the I/O port: its next full-line read
                                       taken as exclusive (ARLOCK forced), answered OKAY with the
                                       memory's data; IOP_PROTO, PORT {1, port}
inj_dir_state                   4329   SEL DIR_STATE: the read of a line held in M by another port
                                       raises DIR_STATE with ADDR the line, no other source; the
                                       read served normally
inj_selftest_fault_n            4331   The driver's ehn_selftest(SF_DBL) with reads on port 0 and
                                       SF_UNCORR fatal (reset value): EHN_OK, irq_fault rose,
                                       fault_n high in every cycle of the call and 200 after;
                                       HN_FLT_FATAL and HN_FLT_EN restored, HN_FLT_STATUS 0; an
                                       SF_DBL written directly afterwards pulls fault_n low
==============================  =====  ========================================================

Not written, because existing tests cover them (read in full): a fault while software clears
the log (safety_log_clear_race) and HN_ISO written while the hardware isolates
(safety_iso_sw_hw).

Run (edge-pair, ``dv/run.py --config edge-pair --test NAME``, on the RTL of this revision
before the admission and safety work was merged): every test above fails, as
written, except inj_selftest_fault_n, which passes (the driver already clears and restores the
source's fatal bit). deep_outstanding_io records HN_IOCFG and HN_POOLCAP missing and, with the
I/O requests outside the accounting, measures shares 0.341 and 0.195 for the coherent ports
(expected 0.712 and 0.288 without an I/O class) beside 0.465 for the I/O ports, and one read
of port 0 of 1,204 cycles against its bound of 1,157; stalled_client_full_pool stops at its
start (no HN_POOLCAP); iop_read_throughput_single_id measures 0.1054 lines per cycle (0.843
beats per cycle) against 0.1125; the inj_* tests stop before any traffic with the names the
register description lacks (HN_ERRINJ1, HN_ERRINJ.KIND, SEL MEM_RESP, IOP_PROTO, DIR_STATE).
Their injection code was run on main's registers through throwaway subclasses (not part of
the repository) that skip HN_ERRINJ1 and use main's SEL values, so that the code paths ran
without a Python error: the REQ-timeout kind passed (main's TMO takes the lowest armed entry,
the read's), inj_sf_way passed for way 0 and failed for way 1 (main's injection always takes
way 0's state word), the snoop and memory timeout kinds logged REQ_TMO (main's TMO drives
only the request timer). stalled_client_full_pool ran the same way with the default cap
assumed (CAP_DEF 6): port 0 held 9 entries (main has no cap), and the ratio was 0.229 (hdat
1.000, hdat+hrsp 0.688, all three 0.229); with 2,000-cycle windows (a DAT hold of 6,450
cycles) its held reads ended in MEM_TMO and RSPH_ERR though memory had answered them at 100
cycles. The register names the tests use were checked against the register
descriptions of the admission and safety work (the admission one: HN_IOCFG.WEIGHT and
LIMIT, HN_POOLCAP.CAP; the safety one: HN_ERRINJ.KIND, HN_ERRINJ1 WAY, WORD, LINK, ENTRY,
ENTRY_SEL, SEL MEM_RESP, IOP_PROTO, DIR_STATE): every kind's plan finds all it needs. Not run:
any of these tests on that work's RTL before it was merged (the merged revision's runs: README).

Metrics
-------

=====================  ==========================================  ======  =====================
Metric                 Definition                                  Target  Test
=====================  ==========================================  ======  =====================
ar_latency_idle        cycles from REQ valid-and-ready at a port   <= 6    ar_latency_idle
                       of an idle home to ARVALID (largest of
                       the samples)
iop_ar_latency_idle    cycles from the AR handshake of a 64-byte   <= 6    iop_ar_latency_idle
                       read at an I/O port of an idle home to
                       ARVALID (largest of the samples)
read_miss_throughput   lines per cycle of DATA from read misses    >= 0.9  read_miss_throughput
                       of every port, lines alternating memory
                       ports, steady-state window (soc-cluster)
read_miss_throughput_  as above, each port's lines in random       >= 0.9  read_miss_throughput_
random                 order                                               random
read_miss_throughput_  as read_miss_throughput, on a footprint     >= 0.9  read_miss_throughput_
evict                  far beyond the ways of its sets (nearly             evict
                       every miss evicts)
write_back_throughput  lines per cycle written to memory by        >= 0.9  write_back_throughput
                       write-backs of every port, B at 100 cycles
stalled_client_rate_   the other ports' completions per cycle      >= 0.9  stalled_client
ratio                  with one client's hrsp, SNP or hdat held,
                       over the rate with it idle (worst link)
dat_stall_stream_      the other ports' DATA lines per cycle with  >= 0.9  dat_stall_stream
rate_ratio             one requester's hdat held, over the rate
                       with it idle
stalled_client_rate_   the same ratio per kind with one           >= 0.9  stalled_client_kinds
ratio                  requester's hdat held while the others
                       stream reads, forwarded lines and atomics
                       (worst kind)
stalled_client_evict_  the other ports' DATA lines per cycle of    >= 0.9  stalled_client_evict
ratio                  evicting read streams with one client's
                       SNP held, over the rate without
hot_line_write_        the cold ports' write-back completions per  >= 0.9  hot_line_write_
throughput             cycle with PutM and atomic traffic to two           throughput
                       hot lines, over their rate alone
fwd_gets_latency_idle  cycles from a read's REQ valid-and-ready    <= 8    fwd_gets_latency_idle
                       at a port of an idle home to Fwd-GetS
                       valid on the SNP link of the client that
                       owns the line in M (largest of the
                       samples)
sf_lookup_rate_top     snoop-filter lookups accepted per cycle     >= 1.0  sf_lookup_rate_top
                       (lk_valid_i and lk_ready_o of ``u_sf``)
                       from a round's first accepted lookup until
                       its last PutE is answered, summed over the
                       rounds
atomic_throughput      far atomics to distinct lines completed     >= aim  atomic_throughput
                       per cycle (DATA at the requester), all
                       ports, steady-state window
iop_write_throughput   full-line I/O writes completed (B) per      >= aim  iob_throughput
                       cycle over all I/O ports, steady state
iop_read_throughput    full-line I/O reads completed (last R       >= aim  iob_throughput
                       beat) per cycle over all I/O ports
=====================  ==========================================  ======  =====================

The requirements state no figure for atomics or I/O ports; the three aims are the
project's, computed by the tests from the pages, not from results. atomic_throughput: 0.9
of N_CCP x CCP_WD_SLOTS atomics per round trip (ordering rule 5 holds an ATOMIC's slot until
its DATA), with the round trip 113 cycles (100 of memory latency in the memory agent, 6 from
REQ to AR as the requirements' AR-latency target, 1 for the second R beat, 4 through the
atomic unit, 2 DAT beats): 0.0319 in edge-pair, 0.1274 in soc-cluster. iop_*_throughput:
0.9 of the lower of the I/O ports' beat rate (N_IOP x IOP_DATA_W / 512 lines per cycle) and
the memory ports' (N_MEM x 0.5): 0.1125 in edge-pair, 0.9 in soc-cluster. As for the
bandwidth tests these fail on their aim in soc-cluster only.

``read_miss_throughput``, ``read_miss_throughput_random``, ``read_miss_throughput_evict`` and
``write_back_throughput`` are
lines per cycle over a steady-state window: the last-beat cycles of the DATA lines (reads)
or the AW handshake cycles of the memory writes (write-backs) at all ports, sorted; the
window runs from the first tenth of the lines to the last tenth, and the rate is the lines
in it divided by its cycles. The requirements state the 0.9 lines per cycle for read-miss
streams in soc-cluster; the write-back target (0.9) is the project's, not the
requirements'. The tests fail on a missed target in soc-cluster only; edge-pair prints its
figure against the same target without failing, since its one memory port carries at most
0.5 lines per cycle on R or W and its 16 tracker entries hold about 16 reads per 100-cycle
round trip. Measured in edge-pair with the design of this revision: 0.15 lines per cycle
for both read orders and 0.078 for write-backs (the 8-entry write-back buffer);
soc-cluster was not run here.

The two ratio targets (0.9) are the project's aim for port independence, not figures of
the requirements. Measured in edge-pair with the design of this revision:
stalled_client 0.040 with hrsp held, 0.960 with SNP held, 0.000 with hdat held (the worst,
0.000, is printed); dat_stall_stream 0.000. Both tests fail there (the per-port response
queues and per-destination data queues are not built); soc-cluster was not run here.

stalled_client_evict_ratio, the per-kind stalled_client_rate_ratio of stalled_client_kinds
and hot_line_write_throughput use the same 0.9: no page states a figure for them (the
memory interface's page gives no hot-line aim), so the design rule (no port stalls behind
another client or another line's write) is made the same figure; they are judged in every
configuration. Measured in edge-pair on this revision's design: stalled_client_evict_ratio
1.01 (the only other port is the RC port, whose reads evict nothing), stalled_client_kinds
read 0.976, forward 0.681, atomic 0.000 (printed 0.0: missed), hot_line_write_throughput
0.347 (missed); soc-cluster was not run here.

Limits of the tests added with them (by reasoning; soc-cluster was not built or run for
any of them): race_evict_sweep_* in edge-pair cannot make a GetS cross another holder's Inv
(the RC sharer is not tracked), and its "crossing" class counts every request sent before
the holder's answer that was not answered first, so the one or two cycles in which the
snoop is at the client and the request is on the REQ link are swept but not told apart;
stalled_client_evict in edge-pair measures only the RC port's reads, which evict nothing;
stalled_client_kinds in edge-pair holds memory loads, not forwarded lines, at the stopped
requester (a line can be forwarded only to the RC port there); dir_error_hit_* in edge-pair
make the requester the RC port (a GetV hit), and in soc-cluster they depend on the stored-row
finder of ehn_sf_inject.py, which does not yet find a way in the one-port bank storage;
wbb_read_before_b does not check whether a read of a line wholly in the write-back buffer
also goes to memory (the memory interface's page says every read goes to AXI);
mem_bresp_lost_poison's first-error log check is met by the retried write's record, which
names the same line (the two events are told apart only by HN_FLT_CNT counting two).

Limits of mem_late_b_same_awid, mem_late_b_same_line, mem_lost_fill and iop_ar_latency_idle
(by reasoning; of the shipped configurations only edge-pair was run, soc-cluster was not
built or run for them): the late-B tests owe one late B at a time on one AWID, so an AWID
that owes several, or a late B that never comes, is not reached; their HN_TMO_MEM (800) and
B latencies differ from a short timeout on purpose, so that the second write still awaits
its own B when the read is answered (with a shorter timeout it would be ended first and the
read correctly poisoned); mem_lost_fill loses exactly WBB_DEPTH lines, so the memory
interface's lost-line overflow (Known weaknesses of its page) is not reached, which of the
two lost lines it reads is held in the lost-line record and which in a kept entry is not
observed, and its memory port 1 part runs only with two memory ports; iop_ar_latency_idle
measures 64-byte INCR reads one at a time, not other burst shapes or a busy home.

Coverage
--------

``make test`` builds every configuration's simulator with Verilator's line and branch
coverage and the checkers' cover properties (``dv/run.py --coverage``: ``--coverage-line
--coverage-user``, and the port cover points of ``dv/coverage/ehn_top_cover.sv``); each
top-level test writes ``build/sim/<config>/<test>/coverage.dat``. ``make coverage`` merges
them with ``verilator_coverage`` (``build/coverage/merged.dat``, annotated sources in
``build/coverage/annotate/``) and ``dv/coverage/cov_report.py`` prints, for the RTL under
``rtl/``, the line points (Verilator's statement blocks) and branch points (each arm of an
``if``, case item or ``?:``) hit per unit and in total, as ``METRIC coverage_line`` and
``METRIC coverage_branch`` against the requirements' 90 %, and every functional cover point
below, hit or not (``METRIC cover_points_hit``, target: all). A point counts as covered when
any of its instances was hit in any test of the configurations reported. A configuration
whose data is missing or older than its build runs its top-level tests first (no second
build when ``make test`` ran before, as in ``.ci/run``); a missing data file, an unparsed
line, a cover point absent from the data or a missed target fails the target (a missed
target is tolerated only while ``README.md`` lists it under "## Known issues" as
``- metric `<name>` in `<config>` at <value>: <reason>`` and the figure is no worse than
that value, the same rule as for ``make mutants``; a listed figure that meets its target
fails too). Each ``METRIC`` line ends with ``config`` and the configurations merged, joined
by ``+``; the line and branch figures are rounded down to one decimal. Exclusions
are in ``lint/coverage_exclusions.txt``, one line and reason each, only for code that cannot
be reached by design; an entry that matches no point fails. The unit testbenches
(``dv/tests/unit``) are not built with coverage and are not in the figures.

Measured in this revision (edge-pair only; soc-cluster was not built here): no coverage
figure. The edge-pair coverage build, started on the shared machine at a load average of 60
to 70, had not finished compiling when this revision was closed, so no test wrote data and
``make coverage`` was not run to its end; ``METRIC coverage_line``, ``coverage_branch`` and
``cover_points_hit`` have no value yet. Cost of the coverage build, measured on that build
against the build of the mutant copy (built without coverage at the same load; the copy
also holds the 30 row selects, and the coverage build the cover module and the checkers
``ehn_arb_fair_chk`` and ``ehn_queue_chk`` added in this revision, so the figures are of both
differences together): Verilator's C++ output grows from 52.1 MB in 46 files to 69.0 MB in 58
files (+32 %), its verilation CPU time from 32.8 s to 34.7 s; the mutant copy's build took 3,351 s of
wall-clock time at that load, the coverage build over 4,300 s. By the size of the C++ (the
compile is most of the build), the coverage build costs about a third more compile time;
for soc-cluster, whose plain build takes about 19 minutes in CI, that is an estimate of 6
more minutes, not measured. The run-time cost per test was not measured.

Functional cover points (``dv/coverage/cover_points.csv``): the ``cov_*`` points are cover
properties over all ports of ``ehn_top`` in ``ehn_top_cover``; the others are in the
property modules bound to every arbiter, FIFO and skid buffer (``ehn_arb_fair_chk``,
``ehn_queue_chk``). The race corner cases of the requirements are not cover points: each
race test fails when its race is not reached. The agents also count, in each test's log,
requests per opcode and port, messages per link, snoops per kind and client state
(``snoop_cover``), GRANT by state and DATA after an Inv in SM_AD (``grant_cover``) and the
rows the reference model applied; those counts are logged, not checked.

.. csv-table::
   :file: ../dv/coverage/cover_points.csv
   :header-rows: 1
   :widths: 12 8 30

Known weaknesses of the environment
-----------------------------------

- The back-invalidation race test reaches "before the snoop" with one fixed delay after
  the trigger; whether that request is served ahead of the EVICT (from the busy way) or
  behind it depends on the home's pipeline, and the test accepts either (the scoreboard
  checks both).
- The reference model applies a back-invalidation only from the snoops it sees: an EVICT
  that sends none (row EV4) is invisible to it, and it never checks that a set was full
  when an eviction happened or that the victim was the PLRU way (only the race test checks
  the victim, in its own sets).
- The directory-error tests rely on parts of doc/protocol.rst "Directory errors" that the
  page marks as not built (recovery by a victim entry, poisoned write, ``flt_dir_*``); the
  names ``flt_dir_valid``, ``flt_dir_port``, ``flt_dir_trk``, ``flt_dir_set`` and
  ``flt_dir_way`` at ehn_top are the test's reading of the page's ``flt_dir_*``. The page
  gives no client row for a recall that finds the line in I: the client agents answer it
  SNP_ACK on a line whose directory entry the test corrupted.
- The memory agent keeps no poison: a line written poisoned is not read back.
- The tracker bench's model fails a full-set re-lookup offered while the entry's read is
  still queued or outstanding (doc/units/tracker.rst, Victim entries and waits: the entry
  waits for the read's ``rd_done_valid_i``); only tb_sf_full_rd_need and tb_sf_full_rd_out
  place a full-set action at a chosen point of the read, the random benches as far as their
  timing reaches.
- The race tests reach each race with one arranged timing per variant (held ready or held
  WR_DATA); the random shared-pool tests reach races only as far as their random timing does,
  and the counts of each race in them are logged, not required.
- No test answers a snoop with SNP_ACK: no client behaviour of ``doc/protocol.rst`` produces
  it, and the agents send it only after reporting an error.
- The reference model expects a PutV whose forward returns dirty data (row PV3) to make one
  memory write, the owner's line merged with the PutV's bytes; ``doc/architecture.rst``
  ("Direct transfer of forwarded data") has the home write the owner's line and then the
  PutV's bytes. Every test in which an RC port's PutV meets a dirty MESI owner (the
  edge-pair shared-pool, litmus and PutM race tests, the soc-cluster litmus tests) fails on
  the model's write-by-write check until the model accepts the two writes.
- The memory agent publishes a read's MemMsg at its AR handshake (with the data and response
  it will return) and a write's when its B is offered (when it becomes visible).
- The memory agent's interleaving, reordering and spread are random choices among the
  responses due at a cycle; it never holds a due response back to force an order, so how
  much reordering a test sees depends on the traffic (each memory test requires a count of
  it). It returns no EXOKAY.
- The rate ratios (stalled_client, dat_stall_stream) compare one window with one baseline
  window of the same length on a fixed closed loop; the window-to-window variation of the
  baseline has not been measured.
- deep_outstanding's expected shares apply the ingress page's accounting to all-Get traffic;
  the PutE of each MESI read (Put class) and the RC port's reads without a Put are not in
  that computation, hence the 0.08 tolerance.
- The Retry/credit agent, deep_outstanding, ingress_errors and the port-independence tests
  were written from the ingress, memory-interface and direct-transfer pages before those
  units' RTL was merged; on this revision's design they fail (no RETRY, no per-port queues,
  no per-port fault outputs).
- The hold rules of valid and payload on the links the home drives are left to the protocol
  checkers in ``dv/assertions``; the monitor does not check them.
- Valid gaps never fall between the two beats of a line on cdat.

Reference model and protocol checkers
-------------------------------------

Reference model (``dv/model/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One transaction-level model of directory, memory image and line data, written from
``doc/protocol.rst`` and ``doc/coherent_port.rst``. ``ehn_rules.py`` holds the rule table as
typed in from the document (key: mode, class, directory state, message, H/W/X; first matching
row; class and opcode checks first) and the client behaviour on snoops; encodings come from
``dv.env.ehn_defs.D``. ``ehn_model.py`` (class ``EhnModel``) takes the monitors' ``CcpMsg`` and
``MemMsg`` objects; ``ehn_atomic.py`` computes far atomics. Initial line contents come from
``dv.env.ehn_mem_pattern.line_pattern(seed, addr)``.

Serialization order: the rule of a request is applied when its answer is seen at the port
(DATA or GRANT for GetS, GetM, GetV and ATOMIC; PUT_ACK or COMP for the Puts and PutV). A Put
answered after a later Get on the same line may have been serialized before it; at a Get's
answer the model tries up to three such Puts first, in REQ order, and keeps the first order
that explains the answer (grant, ack count, forwards).

Checks, each naming port, txnid, line, row, expected and observed values:

============================  ===============================================================
Check                         When
============================  ===============================================================
answer kind, grant, ack       every answer: the row's DATA/GRANT/PUT_ACK/COMP, grant state
count                         and ack count (Invs sent; 0 for COMP and ATOMIC)
data value                    every DATA: equals the memory image (last value written in
                              serialization order) or the data the owner forwarded for this
                              transaction; forwarded clean data equals the memory image
poison                        every DATA from memory: poisoned exactly when the memory read
                              (ARID = hid) returned SLVERR or DECERR or the source was
                              poisoned; forwarded poison passes through
snoops                        forwards seen before the answer, Invs only to the row's targets;
                              at COMP_ACK every expected snoop seen and answered, INV_ACKs
                              relayed equal to the ack count; snoop answers as the client
                              behaviour table allows
Put data                      PUT_ACK and COMP only after the request's WR_DATA (paired in
                              order per port, txnid checked)
memory writes                 AXI writes per line match the model's writes in order (data
                              under the strobes, the row's bytes covered, AWUSER poison); a
                              stale Put's data is never written
SWMR                          every answer and COMP_ACK, on the client views: a holder of E
                              or M is the only holder; at most one O and one F
directory agreement           every COMP_ACK and at the end: directory entry, the model's
                              client states and the client views agree (E and M alike);
                              at the end, S/F/O copies hold the line's value
error answers                 an illegal request (class, opcode or row, PI1 to PI5 included)
                              is answered RSPH_ERR with hid, grant and ack count 0, its data
                              not written; an RSPH_ERR to a request its row serves is an
                              error, except on a line the test gave a directory error
                              (``expect_dir_error``): for a recoverable way the data of a
                              PutM, PutO or PutV is not written and the line's recall may
                              snoop every MESI-class port (a SNP_DIRTY answer written); for
                              a line of a fenced set (``recall=False``) the data is expected
                              in memory, poisoned, and no recall comes. After an injected
                              SF_DBL (``expect_sf_dbl``, the set of the next lookup or any)
                              the first back-invalidation of a line of that set that no
                              EVICT row explains and that sends only Fwd-GetM or Inv to
                              MESI-class ports is taken as the recovery of way 0's line
                              (which line way 0 holds is the filter's allocation, not in
                              the model); one per injection
back-invalidation             snoops with a victim entry's hid (the top max(2, TRK_DEPTH/32)
                              entries, doc/units/tracker.rst) form one EVICT per hid and
                              line; once all are answered the EVICT row of the line's
                              entry (EV1 S and F: Inv every sharer; EV2 EM: recall Fwd-GetM
                              to the owner; EV3 O: both) must send exactly them, with the
                              line's Puts seen and not yet answered placed before it where
                              the snoops say so; a SNP_DIRTY recall is one full memory
                              write, a SNP_CLEAN one equals memory; the entry becomes I
ingress errors                (``ehn_model_ingress.py``, from ``doc/units/ingress.rst``,
                              "Parity and illegal messages", and ``doc/coherent_port.rst``,
                              "Retry and credit", "Error response", "Write data") a REQ the
                              client corrupted on purpose (``bad_par``), an opcode 9 to 15
                              or ``crd`` = 1 with no credit of its class outstanding
                              (credits counted from the RSPH_CREDITs seen; a credited REQ
                              with bad parity uses one when one is outstanding) is answered
                              RSPH_ERR with the received txnid, after its data when the
                              received opcode carries data, with no row applied and nothing
                              written; a crsp with bad parity, opcode 3 to 7 or hid >=
                              TRK_DEPTH changes nothing; a cdat line with bad parity is
                              taken poisoned; cdat opcode 3 and a WR_DATA id with bit 6 set
                              are discarded. Recovery ("Recovery"): a misaligned ATOMIC is
                              dropped like an illegal aop; a REQ with bad parity pairs with
                              the port's oldest line by order; a request with data whose
                              line never came may be answered RSPH_ERR, and a line with no
                              request RSPH_ERR with its id, no sooner than the bound a test
                              gives (2P; without one neither is accepted); a corrupted line
                              whose beats carry different ids never completes
completion                    at the end: every request answered exactly once (an illegal
                              one with RSPH_ERR), no COMP_ACK missing, every snoop
                              explained and answered, every back-invalidation applied,
                              every write seen
============================  ===============================================================

Scoreboard: ``dv/env/ehn_scoreboard.py`` (``EhnScoreboard``, pyuvm) with ``ccp_export`` and
``mem_export``; check_phase runs the end-of-test checks and raises on any failure;
report_phase logs the counts and the rows applied (row coverage).

``test_model_evict.py`` replays the back-invalidation flows (EV1 with two sharers, EV2 with a
dirty recall written and with a clean one, a PutM crossing the recall meeting ST3, a PutS
ahead of the EVICT answered after its snoops, a GetM upgrade behind the EVICT meeting GM1),
illegal Puts answered RSPH_ERR (PI1, PI2), a recoverable way's RSPH_ERR (the PutM's data not
written, the recall of every MESI-class port, the recalled line read next) and a fenced
set's poisoned write, and shows that a missing sharer, a snoop to a non-holder, an unwritten
recall, an RSPH_ERR for a legal request, a written Put after a recoverable way's RSPH_ERR and
an unpoisoned write in a fenced set each fire.
``test_model_inv_requester.py``: rows whose Inv reaches the requester too (AT3 for a sharer's
ATOMIC on DIR_O in MOESI, PV2 and PV3 for a MESI-class sharer's PutV), each run as the page
says (no error) and with the requester's Inv left out (the model reports it).
``dv/tests/selftest/test_ccp_encodings.py``: the coherent port's encodings typed in from
doc/coherent_port.rst (Encodings) into ``dv/tests/cases/ccp_encodings.txt`` (46 codes: REQ,
SNP, RSP both ways, DAT both ways, credit class, grant, aop, asize), compared with the
localparams of ``rtl/include/ehn_defs.vh`` (value, declared width, literal size; every code of
those families in the include file listed, REQ_EVICT excluded as home-internal) and with the
page's own table; it fails for swapped values, a wrong width and a missing or extra code.
``dv/tests/selftest/test_sf_row_layout.py``: the snoop-filter storage model (``sf_model.py``,
used by the unit bench and by the top-level forces of ``ehn_sf_inject.py``) against the
figures of doc/units/snoop_filter.rst (Entry and row layout) typed in: state and tag word
widths, way, PLRU place and row width in both configurations, and the place of each field.

Model tests: ``dv/tests/model/`` (pytest, pure Python, under a second) replay hand-worked
flows with values typed in from the documents: read miss (GS1 grants E), write-back (PM1) and
read of the written data, a stale PutM crossing a Fwd-GetM (ST3, data not written), GetM on a
line with two sharers (GM2, ack count 2), MOESI GS7 then PO1, MESIF GS8 then GS13, RC GetV and
PutV (GV1, PV1), a PutM answered after a later read, poison from a memory error; negative
tests show that a wrong grant, wrong data, a second writer, a missing Inv and wrong ack count,
a double answer, PUT_ACK before data, a stale write and an unanswered request each fire.
``test_model_ingress.py`` tries each ingress-error expectation both ways: the home doing what
the pages say passes (bad-parity GetS and PutM answered ERR after the data, nothing written;
credit misuse; a resend using its credit once; a PUT credit not covering a GetS; a credited
bad-parity REQ using the credit; dropped crsp and cdat cases; a bad-parity WR_DATA written
poisoned), and serving a dropped request, answering a PutM before its data, writing its
data, closing an entry by a bad-parity COMP_ACK or writing a bad-parity line unpoisoned each
fire.

Protocol checkers (``dv/assertions/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One checker module per interface kind, bound to every port of ``ehn_top`` by
``dv/assertions/ehn_top_bind.sv`` (module ``ehn_top_bind`` with generate loops over the ports,
attached with ``bind ehn_top``); ``dv/assertions/assertions.f`` lists them with the common-cell
checkers. Each property is a clocked assertion of one expression over the signals and
registered copies, so that Verilator (``--assert``) and sby read the same text; none uses the
sequence operators ``or``, ``within`` or ``[->N]``.

=====================  ======================================================================
Checker                Properties
=====================  ======================================================================
ehn_ccp_link_chk       valid held until ready; payload and parity stable while stalled; DATA
                       beats in order (beat 0 then beat 1 of the same message); on the
                       home's links: control and lane parity even, opcode legal, hid below
                       TRK_DEPTH
ehn_ccp_port_chk       the six links of a port; SNP line aligned; RSP grant and ack count 0
                       unless GRANT; RSP hid 0 unless GRANT (``ccp_hrsp_hid_zero``); DATA
                       grant defined; ack count below N_CCP
ehn_axi4_chk           five channels stable while stalled; AxSIZE, burst type, FIXED length,
                       WRAP length and alignment, INCR within 4 KiB; WLAST on beat AWLEN+1;
                       B only after the write's address and last data beat; R only for an ID
                       with a read outstanding, RLAST on beat ARLEN+1 per ID. On the I/O
                       ports (MASTER_RULES 0) the burst-form and WLAST rules of the master
                       are not asserted (the bridge answers them) and W bursts are framed
                       by AWLEN, as the bridge frames them
ehn_apb4_chk           PENABLE only with PSEL; setup then access; access held until PREADY
                       with address, control and data stable; PENABLE drops after completion;
                       PSTRB zero on reads; PREADY, PSLVERR, PRDATA known when sampled
=====================  ======================================================================

Parity and opcodes on the links the clients drive are not asserted: the home checks them
itself and tests inject such faults.

The valid/ready links that ``ehn_top`` wires between its units (doc/architecture.rst,
Interfaces between units) have one checker module per link kind in ``dv/assertions/links/``,
bound into ``ehn_top`` by ``ehn_top_link_bind.sv`` with the wire names of ``ehn_top``'s
instance connections and its synchronized core reset. Each checks, per link (per port or
memory port where the link is a vector), the common handshake properties of ``ehn_hs_chk``
on the whole payload: valid held until ready, payload stable while valid and not ready, valid
not unknown out of reset; and what the architecture page states of the link:

=====================  ======================================================================
Checker                Links (``ehn_top`` wires) and properties of their own
=====================  ======================================================================
ehn_lnk_req_chk        ingress to tracker, ``ing_req_*``
ehn_lnk_ioreq_chk      I/O bridge to ingress, ``iob_req_*`` / ``ing_iob_req_ready``
ehn_lnk_irsp_chk       ingress responses per port, ``ing_irsp_*`` / ``rspo_irsp_ready``
ehn_lnk_lk_chk         lookup, ``sf_lk_valid`` / ``sf_lk_ready``, ``trk_lk_line`` and
                       ``trk_lk_side``; ``trk_lk_kill`` only in the cycle after an accepted
                       lookup, and never unknown
ehn_lnk_mr_chk         memory read requests, ``trk_mr_*`` / ``mi_mr_ready``; ready 1 (the page:
                       constant 1)
ehn_lnk_mw_chk         memory write requests, ``trk_mw_*`` / ``mi_mw_ready``
ehn_lnk_md_chk         memory data per memory port, ``mi_md_*`` / ``dtx_md_ready``; ready 1
                       (the page: constant 1)
ehn_lnk_sd_chk         forwarded snoop data per port, ``ing_snp_dat_*`` / ``dtx_sd_ready``
ehn_lnk_lwb_chk        line writes into the write-back buffer: direct transfer's ``dtx_swb_*``
                       / ``mi_swb_ready`` and the atomic unit's ``at_wb_*`` / ``mi_wb_ready``
ehn_lnk_at_chk         atomic line input ``at_ln_*`` and old-line return ``at_rt_*``
ehn_lnk_rsp_chk        tracker responses, ``trk_rsp_*`` / ``rspo_rsp_ready``; ready high
                       whenever valid (the page: responses only for ports with credits, the
                       I/O bridge always ready)
ehn_lnk_rly_chk        relayed INV_ACKs, ``snp_rly_*`` / ``rspo_rly_ready`` (also checked at
                       the snoop unit's source register by its own bind)
=====================  ======================================================================

Not bound: the I/O bridge's DAT input ``iod_*`` (valid only: the bridge takes every beat),
the protocol engine's action and the event ports (no ready).

Litmus tests
------------

The memory-model litmus shapes of the reference document (SYNAPSE: Decoupling Protocol,
Topology, and Policy for Automated Synthesis of Coherence Controllers, Section VIII-B), MP,
SB, R, S and 2_2W, and the variant SB+mfences, are written by the project in the herd litmus
format, X86 dialect (``MOV`` for stores and loads, ``MFENCE``), in ``dv/tests/cases/litmus/``.
Each file's description states the final state that sequential consistency (SC) forbids;
its ``exists`` clause names that state. herd7 is not used: the expected verdict comes from
the test's own condition checked against the package's SC enumeration.

=========================  ==================================================================
Part                       Function
=========================  ==================================================================
``dv/litmus`` parser       Header ``X86 <name>``, one-line quoted description, herd
                           ``Key=Value`` lines, initial state (``x=0``, ``[x]=0``,
                           ``0:EAX=0``; a value not given is 0), the thread table
                           (``MOV [x],$imm``, ``MOV [x],REG``, ``MOV REG,[x]``,
                           ``MOV REG,$imm``, ``MFENCE``), ``locations [...]``, and
                           ``exists``, ``~exists`` or ``forall`` with ``/\``, ``\/``,
                           ``not``, ``~``, parentheses and location atoms. Any other
                           construct is an error naming the file and line.
SC enumerator              Every interleaving of the threads in program order over one
                           memory (a load returns the latest store; MFENCE does nothing),
                           explored once per distinct state; the set of final states over
                           the keys asked for and the condition's verdict under SC.
Runner                     Per repetition, from its own seed: threads placed on coherent
                           ports at random (distinct ports when there are enough), each
                           location's initial value stored by a random agent and fenced,
                           the threads started after 0 to 32 cycles and each instruction
                           delayed 0 to 8 cycles (settable), every agent fenced, each
                           location loaded by a random agent. Each location is its own
                           64-byte line in a range the caller gives, the value 64 bits at
                           offset 0. The final state over every register and location must
                           be an SC outcome; otherwise the run fails after its last
                           repetition, listing each forbidden state with the repetition's
                           seed and placement.
``CcpLitmusPort``          The runner's agent interface (``load``, ``store``, ``fence``) on
                           the client cache of ``dv/agents/ccp``. MESI-class: loads and
                           stores complete in the cache before returning, fence does
                           nothing (kind SC). Release-consistency: plain loads and stores
                           in the client cache, a fence a release then an acquire (kind
                           RC); or, fenced, a release after each store and an acquire
                           before each load, so each access is SC by construction.
``IopLitmusPort``          The same interface on an I/O port's AxiMaster: a store is a
                           write whose B has returned, a load a read (kind SC).
Kinds enumerator           ``dv/litmus/litmus_rc.py``: the final states with each thread of
                           kind SC (a load returns the latest store) or RC (threads of one
                           RC port share its cache: a store writes the port's copy, a load
                           returns the copy or fetches one, MFENCE writes every dirty copy
                           back and drops every copy, and at any time a dirty copy may be
                           written back or a clean one dropped; between fences an RC thread
                           may perform an access before earlier ones of its thread unless
                           one of them is an MFENCE, touches the same location or shares a
                           register with it), starting from empty caches and ending with
                           every dirty copy written back in port order.
                           With ``kinds`` the runner fences every agent before the initial
                           stores, before the threads and before the final loads, and checks
                           each repetition against the model of its placement.
``CocotbSim``              Delays in cycles of ``clk`` and the threads as cocotb tasks.
=========================  ==================================================================

Pure-Python tests in ``dv/tests/litmus`` (``build/venv/bin/python -m pytest -q
dv/tests/litmus``): every project file parses; each accepted form and 50 malformed inputs,
each an error naming its line; the SC outcome sets of MP, SB and 2_2W (and R, S, SB+mfences)
equal sets worked out by hand from the six interleavings; every file's ``exists`` state is
unreachable under SC; ``~exists`` and ``forall`` verdicts on SB. The runner on an SC memory
model passes every file and reaches every SC outcome in 400 repetitions. The control of the
reference document's cross validation: a store-buffer model (a port's stores leave its
buffer in any order across locations and are invisible to other ports until then) makes the
runner fail on MP, SB, R, S and 2_2W, each with its ``exists`` state observed, and pass on
SB+mfences.

On the design: the top-level tests litmus_mesi, litmus_moesi and litmus_mesif (see Tests)
run every file through ``CcpLitmusPort`` (fenced) and ``CocotbSim``, 60 repetitions per file
and mode in edge-pair and 20 in soc-cluster, with random placement across the client classes
of the configuration; litmus_kinds_mesi, _moesi and _mesif run every file with every
assignment of its threads to the three kinds (MESI-class, RC with plain accesses, I/O), 8
repetitions each in edge-pair (2 in soc-cluster), threads of one kind sharing the port when
the configuration has fewer; litmus_rc_same_port puts every thread on the RC port. Each
file takes as many locations as SF_WAYS (its lines then fit one set). The pure-Python
litmus tests (parser, enumerators, runner on the fakes) run in ``make test`` as well:
besides the above, the kinds enumerator's MP and SB sets worked by hand (an RC writer or an
RC reader makes MP's SC-forbidden state reachable, also with both threads on one RC port;
SB+mfences stays forbidden), MP with fences on both sides forbidden for every placement on
RC and SC threads, a store of a loaded register ordered after its load but not the load of
another location (MP with the reader storing its flag), all-SC kinds equal to the SC
enumeration for every file, and the runner with a release-consistency fake agent beside
SC fakes: every file passes, MP's SC-forbidden state is seen and allowed, and a fake that
loses a store at its fence is caught.

Known weaknesses: the enumerators are checked against hand-worked sets for two-thread,
two-instruction shapes only; the runner checks final states only; the client agent
performs an RC thread's accesses in program order, so the top-level runs never reach the
outcomes that only the reordering of the kinds enumerator allows (the model allows them, the
design's client does not make them); a MESI-class agent completes each access before the next, so the design is checked for
coherence and SC of such clients, not for weaker client orderings; the store-buffer model
shows S in 3 of 400 repetitions at the test's seed.

Tracker unit testbench
----------------------

The transaction tracker has a unit testbench of its own (``dv/tests/unit/tracker/``), written
from ``doc/units/tracker.rst``, ``doc/architecture.rst`` and ``doc/coherent_port.rst`` (ordering
rules) and the port declarations of ``ehn_trk``, never from the tracker's logic. Run::

   build/venv/bin/python -m pytest -q dv/tests/unit/tracker

``test_tracker_unit.py`` builds ``ehn_trk`` with Verilator through ``cocotb_tools.runner`` for
two parameter sets, TRK_DEPTH 16 / N_CCP 2 / N_MEM 1 and TRK_DEPTH 128 / N_CCP 8 / N_MEM 2
(PA_W 40), in ``build/sim/unit_tracker_16/`` and ``build/sim/unit_tracker_128/``, from
``rtl/tracker/tracker.f`` and ``rtl/common/common.f`` with ``--assert``, random initial state
and the checkers of ``dv/assertions/common/common_chk.f``; ``ehn_trk_unit_bind.sv`` binds
``ehn_hs_chk`` to the tracker's in, lk, mr, mw and rsp channels. Each ``tb_<name>.py`` runs in
its own simulation with its fixed seed (``SEED``); a missing results file, zero test cases or
a non-zero simulator exit (a failed assertion) fails the test. Both unit entries run their
simulations in parallel (``unit_harness.UnitBench.prefetch``): at an entry's first test its
parameter sets are built at the same time, then every selected test of the entry starts,
``os.cpu_count()`` (or ``EHN_JOBS``) at a time, each in its own simulator process. A tracker
test listed in README.md's known issues as ``- test `unit-tracker-<TRK_DEPTH>::<module>`:
<reason>`` that fails is reported as an expected failure and does not fail the run. Measured:
the 54 unit tests, simulators already built, took 4 min 18 s with ``EHN_JOBS=4``; with the
four builds and ``EHN_JOBS=2``, under a load average of 30 to 55 from other builds, 34 min.

The test plays the rest of the block: ingress (a held request register), snoop filter
(``lk_ready_i`` with backpressure; an action SF_LAT + 1 cycles after each lookup that was not
killed, SF_LAT 1 to 4), protocol engine (``trk_pe.py``: a MOESI directory per line and the rule
rows of ``doc/protocol.rst`` give each action's fields), memory interface (``mr_ready_i``,
``mw_ready_i`` with random and burst backpressure, ``mw_done`` 1 to 20 cycles after a write),
direct transfer (``rd_done`` 3 to 40 cycles after a read, on the line's memory port), clients
(COMP_ACK after DATA or GRANT) and the response output (``rsp_ready_i`` per addressed port).
``trk_model.py`` checks every cycle: allocation of the lowest free request entry, never of a
valid one, never of a victim entry (the top max(2, TRK_DEPTH/32), doc/units/tracker.rst) and
never of a freed entry before its free event is reported (one report per cycle, lowest entry
first: allocatable from two cycles after it frees at the earliest); ``in_ready_o`` and ``lk_valid_o`` as specified (free entry, woken lookup waiting,
``lk_ready_i``); ``lk_kill_o`` exactly in T2 of a request whose line has an earlier entry still
valid and not freeing; chains in arrival order; re-lookups only after the predecessor frees,
with ``lk_spec_rd_o`` = 0; reads only for chain heads and exactly those due (speculative read
of a head, ``act_mem_rd_i``); writes and their fields; responses and their fields, PUT_ACK and
COMP only after ``mw_done``; ``wd_rel`` in the cycle after ``act_wd_drop_i``; valid held and
payload stable on lk, mr, mw and rsp while stalled; ``idle_o``; free only when complete.

=======================  ====================================================================
Test                     What it shows
=======================  ====================================================================
``read_idle``            GetS into an idle tracker: lookup in T1 in entry 0, no kill, read on
                         mr_* at T1+2, free the cycle after COMP_ACK, entry reusable after
``parallel``             12 different lines in consecutive cycles: no kill, reads at T1+2 in
                         consecutive cycles, all valid at once, frees out of order
``chain``                the page's worked example: kills in T2, B behind A and C behind B,
                         re-lookups at f+3 with spec 0, B's read after A frees
``writeback``            PutM (mw at a+3, PUT_ACK at d+3), stale PutM (wd_rel at a+1,
                         PUT_ACK at a+3), PutS, GRANT at a+3 then COMP_ACK, PutV COMP at d+3
``full``                 every request entry valid: in_ready_o low for 60 cycles, the waiting
                         request takes the freed entry two cycles after it frees, none lost
``same_cycle``           COMP_ACK in the action's cycle; COMP_ACK and read done together; two
                         heads freeing together: re-lookups at f+3 (older) and f+4
``error``                act_err: RSPH_ERR on rsp_*, free once it is loaded (and after the
                         speculative read)
``sf_full``              act_sf_full (WAIT_NOW): the entry looks up again (spec 0, two reads)
                         and is answered; a same-line
                         request stays parked, another line proceeds
``sf_full_rd_need``      act_sf_full while the speculative read still waits in the read
                         selector (mr_ready_i low): no re-lookup while it waits; the queued
                         read is issued and returns, then the re-lookup with spec 0, whose
                         action asks for a second read (doc/units/tracker.rst, Victim
                         entries and waits)
``sf_full_rd_out``       act_sf_full while the speculative read is outstanding: re-lookup with
                         spec 0, a second read asked by the second action
``random_many``          4,000 requests, 8 lines per entry, backpressure everywhere
``random_few``           4,000 requests to 4 lines: long chains, kills, wakes, full tracker
``random_fast``          4,000 requests, no backpressure, slow clients (tracker full)
``random_sf_full``       as random_many with act_sf_full on 5% of allocating misses
``reset_traffic``        three resets under traffic, then 1,500 requests from a clean state
=======================  ====================================================================

Not covered by the unit testbench: I/O-port sources (``in_src_i`` bit 4; the response port of
an I/O request is not specified), the age order of selections other than the wake selector
(only checked in ``same_cycle``), and the exact cycle of re-lookups and responses under load
(the random tests check only that each follows its cause).

Snoop-filter unit tests
-----------------------

``dv/tests/unit/snoop_filter/`` tests ``ehn_sf`` by itself, written from
``doc/architecture.rst`` (lookup, result, update), ``doc/protocol.rst`` (directory states) and
``doc/units/snoop_filter.rst``. Run::

   build/venv/bin/python -m pytest -q dv/tests/unit/snoop_filter

``test_sf_unit.py`` builds ``ehn_sf`` with Verilator through ``cocotb_tools.runner`` for two
parameter sets: 1 (N_CCP 2, SF_SETS 64, SF_WAYS 4, PA_W 40, SIDE_W 21) and 2 (N_CCP 8,
SF_SETS 2048, SF_WAYS 16, PA_W 40, SIDE_W 24). Each set is built once in
``build/sim/unit_sf_<n>/`` from ``snoop_filter.f``, ``common.f``, ``common_sim.f`` and
``dv/assertions/common/common_chk.f``, with ``--assert``, ``--x-assign unique``,
``--x-initial unique`` and ``--public-flat-rw``. Every ``tb_sf_*.py`` runs against each build
with ``+verilator+rand+reset+2`` and its fixed seed (``SEED``). A missing results file, no
test or a failure fails it.

The bench (``sf_bench.py``) acts as the tracker and the protocol engine. It drives lookups and
``lk_kill_i`` one cycle after some of them. It kills every lookup of a line that a live lookup
of the previous 4 cycles holds. It sends an update exactly one cycle after each result: it
allocates the offered way, changes or empties a hit way, or sends nothing. Every result is
checked against the model (``sf_model.py``): a sequential directory with updates in result
order, a tree PLRU and SECDED, all written from the page. Checks on each result:

- It comes exactly SF_LAT = 3 cycles after acceptance, with the sideband unchanged. A result
  that is missing or extra is an error.
- Hit, way, state, owner and sharers are exact. On a miss the state, owner and sharers are
  DIR_I/0/0.
- When ``rs_alloc_ok_o`` is high, ``rs_way_o`` is empty in the model and is no way a
  same-set lookup 1 or 2 cycles earlier was offered. No lower way is empty in the view
  without those lookups' updates.
- When ``rs_alloc_ok_o`` is low, that view has no empty way, and the way is the tree-PLRU
  victim with or without those updates.
- The fault outputs are as expected.

Every test has a cycle watchdog.

====================  ================================================================
Test                  What it checks
====================  ================================================================
sf_latency            results exactly 3 cycles after acceptance at spacings 0 to 5,
                      in order, with the sideband; 10% kills
sf_reset_sweep        ``lk_ready_o`` low for SF_SETS/banks - 1 or SF_SETS/banks cycles (one
                      bank for a register-file store) after the
                      first edge out of reset (the page does not say whether the release
                      cycle counts), with a lookup held on ``lk_valid_i`` and not taken
                      early; ``lk_ready_o`` probed against ``lk_valid_i`` in every sweep
                      cycle; after reset (at start, under traffic with a filled directory,
                      and right after a sweep) every set's tag-0 line and every line held
                      before the reset misses and is offered way 0
sf_ready_indep        ``lk_ready_o`` unchanged when ``lk_valid_i`` is toggled inside the
                      cycle, in a third of 8,000 cycles, with the write buffer filling
                      (a register-file store: ``lk_ready_o`` never low after the sweep)
sf_rate               METRIC ``sf_lookup_rate`` (target >= 1.0) over 12,000 cycles:
                      valid every cycle; each line differs from the previous 8; sets
                      uniformly random; half re-look up held lines (changed or
                      emptied), half look up new lines (allocated)
sf_random_mix         40,000 cycles of mixed streams: a few sets with heavy reuse, one
                      bank, distinct lines, idle gaps, 10% kills, ignored updates,
                      ``lk_ready_o`` probes
sf_same_set           lookups of one set every d = 1 to 7 cycles with updates (every
                      row of the bypass table), then 2 and 3 sets interleaved
sf_bank_conflict      bursts and sustained traffic to one bank, and two banks in turn:
                      write buffer full, ``lk_ready_o`` low, buffered rows seen by later
                      lookups; the sustained one-bank rate is logged (no target). A
                      register-file store gets the same streams and must keep
                      ``lk_ready_o`` high after the sweep
sf_kill               all, half or alternate lookups killed: no result; random
                      ``up_valid_i`` in every cycle after no result, which must be
                      ignored; the directory still matches at the end
sf_plru               directed victims (no update in flight), lookups without updates
                      that must not move the tree, DIR_I updates, then victims at full
                      rate
sf_ecc_single         one stored bit flipped through the hierarchy (per bank, a bit of
                      either code word of a way, and the PLRU field): ``flt_corr_o`` and a
                      correct result; the error stays until the next update writes the
                      corrected row back
sf_ecc_double         two bits of a way's state word (its tag word good: a recoverable
                      way): miss, ``rs_rec_o`` and ``flt_uncorr_o``; the state word stays
                      uncorrectable and the tag word good when another way is written.
                      Two PLRU check bits: ``flt_uncorr_o`` without ``rs_rec_o``; the next
                      update writes the field back clean
====================  ================================================================

The ECC tests reach the bank RAMs through the simulator (a test-only force, not a port of
the unit). The page does not name the RAM instances, so ``sf_ram.py`` finds each bank's
arrays by their contents: ``sf_ecc.setup`` fills eight consecutive sets (one of every bank),
and the model's encoding of each filled set must appear in one array word (a flop array of
the bank's depth), or in consecutive width slices at word ``row mod D`` of arrays of ``D``
words (macro tiles side by side and, for a bank deeper than its macro, one above the other);
for a bank whose tiles found are shallower than the bank, one more set is filled in every
depth tile not yet found and the search repeated. A probe row that is not found, or a row of
a bank in no found tile, fails the test. The shipped sizes have no depth tiles (edge-pair:
four ``fakeregfile_64x64`` side by side; soc-cluster: four ``fakeram7_256x256`` per bank, with
the two-word row), so there the setup fills only the eight sets; the ECC and scrub tests
passed at both shipped sizes with this finder in the former one-word row format, in the
two-word format at the edge-pair shape only, and were not run at a size with depth tiles. This also checks the
page's row layout (bank ``line[BANK_W-1:0]``, row ``line[SET_W-1:BANK_W]``, ways low first,
each way its state word and above it its tag word, PLRU code word on top) and SECDED code.
The bench drives ``cfg_proto_i`` with MOESI and writes only that mode's state codes (S, EM,
O), the injection, clear and isolation inputs idle; the outputs the directory-error recovery
adds (``rs_rec_live_o``, ``rs_rec_hit_o``, ``rs_rec_tag_o``, ``rs_rec_state_o``,
``rs_fence_o``, ``flt_dir_tag_o``, the clear) are not checked by a unit test; a tag word's
double error is tested at the top level only (dir_error_tag). The
storage model (``sf_model.SfParams``: register file up to 256 sets, else
``min(8, max(4, SF_SETS/256))`` one-port banks; write buffer only with banks; sweep of
``SF_SETS/banks`` cycles) was read against doc/units/snoop_filter.rst (Configuration, Entry
and row layout, Storage, Reset sweep) and the SECDED functions against the description in
``rtl/include/ehn_secded.vh``, without reference to the store's RTL; the depth tiles were the
one disagreement (the earlier model took every bank to be one array deep). Not tested:

- that writing a poisoned way clears its poison: a legal engine cannot write that way;
- errors in a row held in the write buffer;
- ``lk_kill_i`` in a cycle that follows no acceptance (the page does not define it).

Protocol model check (SPIN)
---------------------------

``make formal`` (and ``make formal-protocol`` alone) runs ``dv/formal/protocol/run_spin.py``
at two bounds, each in MESI, MOESI and MESIF mode (the rule table is the same in every
configuration, so the check runs once): six searches, run in parallel with the block proofs by
``dv/formal/run_formal.py`` (``FORMAL_JOBS`` at a time, each with its result line; a search
that does not pass fails unless README.md's Known issues section lists it as
``formal-protocol::<bound>/<mode>``). It installs SPIN (Debian package ``spin``) when it is
missing. For each run,
``gen_promela.py`` reads ``rtl/protocol/ehn_pe_rules.txt`` (the source the engine's table is
generated from) and ``rtl/include/ehn_defs.vh``, inserts the table's rows into the
hand-written model ``dv/formal/protocol/ehn_protocol.pml`` and writes the result under
``build/formal/``; spin (``-o3``, statement merging off) writes the verifier, gcc compiles it
(``-O0 -DSAFETY``, no ``-march``) and ``pan`` searches the whole state space.

The model:

- Home: one transaction per line at a time; a request for a line in a transaction waits in
  the request network (``doc/architecture.rst``, Ordering and serialization). The row
  applied is the first matching row of the table, written into the model by the generator
  from the table source (no row is written by hand); its actions are applied as
  ``doc/protocol.rst`` (Rule table) defines them: directory update, forward to the owner,
  Inv to others (or all), data from memory or the owner, DATA, GRANT, PUT_ACK or COMP,
  relayed or collected Inv-Acks, ``wr``, ``drop``, ``wb``, ``cmp``. An ATOMIC reads the
  line (memory or the owner's data), writes its result and returns the old line; a PutV's
  bytes become the last write when its transaction ends. A table with the EVICT message and
  the busy states gets back-invalidation as ``doc/protocol.rst`` (Back-invalidation) gives it:
  a miss whose row allocates in a full set marks a valid, not busy way busy (any one of them),
  enters an EVICT for its line into that line's chain (at most two victim entries, as
  edge-pair's reserve) and waits for a way-free or victim-free event; every other message sees
  a busy way as the state it was made from, EVICT sees its busy form; a row that empties the
  way ends its busy state. The generator fails, naming the row, on a section, column or
  action it does not know, and on a table without EVICT rows when a set of fewer ways than
  lines is asked for.
- Clients, from ``doc/protocol.rst`` (client states, Client behaviour on snoops) and the
  ordering rules of ``doc/coherent_port.rst``, written without reference to the RTL:
  MESI-class clients send GetS and GetM from I, GetM from S, F and O, PutS from S and F, PutE,
  PutM and PutO from E, M and O, and ATOMIC from I, S and F; they store in E (silent upgrade to
  M) and in M; a request outstanding sits beside the state the client still answers snoops
  from (SM_AD to IM_AD on an Inv, a Put answered from its pre-Put state); a line with a Put
  outstanding is not read. A snoop in a state the table of client behaviour does not list is
  a finding. RC clients send GetV and ATOMIC from I and PutV from I or V, and drop V silently
  (self-invalidation); the home does not track them. Each client sends at most a fixed number
  of requests, so that every run ends.
- Requests that no client of the sender's class may send in the mode (``--illegal``, at the
  one-line bound): in each run one such request, from any client and any state: a MESI-class
  PutO in MESI and MESIF (which have no O), a GetS from the RC client. The home must meet it
  with an illegal row; its error response ends the request at once and changes nothing else.
  The model decides which requests these are from the modes and classes of
  ``doc/protocol.rst``, not from the table.
- Networks: the snoop network to each client is a FIFO (ordering rule 1; an Inv is never
  overtaken by a later forward); requests, home-to-client responses, data and relayed
  Inv-Acks, and client-to-home answers are unordered. One request per client and line
  (rule 6).
- Data: one bit per copy (memory, each client, each message carrying data), set on the copy
  that holds the last write; a store or a performed PutV or ATOMIC clears every other copy.

Checked after every step: single writer or multiple readers per line (a client in E or M
with no request outstanding is the only one holding a readable state S, E, M, O or F), and
every readable copy holds the last write; a GetV's data and an ATOMIC's old line hold it.
Checked in every final state (no process can move): no request unanswered and no transaction
open, no message or snoop in flight, no EVICT waiting and no way busy, the last write in
memory or in a client, and the directory agreeing with the clients (sharer bits exactly the
MESI-class holders, EM with the E or M client as owner, O or F with that client as owner).
Also failures: a request matching no row or an illegal row, a request that no client of its
class may send matching a legal row, an action that cannot apply (a
forward with no owner, DATA with no data source, ``wr`` for a request without data, an
EVICT row that answers a requester), an unexpected message at either side, a network slot or
snoop queue beyond the bound. pan's "errors: 0" after a full search is the pass; an assertion,
an invalid end state, "max search depth too small", a memory limit, a missing tool, a tool
error and any output line the script does not recognise fail the run.

Rows matched: the generated model records, in C code outside the state vector (it adds no
state: the one-line MESI search stores 442,672 states with and without it), the first
transition that matches each row, and prints the row's name (``ROW-MATCHED``). After a
completed search ``run_spin.py`` lists the rows of the mode that no transition matched and
judges them (``--bound``) against ``dv/formal/protocol/unmatched_rows.txt``: every such row
must be listed there for that search (``<bound>/<mode>``) with the reason it is out of reach
(an illegal row for a request the model does not send, a directory state the mode has not,
no eviction at one line, a race or a sharing the bound's two MESI-class clients do not
produce), and a listed row that was matched fails the search too (its line is stale). The
list names rows only, so a change of a row's actions (for example PV2 and PV3) does not touch
it; a row that moves, vanishes or becomes shadowed does. Seen to fail: the one-line search in MESI
without the request that no client of its class may send, judged as ``one-line``, failed on
CK_CLASS and PI1 (never matched there and not listed for it), 34 s.

Bounds (``make formal``; the same in every mode):

=============  ======================================================================
Bound          Clients, lines, requests
=============  ======================================================================
one line       two MESI-class clients and one RC client; one line (no eviction); at
               most 3 requests per client; MESI-class clients also send ATOMIC; one
               request that no client of its class may send (``--illegal``)
eviction       two MESI-class clients and one RC client; two lines in one set of one
               way (a miss of one line while the other holds the way evicts it); at
               most 2 requests per MESI-class client and 1 per RC client; MESI-class
               clients also send ATOMIC; two victim entries
=============  ======================================================================

Eviction flow. ``make formal`` models the flow of the RTL on this branch: a miss whose row
allocates in a full set marks a victim busy and waits for a way-free or victim-free event
(``--evict-flow wait``). ``--evict-flow install`` models the flow with the new line installed
in the same update: the miss's row is applied at once in the victim's way, the victim line
keeps its state (and owner or forwarder) in its own entry, holding no way, until its EVICT
row has emptied it, and every request of the victim line waits behind that EVICT (the victim
line is visible to the address CAM). With no victim (every valid way busy or no victim entry
free) the request waits for its set as before. This follows doc/protocol.rst, Full-rate
eviction, except the victim choice: the page excludes every line with a tracker entry, the
model may choose a line with a transaction open (its EVICT then waits for it), so its runs
include the page's choices. Both flows also check after every step that no
more lines hold ways than the set has. Where the table names a busy form of F (``DIR_BF``),
an EVICT sees a busy DIR_F way as DIR_BF, otherwise as DIR_BS; in both the model keeps the
forwarder in its directory (every message other than EVICT sees the state the way was made
from), so a loss of the forwarder by the engine's own mapping of busy states is outside the
model.

Message buffers in both: one request slot per client and line, one response slot and one
relayed-Inv-Ack counter per client and line, one INV_ACK, forwarded-data and COMP_ACK slot
per client and line (client to home), and a snoop FIFO of one entry per line for each client.
A send into a full slot or FIFO fails the run (no run of an unchanged table did). pan's depth limit is 1,000,000
steps, its memory limit 4,096 MB (6,000 MB for the eviction bound).

Results of ``make formal FORMAL_JOBS=3`` on this revision (pan's figures; the time is
``run_spin.py``'s, generation, compile and search, on the shared 8-core machine at a load
average of about 30 from other builds, so longer than on a quiet machine; the whole
``make formal`` took 12 min 34 s, its 16 jobs 752 s of it, with 3 jobs at a time):

=============  =====  ======  =========  =====  =====  ========  ==============
Bound          Mode   Result  States     Depth  MB     Time (s)  Rows matched
=============  =====  ======  =========  =====  =====  ========  ==============
one line       MESI   pass    1,197,601  4,906  356    173       23 of 56
one line       MOESI  pass    1,306,421  5,143  372    201       31 of 57
one line       MESIF  pass    1,345,156  4,906  378    206       27 of 56
eviction       MESI   pass    1,922,968  5,316  639    462       24 of 56
eviction       MOESI  pass    2,290,594  5,340  726    502       32 of 57
eviction       MESIF  pass    2,007,668  5,316  659    442       28 of 56
=============  =====  ======  =========  =====  =====  ========  ==============

Every row never matched is listed with its reason in ``dv/formal/protocol/unmatched_rows.txt``
(none unlisted, none listed and matched). The request that no client of its class may send
takes the one-line searches from 442,672 to 1,197,601 states in MESI (27 s to 104 s in a
search run alone at a load of about 12); it makes CK_CLASS and PI1 (MESI, MESIF) matched
there. Earlier results, before that request and the row judgement: one line 442,672 (MESI),
574,285 (MOESI, after the AT3 fix below) and 496,663 (MESIF) states; eviction 1,922,968,
2,290,594 and 2,001,652.

With the check of lines holding ways added, the eviction bound in MESI was rerun (wait flow,
the table of this branch): pass, 1,922,968 states, depth 5,295, 624 MB, 2,301 s at a load of
about 60; the other modes and the one-line bound were not rerun for it (at the one-line bound
one line and one way cannot exceed the set).

Install flow, eviction bound (``run_spin.py`` with ``--evict-flow install``; not part of
``make formal``, which models the flow the RTL has), table of this branch, on the shared
machine at a load of about 60:

=============  =====  ==============================  =========  =====  =====  =========
Bound          Mode   Result                          States     Depth  MB     Time (s)
=============  =====  ==============================  =========  =====  =====  =========
eviction       MESI   pass                            2,271,308  4,545  703    2,269
eviction       MOESI  pass                            2,785,318  4,563  821    2,688
eviction       MESIF  pass                            2,375,196  4,545  727    2,545
=============  =====  ==============================  =========  =====  =====  =========

The table with DIR_BF (a busy DIR_F way keeps its forwarder; EV5 invalidates every holder of
DIR_BF; EV2 with ``Inv others``), given to ``run_spin.py --rules``/``--defs`` as a copy of
its source before it reached this branch, at the eviction bound in MESIF, wait flow: pass,
2,007,668 states, depth 5,295, 643 MB, 1,247 s; EV5 matched. GS13 (a GetS from a client that
does not hold a DIR_F line) is never matched at this bound (two MESI-class clients hold a
DIR_F line both), so the race of a GetS with a busy DIR_F way needs three MESI-class clients,
a bound that does not finish here (below).

The eviction bound needs a table with the EVICT message and the busy states (rows EV1 to EV4,
BSY, PI1 to PI5 and the directory states DIR_BS, DIR_BE, DIR_BO of ``doc/protocol.rst``,
Back-invalidation); the figures above are of that table. On a table without them the run
fails at once ("a set with fewer ways than lines cannot be modelled"). The same table was also
searched at the eviction bound without MESI-class ATOMIC (not part of ``make formal``): MESI
pass, 941,623 states, depth 5,261, 378 s; MOESI pass, 1,215,319 states, depth 5,285, 441 s;
MESIF pass, 990,059 states, depth 5,261, 383 s; and so with 2 requests per RC client: MESI pass,
7,004,925 states, depth 5,874, 1,829 s; MESIF pass, 7,327,357 states, depth 5,874, 1,841 s;
MOESI pass, 9,097,271 states, depth 5,924, 2,268 MB, 1,958 s.

Finding: AT3 in MOESI. A MESI-class client that holds a DIR_O line in S and sends ATOMIC
meets AT3 (``I, owner none, clr; FGM; Inv others; owner; DATA none; cmp``): ``Inv others``
leaves out the requester, so its S copy survives the atomic's write while the directory goes
to DIR_I. Trail: client 0 GetS (E) and a store (M); client 1 GetS (GS7: O, client 1 in S);
client 1 ATOMIC (AT3). AT2 sends ``Inv others and r`` for the same case in DIR_S and DIR_F.
The one-line and eviction MOESI runs failed on it (the eviction run with the same trail).
AT3 was then changed in the table source to ``Inv others and r``; with the model unchanged,
``make formal`` passes in all three modes at both bounds (the pass figures in the table above,
depth and memory of the eviction run not copied out). The reference model's AT3 row
(``dv/model/ehn_rules.py``) was changed to ``Inv others and r`` afterwards, with PV2 and PV3
(model tests: ``test_model_inv_requester.py``).

Deliberate faults of the checker (applied to a copy of the table, in MESI at the one-line
bound, the last two at the eviction bound without MESI-class ATOMIC; the committed table is
unchanged): each one-row change below was caught.

======================================================  ==========================================
Change to a copy of the table                           Caught by
======================================================  ==========================================
GS6 without ``wb``                                      DATA-VALUE (stale copy read)
PM1 ``drop`` instead of ``wr``                          DATA-VALUE (a GetV returns a stale line)
GM2 without ``Inv others``                              SWMR (one writer and two readers)
PS2 ``illegal``                                         TABLE (a legal PutS meets an illegal row)
GS1 without ``cmp``                                     BOUND (a second COMP_ACK sent while the
                                                        home takes none)
AT2 ``Inv others`` instead of ``Inv others and r``      DATA-VALUE (stale copy read)
PI1 moved below ST3 (one-line bound with the request    TABLE (the MESI-class PutO, never sent
that no client of its class may send)                   in MESI, from a client in S met the
                                                        legal row ST1), 18 s
EV1 without ``Inv others and r``                        DIRECTORY (a client in S, its sharer bit
                                                        clear, at rest)
EV2 without ``wb``                                      DATA-VALUE (stale copy read)
======================================================  ==========================================

Without the request that no client of its class may send, the search of the table with PI1
moved below ST3 passes (MESI, one line: 442,672 states, PI1 never matched, as in the table
before the move, 34 s): a row that only such a request reaches is checked only with it.

Not modelled: partial writes (a PutV writes the whole line, so the merge of a PutV's bytes
over a forwarded dirty line is not checked); poison; requests that no client of the sender's
class may send other than the two of ``--illegal`` (opcodes 9 to 14, a Put that the sender's
own state does not allow), and the error response as a message (it ends the request at once);
RETRY and CREDIT; the I/O bridge; the cycle-level windows of the snoop-filter
pipeline (a request is looked up against the directory as it is when the home takes it);
the choice of victim (any valid way that is not busy is tried); directory errors. MESI-class
clients send no GetV or PutV. A bound of three MESI-class clients (one line, 3 requests each)
was started and stopped unfinished after 11 million states and 22 minutes on the shared
machine: it is not part of ``make formal`` and nothing is claimed for it.

Formal proofs of control blocks
-------------------------------

``make formal-blocks`` (part of ``make formal``) proves with SymbiYosys the properties of the
small control blocks, one task of ``dv/formal/blocks/blocks.sby`` each; a task passes only
when every assertion is proved for every input sequence the harness allows. The common
cells are proved by ``abc pdr`` (unbounded); the credit counters by k-induction
(``smtbmc yices``, depth 4) with strengthening invariants. A harness
(``dv/formal/blocks/ehn_blocks_fv.sv``, ``ehn_ing_crd_fv.sv``) instantiates the block, holds
reset low in the first cycle and leaves every input free after it, except that a valid/ready
input channel follows the channel rules (valid and data held while stalled, the rule the
input-side ``ehn_hs_chk`` checks of the producer in simulation) and that the credit counters'
inputs follow the ingress and client rules (below). The checkers are attached by the same
bind files as in simulation (``dv/assertions/common/ehn_common_bind.sv``,
``ehn_blocks_bind.sv``, ``dv/assertions/ingress/ehn_ing_bind.sv``), compiled with ``FORMAL``.
``formal-blocks`` then builds ``dv/formal/blocks/ehn_blocks_tb.sv``, a Verilator bench of the
four common cells and of ``ehn_ing_crd`` in its formal harness, with the same checkers as
concurrent SVA (the harness's assumptions and invariants run there as assertions), random
traffic and a reset under traffic, and runs it for 40,000 cycles with seeds 1 to 3 (the
top-level tests run the same checkers on every instance), and ``ehn_rsp_order_tb.sv``, a
Verilator bench of the rsp_order harness (``ehn_ccp_rsp_port`` with its ghost checker as
concurrent SVA, the harness's assumptions as assertions, random tracker responses, relays and
ingress responses, a reset under traffic), likewise. A task that ends FAIL, ERROR,
UNKNOWN (undecided) or TIMEOUT, or a bench run that does not finish, fails the target.

``make formal`` runs the tasks and the SPIN searches through ``dv/formal/run_formal.py``,
``FORMAL_JOBS`` at a time (default: the machine's cores), each with its result line (``PASS``,
``FAIL`` with the status and log, or ``KNOWN`` for a job listed in README.md's Known issues
section, the only one read).

==============  ==============================  ==========================================
Task            Block and parameters            Properties (module)
==============  ==============================  ==========================================
rr_arb_n4,      ``ehn_rr_arb``, N = 4 and 5     grant one-hot or zero, only to a requester,
rr_arb_n5                                       given whenever one asks, index matches
                                                (``ehn_arb_chk``); a requester that keeps
                                                asking is passed over by at most N-1 takes
                                                (``ehn_arb_fair_chk``)
wrr_arb_n3_w2   ``ehn_wrr_arb``, N = 3,         as above; passed over by at most the sum of
                WEIGHT_W = 2                    the other requesters' weights (0 counted as
                                                1), weights free inputs (a change restarts
                                                the count); turn holder one-hot or zero
fifo_d1,        ``ehn_fifo``, WIDTH = 3,        no write when full, no read when empty,
fifo_d3,        DEPTH = 1, 3 and 4              count bounds, flags, count step
fifo_d4                                         (``ehn_fifo_chk``); output valid and data
                                                held while stalled (``ehn_hs_chk``); against
                                                a queue in the checker: valid exactly when a
                                                word is held, output the oldest word, ready
                                                exactly when fewer than DEPTH are held
                                                (``ehn_queue_chk``); one-hot read and write
                                                pointers (``ehn_onehot_chk``)
skid            ``ehn_skid``, WIDTH = 3         ``ehn_hs_chk`` on the output and
                                                ``ehn_queue_chk`` with DEPTH 2 (full
                                                throughput: ready whenever fewer than two
                                                words are held)
ing_crd,        ``ehn_ing_crd``, N_CCP = 2,     the properties of ``ehn_ing_crd_chk``
ing_crd_e6      REQ_ENTRIES = 14 (edge-pair)    (below), the credit arbiter's
                and 6; at most 64               (``ehn_wrr_arb``) checkers and the
                transactions per client         harness's strengthening invariants
ing_crd_cover   as ing_crd_e6 (6 entries)       every cover point of ``ehn_ing_crd_chk``
                                                reached (one per property), depth 20
cdc_rr,         ``ehn_cdc_rr``, REQ_W = 2,      the crossing's eleven properties (below);
cdc_rr_core1,   RSP_W = 3; two free clocks,     every reset the page allows, one core-side
cdc_rr_apb1     a synchronizer model with       reset after the first (no second APB-side
                metastability                   one), one APB-side reset after the first
                                                (no second core-side one)
cdc_rr_cover    as cdc_rr                       the harness's ten cover points, depth 80
``*_r4``        as above, with at least four    cdc_rr_r4, cdc_rr_core1_r4,
                core-side edges between two     cdc_rr_apb1_r4: as the tasks without
                APB-side edges (the stated      ``_r4``; cdc_rr_r4_cover: the ten cover
                100 and 500 MHz)                points at the stated clocks themselves,
                                                depth 200; cdc_rr_live_r4: the two
                                                latency bounds, with the eleven assumed
                                                (cdc_rr_r4 proves them in an environment
                                                that contains this one), no reset after
                                                the first
rsp_order       ``ehn_ccp_rsp_port`` (one       a tracker-queue RSPH_ERR leaves on hrsp
                port's RSP output), payloads    only after every relay written into the
                reduced to the opcode and       relay queue before it (ghost checker
                txnid bit 0                     ``ehn_rsp_order_chk``: one RSPH_ERR write
                                                chosen freely, the tracker entries ahead
                                                of it and the older relays still queued
                                                counted); ``abc pdr``
==============  ==============================  ==========================================

Credit counters (``ehn_ing_crd``). The harness (``ehn_ing_crd_fv.sv``) writes the ingress and
client rules of ``doc/units/ingress.rst`` (Admission, retry and credit) as assumptions: per
port and cycle at most one head retired (an admission offer, one port per cycle, only with
the admission flag of its class; a RETRY only without it; a credited request taken or
dropped only while the client holds a credit of its class); a tracker free event only for a
port with a request in the tracker; at most 64 transactions of a client at the home (its
txnid space). Weights and reset are free in every cycle. Properties (``ehn_ing_crd_chk``, each
one clocked assertion of one expression and one cover point):

====================  ========================================  ===================================
Property              Checked                                   Cover point (against vacuity)
====================  ========================================  ===================================
crd_total             entries counted over the ports at most    every entry counted
                      REQ_ENTRIES
crd_pool_sum          pool count = sum of the ports' counts     both ports above their reservation
                      above their reservation
crd_pool_max          pool count at most the pool (SHR)         pool count = SHR
crd_no_wrap           retried-request and credit counts in      a port with retried requests of
                      0 to 64                                   both classes and a Get credit
crd_out_max           unused credits per port at most           a port holding CRD_OUT_MAX
                      CRD_OUT_MAX (4)
crd_no_underflow      no decrement of a port's count at zero    a decrement at a count of 1
crd_offer_onehot      admission offer one-hot or zero           offers of both ports in
                                                                consecutive cycles
crd_gnt_onehot        credit grant one-hot or zero              grants to both ports in
                                                                consecutive cycles
crd_offer_gnt_apart   an offer and a credit never for one port  an offer and a credit in one cycle
crd_pending_apart     pending offer and credit never for one    both pending in one cycle
                      port
crd_gnt_class         a credit only to a port with a retried    a Get credit after a Put credit
                      request of its class
crd_rsv_kept          per port: the other ports' entries, with  the other ports hold exactly that
                      pending consumptions, at most
                      REQ_ENTRIES - RSV_PORT (a port's
                      reservation is never taken by another)
crd_rsv_open          per port: below its reservation with no   below it, no retry waiting, the
                      retried request waiting, both admission   pool full
                      flags set
crd_no_starve         per port: below its reservation, with a   a grant to an entitled port that
                      retried request waiting, fewer than       waited
                      CRD_OUT_MAX credits and room for two
                      responses, it is granted a credit within
                      1 + the sum of the other ports' weights
                      (0 counted as 1) cycles while the
                      weights are unchanged
====================  ========================================  ===================================

The no-starvation bound follows from the credit arbiter's (the weighted round robin's wait
bound of ``ehn_arb_fair_chk``): an entitled port is a candidate in every cycle except the one
after its own grant, and some candidate is granted in every cycle. A port at or above its
reservation waiting for a pool entry has no bound that does not depend on the other ports
freeing entries; it is not a property here.

Strengthening invariants (``ehn_ing_crd_fv_inv`` in the harness, read by hierarchical name,
each an assertion proved in the same task): every registered flag equals the compare of the
counts it is registered from (reservation, pool and pending variants, retried-request,
give-back and unused-credit flags, stall flag); the module's counts equal the client's view
kept by the harness (``cnt + pending offer = requests in the tracker + unused credits +
entries to give back``; retried requests and credits per class); each client's transactions
within 64; the pending offer and credit one-hot, their pool flags as registered, and the pool
count plus the pending pool consumptions at most the pool; the checkers have seen the first
reset. With them k-induction at depth 4 proves all 37 assertions of ing_crd (17 of the
credit checker: 11, and 3 per port; 7 of the credit arbiter's checkers; 13 invariants: 5, and
4 per port) in 82 s (below), where ``abc pdr`` without the invariants had left 6 of the then
18 assertions undecided after 25 minutes.

Inputs that ``ehn_ing_crd`` may gain are tied inactive at the harness's one instance of the
module. With a per-port clear on isolation driven, the client view and the invariants need
the clear as an event of both (a cleared port's counts, credits and entries to give back go
to zero while the tracker may still free its requests): ``crd_no_underflow``, ``crd_total``,
``crd_pool_sum``, ``crd_pool_max``, ``crd_gnt_class`` (a credit pending at the clear) and the
tracker-free assumption need that premise, and ``crd_rsv_open`` and ``crd_no_starve`` the
premise that the port is not isolated. With a reclaim of unused credits driven, the client
may still send a credited request with a reclaimed credit: ``crd_no_wrap``, ``crd_out_max``,
``crd_no_underflow`` and the invariant of credits per class need the rule of what the module
does with such a request, and the harness's credited-request assumption the reclaim as an
event of the client view.

Not proved: the credit counters at soc-cluster's size (8 ports, 128 entries). A first
k-induction run of that size failed its induction step at depth 4 on the credit arbiter's
wait bound (with more than two candidates the weighted round robin's state needs invariants
of its own, which the harness does not have); a second, with that bound and
``crd_no_starve`` (which rests on it) removed, was started by hand and stopped after 6
minutes in its induction step, undecided, and so was the same at depth 2 after 12 minutes.
None is part of ``make formal``. The Put reserve of the pool (Gets never take the
last RSV_PUT pool entries) has no property: the module does not record the class of an
entry, and the tracker's free event does not name it (a planted fault that lets a Get offer
take a pool entry while a Get credit is waiting still passed every property, see below). The
cover task runs at 6 entries: at 14 entries a cover run with boolector reached 10 of the 17
cover points (through step 18) in 7 minutes and was stopped in step 19 after 11 minutes
(with the harness at 8 transactions per client); the proofs at 14 and at 6 entries have the
same assumptions.

Results (``make formal FORMAL_JOBS=3`` on the shared 8-core machine at a load average of
about 30 from other builds; times are sby's elapsed time per task; the assertion counts of
the common cells are those of the earlier runs, whose checkers are unchanged):

==============  ==========  ==================  ===========
Task            Assertions  Result              Time (s)
==============  ==========  ==================  ===========
rr_arb_n4       8           PASS (proved)       1
rr_arb_n5       9           PASS (proved)       1
wrr_arb_n3_w2   8           PASS (proved)       2
fifo_d1         15          PASS (proved)       1
fifo_d3         15          PASS (proved)       3
fifo_d4         15          PASS (proved)       9
skid            8           PASS (proved)       1
ing_crd         37          PASS (proved,       82
                            k-induction)
ing_crd_e6      37          PASS (proved,       32
                            k-induction)
ing_crd_cover   17 covers   PASS (all reached,  32
                            the last at step
                            15)
==============  ==========  ==================  ===========

The Verilator bench passed 40,000 cycles for each of seeds 1 to 3 (``make formal-blocks-sim``,
41 s with its build); in seed 1 every cover point of the credit checker was hit except
``crd_offer_gnt_apart_cov``, ``crd_pending_apart_cov`` and ``crd_rsv_open_cov`` (hit in
seeds 2 and 3 for the first two and seed 3 for the last).

Deliberate faults of the proofs and the bench (applied to copies, never committed): fixed
priority in ``ehn_rr_arb`` (mask never moves) failed rr_arb_n4 on ``arb_wait_bound`` of
requesters 1 to 3 at step 6; one extra take per turn in ``ehn_wrr_arb`` (``>`` for ``>=``)
failed wrr_arb_n3_w2 on ``arb_wait_bound`` at step 11; ``fifo_full_d`` stuck at 0 failed
fifo_d3 (abc pdr found the counterexample; sby's witness conversion then stopped with an
error); a read pointer that never moves failed fifo_d4 on ``queue_order`` at step 4; the skid
buffer's output always loading from the input failed skid on ``queue_order`` at step 5.
These five tasks were run on the harness that instantiated the checkers directly, before the
harness took them from the bind files. The bench built with the fixed-priority arbiter and the
skid fault stopped at its first assertion (``arb_wait_bound``, requester 3) with exit status 1.
In ``ehn_ing_crd``, the Put-class pool flag taken without the pending consumptions (always
``crd_put_ok_q[0]``): ing_crd_e6 ended UNKNOWN (induction failed on ``inv_pool_pend_a``), and
a bounded run of the same harness (smtbmc boolector, depth 16, 6 entries) failed
``crd_rsv_kept`` and ``inv_pool_pend_a`` at step 8. The Get-class admission without "no port
waits for a Get credit" passed ing_crd_e6 (the Put reserve above). The bench with its driver
offering without the admission flag stopped at the harness's admission assumption (an
assertion in Verilator) in cycle 175.

Request/response crossing (``ehn_cdc_rr``). The harness (``ehn_cdc_rr_fv.sv``, under the top
``ehn_cdc_rr_fv_top.sv``) is written from the pages Common cells (ehn_cdc_rr; ehn_sync and
ehn_rst_sync) and Register block (The crossing, with its cycles table; What each reset alone
does), not from the RTL. Time is the solver's step (``multiclock on``): ``src_clk`` and
``dst_clk`` are free inputs, so the two clocks run at any rate and in any order, never rising
in the same step (the top's assumption; an edge then sees the other side's flops before or
after that side's edge); the ``_r4`` tasks add the ratio of the stated clocks (100 MHz APB,
500 MHz core: at least four core-side edges between two APB-side edges, whatever the phases).
Each reset is asserted at any step and released only after two edges of its own clock, the
APB-side one also after three core-side edges (the page's assumptions; no assumption on the
core reset's length in APB cycles; the core-side count restarts at each APB reset that
follows an APB edge out of the last one); both are low in the first step; a release in the step of
an edge of its own clock leaves the flops in reset at that edge (checked on a small example),
as the count assumes. No request is offered while the APB side is in reset. The synchronizers
are ``ehn_sync_meta_fv.v``, read by Yosys's own reader into the black box that read_slang
leaves for ``ehn_sync`` (``cdc_rr.f`` gives read_slang the cell's ports): at an edge each bit
of the first stage resolves, chosen by the solver and each bit on its own, to the level just
before the edge, to the level at the previous edge (a change resolved one edge late) or to the
level one solver step before the edge (a change in the setup window, also the last change of a
level that changed twice since the previous edge); reset values are the cell's. One request,
picked by the solver, carries a mark bit in its word; the records follow it through both
sides, so every request is covered in some trace. A take or an answer of one side is judged
from flops of that side's clock (it happens at the edge, from the values just before it).
Every property is a clocked ``assert property`` of one expression on the solver's step, named
after its rule, with the page's title and section in the harness:

============================  ====================================================================
Property                      Checked (page, section)
============================  ====================================================================
p_req_taken_once              the marked request is taken by the responder at most once (Common
                              cells, ehn_cdc_rr, Ordering and Stalls)
p_req_take_raised             every take of the responder is of a request the requester took and
                              has neither had answered nor lost to an APB reset, or of an offer
                              that rose at one of the first three core edges after an APB
                              reset's assertion for the request raised and not answered at that
                              assertion (Register block, The crossing; What each reset alone
                              does, APB reset rows: nothing is executed; a request whose level
                              is still in the core side's synchronizer may still be taken, up to
                              the third core edge after the assertion, otherwise never; Common
                              cells, ehn_cdc_rr, Ordering and Stalls); "then at most once" is
                              p_req_taken_once. The offer, not the take, is timed: an offer is
                              held until ``dst_req_ready_i``, which is free here (the register
                              block's core side takes it at once). A request the requester took
                              at an APB edge in the very step of the APB reset's assertion
                              counts as raised for this window (the records cannot tell the two
                              apart; the crossing's own level never rises then)
p_req_take_word               the responder takes the word of the requester's last take (The
                              crossing: the words do not change while the other side reads them)
p_req_no_take_after_core_rst  the marked request is not taken after a core reset asserted after
                              it was raised, or one released after the last core edge before it
                              was raised (Core reset, access raised: not executed after the
                              reset; The crossing: a request raised around a core reset is never
                              taken)
p_rsp_ready_awaited           ``dst_rsp_ready_o`` only while a response is awaited (Common cells,
                              ehn_cdc_rr, Pipelining and Latency)
p_ans_once                    an answer is offered only for a request taken and not yet answered
                              (Ordering and Stalls: one word per round trip)
p_ans_held                    an answer stalled at an edge is still offered with the same abort
                              flag and data (Pipelining and Latency: stays until
                              ``src_rsp_ready_i``)
p_abort_zero                  an abort carries zero data (Ports; What each reset alone does:
                              PSLVERR with PRDATA 0)
p_abort_after_core_rst        an abort only with a core reset since the responder's last answer
                              (Ports: the responder was in reset; PSLVERR only in the core reset
                              rows)
p_real_ans_whole              a real answer of the marked request is the whole word the responder
                              answered to it (a real response is taken whole; no later transfer
                              gets an earlier access's response; every later access reads the
                              right word)
p_ans_decided_apb_side        an answer of the marked request that rises at an APB edge, the
                              responder having answered it with no core reset up to the APB edge
                              before, is real and whole (The crossing: the answer is decided from
                              APB-domain flops only; Core reset, access raised: the exception)
p_live_ans_bound              cdc_rr_live_r4 only: ``src_rsp_valid_o`` within five APB edges of
                              the take (cycles table: the request level at the take, 2 to 3 core
                              edges and 3 core cycles, within two APB edges at the ratio, then 3
                              to 4 APB edges)
p_live_take_bound             cdc_rr_live_r4 only: after a real answer the next request is taken
                              within three APB edges (cycles table: request low, then
                              acknowledge low, 2 to 3 core edges and 2 to 3 APB edges)
============================  ====================================================================

cdc_rr_live_r4 has no reset after the first, the requester always offering and taking the
answer at once, and the responder of the register block's core side (it takes a request at
once and offers the response within the two core cycles after the take). Cover points (tasks
cdc_rr_cover and cdc_rr_r4_cover; the latter runs the stated clocks themselves, ``dst_clk``
toggling every step and ``src_clk`` rising every tenth, a subset of the ``_r4`` environment):
``c_normal_real`` (a real answer, no reset since the request); ``c_apb_idle_real`` (APB reset,
APB idle: a later transfer real); ``c_apb_untaken_next_real`` (APB reset with the marked
request raised and not taken: a later transfer real); ``c_apb_taken_done`` (APB reset with it
taken: the core side completes it); ``c_core_idle_abort``, ``c_core_idle_real`` (Core reset,
APB idle: a later transfer refused, or real); ``c_core_raised_abort`` (Core reset, access
raised and not taken: refused); ``c_core_answered_abort``, ``c_core_answered_real`` (the
access executed and answered before the core reset: refused, or the exception, whole);
``c_decided_before_rst`` (the exception at its edge: a core reset after the APB edge before
the answer rose).

Results on this RTL (each task through ``run_formal.py --jobs 3``, on the shared machine beside
other builds; wall-clock time per task):

===============  =======  =======  =========================================================
Task             Result   Time     Properties
===============  =======  =======  =========================================================
cdc_rr           PASS     41 s     all eleven proved
cdc_rr_core1     PASS     106 s    all eleven proved
cdc_rr_apb1      PASS     42 s     all eleven proved
cdc_rr_r4        PASS     210 s    all eleven proved
cdc_rr_core1_r4  PASS     280 s    all eleven proved
cdc_rr_apb1_r4   PASS     202 s    all eleven proved
cdc_rr_live_r4   PASS     151 s    both latency bounds proved, the eleven assumed (368 s with
                                   all thirteen asserted; that form ended TIMEOUT at 902 s
                                   beside make test in .ci/run)
cdc_rr_cover     PASS     21 s     all ten cover points reached, the deepest at step 38
cdc_rr_r4_cover  PASS     143 s    all ten cover points reached, the deepest at step 176
===============  =======  =======  =========================================================

The proof tasks' limit is 900 s, the cover tasks' 600 s. Before the APB reset's core-side count
restarted at each APB reset, the harness let an APB reset last one core edge (the count kept
its three from the last reset when no core edge came between the requester's first edge out of
it and the next reset), and cdc_rr disproved p_req_take_raised at step 67: a request lost to
such a reset was offered at the second core edge after its assertion, after the release; that
reset is outside the page's assumptions, so the trace is the harness's, not a fault of the
crossing. On that harness cdc_rr_core1, cdc_rr_r4, cdc_rr_core1_r4, cdc_rr_apb1_r4,
cdc_rr_live_r4 and both cover tasks passed (cdc_rr_apb1 was stopped before its end).

What these tasks cannot show. The model is zero-delay: a flop that one side reads raw from the
other (the request and response words) takes the other side's value of the step before the
edge, never a value in its setup window, so a metastability hazard of a flop read raw is not
visible to it; only the synchronized levels are given the choices above. That the words are
stable while read is the SDC's max-delay constraint and the rules above, not a result of these
tasks. Liveness is bounded and only without resets after the first (cdc_rr_live_r4): no task
shows that an access is answered after a core reset (the page's "back about eight APB
cycles"), or that the first access after the start is taken within a bound.
``p_abort_after_core_rst`` lets through an abort after an APB reset alone when the responder
has answered nothing since its last reset; ``p_req_no_take_after_core_rst`` covers a request
raised up to the first core edge after the reset's release, not every request raised before
the APB side has seen the reset (the page's wider claim). The responder's request channel
has no hold property here (Common cells, ehn_cdc_rr: ``dst_req_valid_o`` stays until
``dst_req_ready_i``); the random bench below checks it (``rr_dst_req_held``). The records
clocked by the harness's ``gclk`` (the cover points' reset and state records) are flops with
an undriven clock under read_slang (``CLK 1'x`` in the model), so they change at steps the
solver picks, not at every step; the assertions, also triggered by it, are checked at any
step the solver picks, which a proof covers, but a cover point reached on those records need
not be the row it names (not traced). The requester's request channel and the responder's response
channel are inputs here, left free beyond the requester's reset. These tasks do not run the
properties as concurrent SVA in Verilator; that half of the requirement is not shown here. The
parameters are small (a 2-bit request word, a 3-bit response word); the register block's
49-bit and 33-bit words are not run.

The crossing in a Verilator random bench (``make formal-cdc-sim``, part of ``make formal``).
``dv/formal/blocks/ehn_cdc_rr_tb.sv`` (file list ``cdc_rr_tb.f``) runs ``ehn_cdc_rr`` at the
register block's widths (49-bit request, 33-bit response) with ``ehn_sync`` replaced by
``ehn_sync_rand_sim.v`` (at each edge a bit that changed since the last one enters the first
stage as its old or its new level at random, each bit on its own, so each level follows after
two or three edges; reset values as the cell's). Written from Common cells, ehn_cdc_rr, and
Register block, The crossing and What each reset alone does; the checks use only the
crossing's ports.
Clocks: group stated_ratio, 100 and 500 MHz, each period within 0.5 % of its figure, up to 2 %
jitter per half period, random phases; group any_ratio, each period 1 to 16 ns (either side
faster), up to 8 % jitter. Each side is reset alone at random times (mixes from none to a reset
every 40 APB or 60 core cycles), at least two cycles of its own clock and the APB side also at
least three core cycles, released just after an edge of its own clock. Valid and ready are
random on all four channels with stalls of up to 8 cycles (any_ratio also withdraws requests
before their take in half its seeds, as the register block's APB side may); the responder
answers each request it takes once, after 0 to 30 cycles. Properties: ``ehn_cdc_rr_chk``
(``dv/assertions/common``, one instance per interface, concurrent SVA without ``or``,
``within`` or ``[->N]``) checks on the requester side the held request where the producer
holds it (``rr_src_req_held``, ``rr_src_req_stable``), the held answer (``rr_src_rsp_held``,
``rr_src_rsp_stable``), zero data with the abort flag (``rr_src_abort_zero``), one request at a
time (``rr_src_one_at_a_time``), an answer only for a request outstanding
(``rr_src_ans_taken``), every request answered within a bound (``rr_src_ans_bound``) and every
request offered while none is outstanding taken within a bound (``rr_src_take_bound``), and on
the responder side the held request (``rr_dst_req_held``, ``rr_dst_req_stable``) and response
(``rr_dst_rsp_held``, ``rr_dst_rsp_stable``), one request at a time
(``rr_dst_one_at_a_time``), ready while a response is awaited (``rr_dst_rsp_ready``) and
known levels; the bench's scoreboard, which follows every request by a tag in its word,
checks the cross-domain rules: the responder takes the requester's whole word
(``sb_take_word``), at most once (``sb_take_once``), never after its answer
(``sb_take_answered``), never a request taken by the requester up to the second APB edge after
a core reset's assertion or during it and not taken before it (``sb_core_rst_no_take``), and
never one dropped by an APB reset unless its offer rose by the third core edge after the
reset's assertion (``sb_apb_rst_no_take``; the bench sees an offer at the core edge after the
one that raised it, so it fails an offer first seen later than the fourth; What each reset
alone does, APB reset, access raised); a real answer is the responder's whole response word of that request
(``sb_ans_word``), never an earlier request's (``sb_no_stale``); an abort only for a request
that was outstanding at a core reset's assertion or taken between it and the time the APB side
must see the core side alive again (the assertion, 4 APB edges, the release, 4 core edges and
5 APB edges out of APB reset: one edge more than the two to three of each synchronizer pass),
and in group any_ratio also for a request taken 14 APB edges or more after a core reset's
release with no take by the responder since that core reset (``sb_abort_allowed``; What each
reset alone does, Core reset, APB idle: a transfer that starts while the APB side sees the
core side coming back waits, or gets PSLVERR with PRDATA 0 after 12 APB cycles of that; the
APB side sees the core side running two APB edges after the release at the earliest, and the
bench, which cannot see that view, allows the abort from then until the core side's first
take; at the stated clocks the APB side sees the core side up six to eight APB cycles after
the release, inside the window, so the 12-cycle abort is not allowed there); never an abort once the APB side has had 4 APB edges (the cycles
table's 3 to 4) after the responder's answer with no core reset (``sb_exception_whole``); at
the end, with resets and new requests stopped, every request answered and the crossing idle
(``sb_drain``). The bounds are the cycles table with each step at its longest plus one edge,
at the longest jittered periods over the shortest APB period: the answer 1 APB + 4 core
edges + the responder's stall and delay + 1 core + 5 APB edges, plus 6 APB edges for an answer
at once after a core reset and 2 APB and 2 core edges of margin; the take 14 APB + (stall + delay + 10) core edges, the path
after an APB reset. A seed passes only with exit status 0, its "cycles done" line and no
error; each group prints one result line, judged by ``dv/known_issues.py`` as
``formal-cdc-sim::<group>``; a build error fails the target. Results on this RTL (100 seeds per group, 40,000 core or APB cycles each; 79 s wall-clock with
the build, on the shared machine): stated_ratio PASS, 100 of 100 seeds (94,871 requests:
64,769 real answers, 25,563 aborts, 5,141 requests dropped by an APB reset, 388 of them still
taken; 8,678 APB and 18,791 core resets); any_ratio PASS, 100 of 100 (194,290 requests: 95,714
real answers, 84,438 aborts, 14,574 dropped by an APB reset, 3,606 of them taken; 26,457 APB
and 11,573 core resets). With the 12-cycle rule counted as the request's own wait in its setup
(12 APB edges) instead, any_ratio passed 47 of 100 seeds, the others failing
``sb_abort_allowed``; in seed 1001 (periods 12.0 and 14.5 ns, read with ``+trace``) the window
of the first core reset closed at 145 ns and a request taken at 229 ns, after offers withdrawn
and made again, was answered with the abort at 241 ns with no take by the responder since
that reset (the core side's slow return, Register block, Known weaknesses). The page counts
the 12 cycles from the APB side's view of the core side, not from the transfer's start, hence
the rule above. Deliberate faults (run on an earlier revision of the crossing, not on this RTL), each in a
wrapper around a copy of the crossing in the build folder (never committed), 12 stated_ratio seeds of 100,000 cycles,
continuing past errors: core resets after the first one kept from the crossing fail 10 seeds
(``rr_src_ans_bound``, ``rr_src_take_bound``, ``sb_core_rst_no_take``); APB resets likewise
fail 11 (``rr_src_ans_taken``, ``sb_ans_once``); the abort flag dropped fails 10
(``sb_ans_word``); an answer held back six APB cycles and turned into an abort by a core reset
meanwhile fails 10 (``sb_exception_whole``); the other seeds have no reset of that side after
the first, or no abort. Two faults were not caught beyond the crossing's own failures: every
offer to the responder held back eight core cycles, and an APB reset reaching the crossing
three APB cycles late (the crossing withdraws or has already made the offer of a dropped
request, so neither gives a late offer), so ``sb_apb_rst_no_take`` is shown by no deliberate
fault. Not shown: the model is zero-delay, so a word or flag that one side reads
raw from the other is never caught changing in its setup window (the SDC's max-delay
constraint and the rules above are not checked here); a pulse of a level that starts and ends
between two edges is never seen; the abort window, the answer bound (not suspended by a core
reset, since a raised request is withdrawn and answered at once) and the exception's four APB
edges follow the mechanism of Register block, The crossing, and must be derived again if it
changes; ``ehn_cdc_rr_chk`` is not bound in the top-level simulations (``ehn_common_bind.sv``
binds only ``ehn_hs_chk`` to the crossing).

Deliberate test bugs
--------------------

The rows of ``dv/mutants/deliberate_test_bugs.csv`` (below) are deliberate test bugs
(mutants): one-line RTL faults that are applied to a copy of the tree only, never committed
as RTL and never a switch in the product. They replace the table of an earlier revision,
whose lines later revisions had rewritten.

Draw. ``dv/mutants/candidates.sh`` lists every statement line of ``rtl/`` (an assignment or
a condition) outside the technology wrappers, comments, reset values, reset branches and
generate conditions (3,364 lines at the draw). The lines were drawn once, in the order of::

   dv/mutants/candidates.sh | shuf --random-source=<(openssl enc -aes-256-ctr \
     -pass pass:ermine-hn-mutants -nosalt </dev/zero 2>/dev/null)

taking each line from the top (column ``draw`` is its place in that order) and writing one
fault on it, until 15 control lines (valid, ready, state, select, count, enable, fault
events) and 15 datapath lines (data, address, index, parity, poison fields) were held. Skipped
lines of the draw: 6 (``rtl/tracker/ehn_trk_out.v``, the first line of a multi-line
concatenation, with no expression on it) and 30 to 39, 41 and 42 (control lines drawn after
the 15 control rows were held). Every row's line is elaborated in edge-pair, the smallest
configuration, so every row runs there.

Redraw of this revision: row 8's line (``rtl/snoop_filter/ehn_sf.v``, ``rs_way_o <= mt_way``)
was rewritten by the snoop filter's two-word row layout, so the row was redrawn with the same
command over the current tree (3,839 candidate lines), taking the next lines of its order after
the last draw used (43): draws 44 to 51 are control lines (the 15 control rows are held) and 52
is the pointer hold of ``ehn_fifo``'s one-entry branch (a pointer with one value); draw 53,
``rtl/regs/ehn_regs_core.v``, the zero read data of a write or a refused access, is the new
datapath row 8, against ``reg_map`` (which compares PRDATA of every refused read with 0).

A second redraw: the memory interface's rework removed the lines of rows 3
(``ehn_memif_wbb.v``, the write-back buffer's finish condition) and 18 (``ehn_memif_wch.v``,
the AWID), and direct transfer's decoupling removed row 16's (``ehn_dtx_mstrm.v``, the held
parity copy). The same command over that tree (3,947 candidate lines) gave, after draw 53:
54, ``rtl/snoop_filter/ehn_sf_iso.v``, the isolation sweep's count of sets left (control,
row 3, against ``safety_iso_sw_hw``, which reads HN_ISO_SWEEP until BUSY falls); 55 to 58
control lines and 59, ``rtl/snoop_filter/ehn_sf_store_rf.v``, the bypassed row of a
back-to-back same-set update (datapath, row 16, against ``set_pressure``); 60 to 62 and 64
control lines; 63, ``rtl/iob/ehn_iob.v``, skipped: built only when N_IOP > 1, so not in
edge-pair; 65, ``rtl/snoop/ehn_snp_col.v``, the port field of an illegal snoop answer's
record (datapath, row 18, against ``fault_ccp_illegal``; by reasoning that test sends no
illegal snoop answer, so the row may survive until a test does).

Run (``dv/run.py --mutants edge-pair``, which ``make test MUTANTS=edge-pair`` and ``.ci/run``
call, and ``make mutants``, ``dv/mutants/run_mutants.py``, which judges): the tree is copied
(no ``.git``, no ``build``) to ``build/mutants/edge-pair/tree``; there each row's old text, an
expression of the drawn line, is replaced by ``(ehn_mut_<id> ? (new) : (old))``, with the
register ``ehn_mut_<id>`` set at time 0 from the plusarg ``+ehn_mut_<id>`` (read only in the
copy). The copy's simulator is built once with the product's build options, at the same time
as the run's other builds. A test's unmutated result is its result in the same run on the
product's build (the copy with every select off is the product); as soon as a test of the
table has passed, each of its rows runs it with its plusarg and the test's fixed seed, in
its own folder (rows of one test run side by side), in the pool of the top-level tests. A
failing test (scoreboard, checker assertion or the testbench's cycle watchdog) kills the
row; a build error fails the whole target and kills nothing; there is no wall-clock limit.
Every result goes to ``build/mutants/edge-pair/results.jsonl`` with the stamp of what it was
made from (``applied.txt``: the rows' faults and a hash of ``rtl/`` and ``dv/``);
``make mutants`` judges those results when the stamp is the tree's and every row and test has
one, and otherwise runs the table's tests and rows first. The drawn
line is found by its text (column ``text``), the nearest occurrence to the drawn line number
if there are several; a row whose line or old text is no longer in its file fails the
target loudly and must be redrawn with the same command, taking the next lines of the
order. The target fails when a row's test fails unmutated, when a row did not run, when
more than two rows are waived (column ``result`` starting ``waived:``; ``METRIC
mutants_waived``), or when a row that is not waived survives (``METRIC mutants_killed``,
target: every row but the waived ones), unless ``README.md``'s known issues list ``- metric `mutants_killed`
in `edge-pair` at <count>: <reason>`` and no fewer rows than that count are killed.

Results (column ``result``, from ``build/mutants/edge-pair/results.jsonl``): the mutant
copy's build took 3,351 s at a load average of 60 to 70 on the shared machine, and each test
ran 0.3 to 11 minutes there (the first runner, which would have run two rows of one test in
one folder at once, was stopped during its unmutated runs and the fixed runner started with
``--reuse`` on the same copy and build; the ten unmutated runs already finished were taken
over from their results files): all
30 rows ran, 21 killed (rows 2, 3, 4, 5, 7, 8, 9, 10, 12, 13, 14, 15, 19, 20, 21, 23, 24, 25, 26, 27, 30) and 9 survived (rows 1, 6, 11, 16, 17, 18, 22, 28, 29): ``METRIC mutants_killed 21 of 30 run target >=28 MISSED``, ``METRIC mutants_waived 0``; the rows took 2,534 s of wall-clock time with the copy already built. Every test that ran unmutated in the copy passed
(atomic_alu, dir_error_mesi, fault_ccp_illegal, fault_mem_resp, fault_sf_uncorr, fault_snp_tmo, iob_bursts, iob_order, iob_random, many_lines_mesi, race_evict_mesi, read_after_write_back, read_miss, reg_access, set_pressure, share_mesi, write_back: every test of the table). Rows 1, 16, 18, 22 and 28 survived a test that does not reach their line (the reason in
each row, by reasoning, not traced) and are to be run against the test named there; row 29
needs a new test (no test forwards a poisoned line); rows 6, 11 and 17 were not analysed. Rows
15, 20 and 25 are counted as killed on cocotb's message that the simulator stopped before the
test ended (a bound checker's failing assertion stops it); which assertion stopped it was not
read from the logs. ``make mutants`` therefore fails in this revision
(survivors without waiver); nothing is waived.

.. csv-table:: Deliberate test bugs (mutants)
   :file: ../dv/mutants/deliberate_test_bugs.csv
   :header-rows: 1
