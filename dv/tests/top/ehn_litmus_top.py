"""Every litmus file of dv/tests/cases/litmus run on the design, through the litmus runner
(dv/litmus: run_litmus with CcpLitmusPort agents on the client caches and CocotbSim), in the
directory mode of the test file that subclasses EhnLitmusTop.

Two forms, chosen by the subclass:

- Coherent clients, SC mapping (KINDS False: litmus_mesi, litmus_moesi, litmus_mesif):
  per file REPS repetitions (60 in edge-pair, 20 in soc-cluster, whose simulation is much
  slower per cycle), each with its own seed drawn from the test's seed, a random placement
  of the threads on the coherent ports (distinct ports when there are enough), the initial
  stores, random start delays of 0 to 32 cycles and 0 to 8 cycles before each instruction,
  final fences and loads (the runner's defaults). The RC client uses the fenced mapping
  (each store released, each load acquired), so every final state must be one SC allows.
  In soc-cluster port 5 is programmed RC (HN_PORTCFG5.CLASS, as in the requirements'
  bring-up example), so that the threads fall on both client classes, as they do on
  edge-pair's ports 0 (MESI-class) and 1 (RC).
- Client kinds (KINDS True: litmus_kinds_mesi, litmus_kinds_moesi, litmus_kinds_mesif):
  the agents are the coherent ports and the I/O ports (cocotbext-axi AxiMaster through
  IopLitmusPort: a store is a write whose B has returned, a load a read). The RC client
  makes plain loads and stores and releases and acquires only at the file's MFENCE. Every
  assignment of the threads to the three kinds (MESI-class, RC, I/O) is run in turn,
  KIND_REPS repetitions each; a thread goes to a random port of its kind, so threads share
  a port when the configuration has fewer ports of a kind than threads of it. Each final
  state must be one the model of its placement allows (dv/litmus/litmus_rc.py: SC for
  MESI-class and I/O threads, the release-consistency cache model for RC threads).
- PLACE_ALL_ON_RC: every thread on the first RC port (threads sharing one port; the RC
  client's store and another thread's acquire on that port fall between each other).

Each location is its own line; file i uses the lines from REGION + i * LINES lines on, with
LINES the configuration's SF_WAYS (the most locations a file may have, so that no two files
share a snoop-filter set under the low-bit set index and the lines of one file fit in one
set whatever the index function); after each file every port gives up the file's lines. A
file with more locations than SF_WAYS fails the test.

A final state the model forbids fails the test after every file has run, naming file,
state, repetition seed and placement; the scoreboard checks every message as in every test.
"""

import itertools
from pathlib import Path

from dv.litmus import (CcpLitmusPort, CocotbSim, IopLitmusPort, LitmusFailure, load_litmus,
                       run_litmus)
from dv.tests.top.ehn_base_test import EhnBaseTest

CASES = Path(__file__).resolve().parents[1] / "cases" / "litmus"
REGION = 0x5_0000_0000
LINE = 64
KIND_NAMES = ("MESI", "RC", "IO")


class EhnLitmusTop(EhnBaseTest):
    PROTO = None
    KINDS = False
    PLACE_ALL_ON_RC = False
    # Repetitions per file, by configuration: soc-cluster simulates about 30 times slower
    # per cycle than edge-pair, and its CI budget is minutes.
    REPS = {"edge-pair": 60, "soc-cluster": 20}
    KIND_REPS = {"edge-pair": 8, "soc-cluster": 2}

    @property
    def reps(self):
        return self.REPS.get(self.cfg.name, min(self.REPS.values()))

    def configure(self, cfg):
        cfg.proto = self.PROTO
        cfg.backpressure = True
        if not any(cfg.port_rc(p) for p in range(cfg.n_ccp)) and cfg.n_ccp > 5:
            cfg.rc_extra = 1 << 5
        if self.KINDS:
            cfg.io_model = True

    def make_agents(self):
        agents = {p: CcpLitmusPort(self.env.ccp[p].cache, fenced=not self.KINDS)
                  for p in range(self.cfg.n_ccp)}
        self.kind_of = {p: ("RC" if self.cfg.port_rc(p) else "MESI") for p in agents}
        if self.KINDS:
            for i in range(self.cfg.n_iop):
                agents[self.cfg.n_ccp + i] = IopLitmusPort(self.env.iop[i], i)
                self.kind_of[self.cfg.n_ccp + i] = "IO"
        return agents

    def placements(self, test):
        """For KINDS: every assignment of threads to kinds, KIND_REPS times each."""
        n = len(test.threads)
        by_kind = {k: [p for p, kk in self.kind_of.items() if kk == k] for k in KIND_NAMES}
        kinds = [k for k in KIND_NAMES if by_kind[k]]
        combos = list(itertools.product(kinds, repeat=n))
        reps = self.KIND_REPS.get(self.cfg.name, 2)
        order = [c for c in combos for _ in range(reps)]
        state = {"i": 0}

        def place(rng):
            combo = order[state["i"] % len(order)]
            state["i"] += 1
            return {t: rng.choice(by_kind[k]) for t, k in enumerate(combo)}
        return place, len(order)

    async def body(self):
        files = sorted(CASES.glob("*.litmus"))
        self.check(bool(files), f"no litmus files in {CASES}")
        agents = self.make_agents()
        sim = CocotbSim(self.env.dut.clk)
        ways = self.cfg.sf_ways
        classes = ", ".join(f"{p}:{k}" for p, k in self.kind_of.items())
        self.logger.info(f"litmus on agents {classes}")
        failures = []
        for i, path in enumerate(files):
            test = load_litmus(path)
            if len(test.locations) > ways:
                self.check(False, f"{path.name}: {len(test.locations)} locations, more "
                                  f"than the {ways} ways of a snoop-filter set")
                continue
            base = REGION + i * ways * LINE
            seed = (self.cfg.seed * 1000 + i) & 0xFFFF_FFFF
            kw = {}
            reps = self.reps
            if self.KINDS:
                place, reps = self.placements(test)
                kw = {"placement": place,
                      "kinds": {p: ("RC" if agents[p].kind == "RC" else "SC")
                                for p in agents}}
            elif self.PLACE_ALL_ON_RC:
                rc = next(p for p, k in self.kind_of.items() if k == "RC")
                kw = {"placement": {t: rc for t in range(len(test.threads))}}
            try:
                result = await run_litmus(test, agents, sim, reps, seed, base,
                                          base + ways * LINE, log=self.logger.info, **kw)
                self.logger.info(f"{path.name}: {result.repetitions} repetitions, "
                                 f"{len(result.histogram)} distinct final states, none "
                                 f"forbidden")
            except LitmusFailure as exc:
                failures.append(f"{path.name} (runner seed {seed}): {exc}")
                self.logger.error(f"{path.name}: {exc}")
            await self.release_lines(base, ways)
        for text in failures:
            self.check(False, f"litmus outcome forbidden by the model: {text}")

    async def release_lines(self, base, ways):
        for p in range(self.cfg.n_ccp):
            cache = self.env.ccp[p].cache
            if cache.rc:
                await cache.release()
            for k in range(ways):
                await cache.evict(base + k * LINE)
