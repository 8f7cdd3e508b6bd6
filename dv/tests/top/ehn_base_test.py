"""Base of the top-level tests: configuration, environment, reset, bring-up, drain.

A test file holds one test: a subclass that sets SEED (the fixed seed, which dv/run.py reads
from the file and passes to the simulation) and overrides body(); optional hooks configure()
(options before the environment is built: set cfg.proto there to run in MOESI or MESIF) and
bringup() (default: EhnBringup.coherent(cfg.proto), MESI unless configure() changed it).
"""

import os

import cocotb
from cocotb.triggers import ClockCycles
from pyuvm import ConfigDB, uvm_test

from dv.env.ehn_bringup import EhnBringup
from dv.env.ehn_defs import D
from dv.env.ehn_env import EhnEnv
from dv.env.ehn_tb_cfg import EhnTbCfg
from dv.known_issues import metric_line

IDLE_READS = 10     # HN_STATUS reads at the end of a test before a busy home fails it
IDLE_GAP = 100      # cycles between them
MEM_POLLS = 100     # polls of the memory agents at the end of a test for bursts in flight
MEM_POLL_GAP = 10   # cycles between them
SWEEP_SLACK = 16    # cycles past SF_SETS allowed for the clearing sweep to end


def mem_idle(agent):
    """A memory agent has no read data and no write response left to send."""
    return not agent.r_pending and not agent.b_pending


class EhnBaseTest(uvm_test):
    SEED = None

    def configure(self, cfg):
        """Override to change options (backpressure, RC ports, watchdog) per test."""

    def build_phase(self):
        seed = int(os.environ.get("EHN_SEED", cocotb.RANDOM_SEED))
        self.cfg = EhnTbCfg.from_env(seed)
        self.configure(self.cfg)
        ConfigDB().set(None, "*", "tb_cfg", self.cfg)
        self.env = EhnEnv("env", self)
        self.logger.info(f"configuration {self.cfg.name}, seed {seed}")

    async def bringup(self):
        await EhnBringup(self.env).coherent(self.cfg.proto)

    async def body(self):
        raise NotImplementedError

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        if self.cfg.backpressure:
            env.set_backpressure(True)
        await env.start()
        await env.reset()
        await self.bringup()
        await self.body()
        await self.drain()
        self.drop_objection()

    async def drain(self, check_idle=True):
        """Every client request complete, every write answered, messages seen; then, unless
        check_idle is False, the home must be idle (check_home_idle)."""
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        extra = max(m.max_write_latency() for m in self.env.mem) + 50
        await ClockCycles(self.env.dut.clk, extra)
        # memory bursts still in flight (a write issued late, a B with a longer latency)
        for _ in range(MEM_POLLS):
            if all(mem_idle(m) for m in self.env.mem):
                break
            await ClockCycles(self.env.dut.clk, MEM_POLL_GAP)
        if check_idle:
            await self.check_home_idle()

    async def check_home_idle(self):
        """The home holds nothing once every client request is complete.

        HN_STATUS.IDLE (doc/registers.rst: no tracker entry in use) is read over APB until it
        reads 1, at most IDLE_READS times IDLE_GAP cycles apart (an entry may still free
        after its last message, e.g. a write-back entry at its memory write's B); then, at
        the ports, no message waits on the links the home drives (SNP, RSP and DAT of every
        coherent port, AR and AW of every memory port) and no memory burst is outstanding at
        the memory agents. A tracker entry, a queued snoop or response, or a memory request
        left behind fails the test. The write-back buffer and the snoop unit's entries have
        no status bit of their own (HN_STATUS.IDLE covers the tracker only): they are seen
        only through what they leave on these links.
        """
        env = self.env
        idle = None
        for _ in range(IDLE_READS):
            val = await env.apb.read(D.HN_STATUS)
            idle = val is not None and (val >> D.HN_STATUS_IDLE_B) & 1
            if idle:
                break
            await ClockCycles(env.dut.clk, IDLE_GAP)
        self.check(idle, f"home not idle at the end: HN_STATUS.IDLE read 0 in {IDLE_READS} "
                         f"reads {IDLE_GAP} cycles apart after every request completed "
                         f"(a tracker entry was not freed)")
        dut = env.dut
        for p in range(self.cfg.n_ccp):
            g = dut.g_ccp[p]
            for link in ("snp", "hrsp", "hdat"):
                self.check(not int(getattr(g, f"{link}_valid").value),
                           f"home not idle at the end: port {p} {link} valid with no "
                           f"request outstanding")
        for m in env.mem:
            g = dut.g_mem[m.port]
            for ch in ("arvalid", "awvalid"):
                self.check(not int(getattr(g, f"mem_{ch}").value),
                           f"home not idle at the end: memory port {m.port} {ch} high")
            self.check(mem_idle(m), f"home not idle at the end: memory port {m.port} has "
                                    f"R or B bursts outstanding")

    # -- helpers --------------------------------------------------------------------------
    def check(self, cond, text):
        if not cond:
            self.env.error(text)
        return cond

    def metric(self, name, value, unit, op, target):
        """Print (and append to EHN_METRICS_FILE) the METRIC line of a figure measured in
        this configuration, in the format of dv/known_issues.py; returns whether it is met."""
        line, ok = metric_line(name, value, unit, op, target, self.cfg.name)
        print(line, flush=True)
        self.logger.info(line)
        path = os.environ.get("EHN_METRICS_FILE")
        if path:
            with open(path, "a") as fh:
                fh.write(line + "\n")
        return ok

    async def cycles(self, n):
        await ClockCycles(self.env.dut.clk, n)

    async def wait_sweep(self):
        """Until the snoop filter's clearing sweep after reset has ended.

        Watches the filter's lk_ready_o through the hierarchy (doc/units/snoop_filter.rst:
        low during the reset sweep, high in the next cycle; the lookup input is idle here,
        so its write buffer is empty). The sweep writes at least one row per cycle, so it
        ends within SF_SETS cycles; a lk_ready_o still low then fails the test.
        """
        ready = self.env.dut.u_dut.u_sf.lk_ready_o
        for _ in range(self.cfg.sf_sets + SWEEP_SLACK):
            if int(ready.value):
                return
            await ClockCycles(self.env.dut.clk, 1)
        self.env.error(f"snoop filter lk_ready_o still low {self.cfg.sf_sets + SWEEP_SLACK} "
                       f"cycles after the bring-up: the clearing sweep did not end")
