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
from dv.env.ehn_env import EhnEnv
from dv.env.ehn_tb_cfg import EhnTbCfg

OPS = {"<=": lambda a, b: a <= b, ">=": lambda a, b: a >= b, "<": lambda a, b: a < b,
       ">": lambda a, b: a > b, "==": lambda a, b: a == b}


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

    async def drain(self):
        """Every client request complete, every write answered, messages seen."""
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        extra = max(m.write_latency for m in self.env.mem) + 50
        await ClockCycles(self.env.dut.clk, extra)

    # -- helpers --------------------------------------------------------------------------
    def check(self, cond, text):
        if not cond:
            self.env.error(text)
        return cond

    def metric(self, name, value, unit, op, target):
        ok = OPS[op](value, target)
        line = (f"METRIC {name} {value} {unit} target {op}{target} "
                f"{'met' if ok else 'MISSED'}")
        print(line, flush=True)
        self.logger.info(line)
        path = os.environ.get("EHN_METRICS_FILE")
        if path:
            with open(path, "a") as fh:
                fh.write(line + "\n")
        return ok

    async def cycles(self, n):
        await ClockCycles(self.env.dut.clk, n)
