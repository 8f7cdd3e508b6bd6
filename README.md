# Ermine-HN

A directory-based coherent home node in Verilog-2005: coherent clients on a four-channel
valid/ready port, AXI4 memory ports, a transaction tracker that serializes every line, an
ECC-protected inclusive snoop filter, one table-driven protocol engine for MESI, MOESI and
MESIF directories and release-consistency clients, and an APB4 register block on its own
clock. The specification is in `doc/` (start with `doc/architecture.rst`).

```
 coherent ports (N_CCP)                                     memory ports (N_MEM)
 REQ  ->+----------+   +----------+   +-------------+   +----------+
 DAT  ->| ingress  |-->| tracker  |-->| snoop filter|-->| protocol |
        | queues,  |   | CAM, wait|   | SRAM, ECC,  |   | engine   |
        | WRR arb, |   | chains,  |<--| RMW bypass, |<--| (rule    |
        | wr slots |   | age order|   | PLRU        |   |  table)  |
        +----------+   +--+--+----+   +-------------+   +----+-----+
                          |  |  memory read/write requests     | actions
 RSP  <-[rsp out]<--------+  +---------------------------->+----------+  AXI4
 RSP  ->[rsp in]--completions--> tracker                   |  memory  |<=====> AR/R/AW/W/B
 DAT  <---------------[direct transfer]<-------------------| interface|
 SNP  <----[snoop issue and collection]<-- actions         | (WB buf) |
 RSP  ->Inv-Acks--^   relayed Inv-Acks --> rsp out         +----------+
 APB  ->[register block]-- configuration --> all units
 I/O ports (AXI4 slaves): I/O bridge not yet implemented
```

## Features that work

- Coherent ports with parity on every link; requests admitted one per cycle by a weighted
  round-robin arbiter (HN_PORTCFGn.WEIGHT); write-back data carried in per-port slots.
- Transaction tracker (up to 128 entries): address CAM, per-line wait chains in arrival order,
  age order, out-of-order free; speculative memory read issued before the directory answers.
- Snoop filter: set-associative, SECDED per way, pseudo-LRU, eight one-port banks (ASAP7 SRAM
  macros in soc-cluster), read-modify-write bypass, one lookup per cycle, cleared at reset; a
  background scrubber corrects single-bit errors in idle cycles and reports them.
- Protocol engine: the full rule table of `doc/protocol.rst` for MESI, MOESI and MESIF
  (HN_MODE.PROTO) and for MESI-class and RC requesters: E on an unshared read with silent
  upgrade, O supplying dirty data without a memory write, the MESIF forwarder, stale Puts.
- Snoop issue and collection: multicast Inv, Fwd-GetS and Fwd-GetM, per-client ordered snoop
  queues (an Inv before any later forward), Inv-Ack counting and relay to the requester.
- Direct transfer: memory data and an owner's forwarded data streamed to the requester's DAT
  link; forwarded dirty data written back where the rule says; poison on SLVERR/DECERR.
- Memory interface: per-port read queues, address interleave, a write-back buffer that answers
  later reads of its lines and orders writes of one line.
- Register block: APB4 with a handshake crossing; HN_CTRL, HN_MODE, HN_PORTCFGn, timeouts
  (stored), HN_FLT_EN/STATUS/FATAL with irq_fault and fault_n.
- Verification (`doc/test_plan.rst`): pyuvm on cocotb with client agents for both classes,
  cocotbext-axi memory agents with a 100-cycle latency, a reference model checking every grant
  (SWMR, data value), protocol checkers bound on every port; sharing, race, set-pressure and
  litmus (MP, SB, R, S, 2_2W) tests in MESI, MOESI and MESIF; unit testbenches of the tracker
  and the snoop filter.

## Configurations

| Configuration | N_CCP | N_IOP | N_MEM | TRK_DEPTH | Snoop filter | I/O width |
|---|---|---|---|---|---|---|
| soc-cluster (main) | 8 | 4 | 2 | 128 | 2048 sets x 16 ways (SRAM) | 128 |
| edge-pair | 2 (port 1 RC) | 1 | 1 | 16 | 64 sets x 4 ways | 64 |

## Set-up on a fresh machine

The machine needs Verilator 5.052, slang, Yosys 0.69 with read_slang, Verible and gcc on PATH;
Python packages are installed into `build/venv` from `dv/requirements.txt`.

- The main configuration's top-level simulation, printing its METRIC lines:
  `make venv && make test CONFIG=soc-cluster`
- All checks, as CI runs them: `bash .ci/run` (that is `make venv` and `make lint elab test`).

One test or seed: `build/venv/bin/python dv/run.py --config edge-pair --test read_miss --seed 3`.

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| ar_latency_idle (soc-cluster, edge-pair) | 5 cycles | <= 6 | make test |
| fwd_gets_latency_idle (soc-cluster, edge-pair) | 7 cycles | <= 8 | make test |
| sf_lookup_rate (snoop-filter unit, both sizes, random distinct lines) | 1.0 lookups/cycle | >= 1.0 | make test |
| synth_wns_wc (soc-cluster, before placement) | +355.5 ps | >= 0 | make synth |
| synth_wns_bc / synth_hold_wns_bc (soc-cluster) | +736.5 / +6.2 ps | >= 0 | make synth |
| apb_wns_wc (soc-cluster) | +6772.4 ps | >= 0 | make synth |

soc-cluster synthesizes to 609,394 cells (146,688 um^2 before placement, 24 fakeram7_256x256
macros), measured before the scrubber was added (doc/synthesis.rst). The timing is before
placement: no wire load, ideal clocks; layout (make pnr) is not built yet. Not yet measured:
read-miss stream bandwidth (>= 0.9 lines/cycle).

## Known issues

Each line is a failing test, a missed target or a feature not yet built. A failing test listed
here as "test `<config>::<name>`" does not fail `make test`; any other failure does.

Features not yet built:
- Back-invalidation on snoop-filter eviction: a miss in a full set repeats its lookup until a
  client frees a way, so a footprint larger than a set's ways stalls; tests keep their lines
  within the ways of each set, and the back-invalidation race test does not exist.
- Snoop-filter error injection (HN_ERRINJ).
- Retry and credit grant with per-port reserved tracker entries: a full tracker stalls REQ.
- Atomic unit: an ATOMIC request returns the old line but no operation is computed or written
  (and a dirty owner's line recalled for it is not written back); clients must not issue
  ATOMIC.
- I/O coherence bridge (I/O ports accept nothing), safety manager (timeouts, fault classes and
  logs, error injection, isolation): fault events only set HN_FLT_STATUS.

Weaknesses:
- The memory slave must not interleave read data of different IDs.
- An 8-entry write-back buffer limits sustained writes to about 8 lines per write round trip.
- A request with data dropped for bad parity leaves its data to pair with the port's next
  request with data (contained only once isolation exists).
- An illegal request (act_err) is not answered; the requester waits until the safety manager
  answers it with an error.
- Snoop-filter lookups one or two behind a same-set update may report no empty way when one
  exists (the tracker repeats the lookup).
- A forward answered with SNP_ACK, or an answer that matches no snoop, is reported as illegal
  and leaves its entry waiting until the safety manager's snoop timeout exists.
- A client that stalls its SNP link long enough stops all lookups (every port's snoop queue
  must keep room for the snoops still in the lookup pipeline).
- The release-consistency litmus mapping fences every access, so unfenced RC orderings are not
  tested; the Inv-before-data upgrade race is not run in MOESI.
