"""Every litmus file of dv/tests/cases/litmus run on the design, through the litmus runner
(dv/litmus: run_litmus with CcpLitmusPort agents on the client caches and CocotbSim), in the
directory mode of the test file that subclasses EhnLitmusTop.

Per file: REPS repetitions (60 in edge-pair, 20 in soc-cluster, whose simulation is much
slower per cycle), each with its own seed drawn from the test's seed, a random
placement of the threads on the coherent ports (distinct ports when there are enough), the
initial stores, random start delays of 0 to 32 cycles and 0 to 8 cycles before each
instruction, final fences and loads (the runner's defaults). Ports: every coherent port of
the configuration; in soc-cluster port 5 is programmed RC (HN_PORTCFG5.CLASS, as in the
requirements' bring-up example), so that the threads fall on both client classes, as they
do on edge-pair's ports 0 (MESI-class) and 1 (RC). Random backpressure on every link.

Each location is its own line; file i uses the lines from REGION + i * 4 lines on (at most
four locations per file), so that no two files share a snoop-filter set under the low-bit
set index, and after each file every port gives up the file's lines, so that at most four
lines are held at once (within SF_WAYS whatever the index function).

A final state that sequential consistency forbids (the runner's check: every register and
location, against the enumerator's SC outcomes of the same test) fails the test after every
file has run, naming file, state, repetition seed and placement; the scoreboard checks every
message as in every test.
"""

from pathlib import Path

from dv.litmus import CcpLitmusPort, CocotbSim, LitmusFailure, load_litmus, run_litmus
from dv.tests.top.ehn_base_test import EhnBaseTest

CASES = Path(__file__).resolve().parents[1] / "cases" / "litmus"
REGION = 0x5_0000_0000
LINES_PER_FILE = 4
LINE = 64


class EhnLitmusTop(EhnBaseTest):
    PROTO = None
    # Repetitions per file, by configuration: soc-cluster simulates about 30 times slower
    # per cycle than edge-pair, and its CI budget is minutes.
    REPS = {"edge-pair": 60, "soc-cluster": 20}

    @property
    def reps(self):
        return self.REPS.get(self.cfg.name, min(self.REPS.values()))

    def configure(self, cfg):
        cfg.proto = self.PROTO
        cfg.backpressure = True
        if not any(cfg.port_rc(p) for p in range(cfg.n_ccp)) and cfg.n_ccp > 5:
            cfg.rc_extra = 1 << 5

    async def body(self):
        files = sorted(CASES.glob("*.litmus"))
        self.check(bool(files), f"no litmus files in {CASES}")
        agents = {p: CcpLitmusPort(self.env.ccp[p].cache) for p in range(self.cfg.n_ccp)}
        sim = CocotbSim(self.env.dut.clk)
        classes = ", ".join(f"{p}:{'RC' if self.cfg.port_rc(p) else 'MESI'}"
                            for p in agents)
        self.logger.info(f"litmus on ports {classes}, {self.reps} repetitions per file")
        failures = []
        for i, path in enumerate(files):
            test = load_litmus(path)
            if len(test.locations) > LINES_PER_FILE:
                self.check(False, f"{path.name}: {len(test.locations)} locations, more "
                                  f"than {LINES_PER_FILE}")
                continue
            base = REGION + i * LINES_PER_FILE * LINE
            seed = (self.cfg.seed * 1000 + i) & 0xFFFF_FFFF
            try:
                result = await run_litmus(test, agents, sim, self.reps, seed, base,
                                          base + LINES_PER_FILE * LINE,
                                          log=self.logger.info)
                self.logger.info(f"{path.name}: {result.repetitions} repetitions, "
                                 f"{len(result.histogram)} distinct final states, none "
                                 f"forbidden by SC")
            except LitmusFailure as exc:
                failures.append(f"{path.name} (runner seed {seed}): {exc}")
                self.logger.error(f"{path.name}: {exc}")
            await self.release_lines(base)
        for text in failures:
            self.check(False, f"litmus outcome forbidden by SC: {text}")

    async def release_lines(self, base):
        for p in range(self.cfg.n_ccp):
            cache = self.env.ccp[p].cache
            if cache.rc:
                await cache.release()
            for k in range(LINES_PER_FILE):
                await cache.evict(base + k * LINE)
