"""Top-level pyuvm environment of ehn_top (through the wrapper dv/tb/ehn_tb.v).

Components: one CcpAgent per coherent port (class from the configuration's CCP_RC_MASK and
the test's rc_extra; the agents answer snoops as the directory mode the test programs),
one MemAgent per memory port, cocotbext-axi AxiMaster objects on the I/O ports (or, with
cfg.iop_raw, IopRaw channel-level masters for bursts AxiMaster does not make: WRAP, FIXED,
sparse strobes, illegal bursts), with cfg.io_model the I/O bridge monitor feeding the model
(EhnIobMonitor), an ApbAgent, the scoreboard EhnScoreboard
(dv/env/ehn_scoreboard.py) fed by every monitor, a message log (EhnMsgLog) of every
coherent-port message, and the cycle watchdog.

Clocks: clk 2 ns (500 MHz) from time 0, first rising edge at 1 ns (after a falling edge
on both resets at 0.1 ns); apb_pclk 10 ns (100 MHz) started 3.141 ns later, so the two
clocks keep no fixed phase relation.
Errors found by any agent go to error(); check_phase fails the test if there is any.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotbext.axi import AxiBus, AxiMaster
from pyuvm import ConfigDB, uvm_env

from dv.agents.apb.apb_agent import ApbAgent
from dv.agents.ccp.ccp_agent import CcpAgent
from dv.agents.ccp.ccp_link_engine import CcpLinkEngine
from dv.agents.mem.mem_agent import MemAgent
from dv.agents.mem.mem_store import MemStore
from dv.agents.iop.iop_raw import IopRaw
from dv.env.ehn_iob_monitor import EhnIobMonitor
from dv.env.ehn_msg_log import EhnMsgLog
from dv.env.ehn_watchdog import EhnWatchdog


class EhnEnv(uvm_env):
    def build_phase(self):
        self.cfg = ConfigDB().get(self, "", "tb_cfg")
        cfg = self.cfg
        self.dut = cocotb.top
        self.err_list = []
        self.ccp = [CcpAgent(f"ccp{p}", self, port=p, rc=cfg.port_rc(p))
                    for p in range(cfg.n_ccp)]
        self.mem = [MemAgent(f"mem{m}", self, port=m) for m in range(cfg.n_mem)]
        self.apb = ApbAgent("apb", self)
        self.msg_log = EhnMsgLog("msg_log", self)
        self.scoreboard = None
        self.scoreboard_missing = None
        try:
            from dv.env.ehn_scoreboard import EhnScoreboard
        except ImportError as exc:
            self.scoreboard_missing = f"dv/env/ehn_scoreboard.py cannot be imported: {exc}"
        else:
            self.scoreboard = EhnScoreboard("scoreboard", self)

    def connect_phase(self):
        cfg = self.cfg
        dut = self.dut
        seed = cfg.seed
        rng = random.Random(seed)
        self.engine = CcpLinkEngine(dut.clk, dut.ccp_fire, cfg.n_ccp)
        cycle = lambda: self.engine.cycle  # noqa: E731
        self.watchdog = EhnWatchdog(cycle, cfg.core_period_ps, cfg.watchdog_cycles,
                                    self.describe_outstanding)
        self.store = MemStore(seed)
        for agent in self.ccp:
            agent.bind(dut.g_ccp[agent.port], self.engine, rng.getrandbits(32), cfg.proto,
                       self.error, self.watchdog.kick)
        for agent in self.mem:
            agent.bind(dut.g_mem[agent.port], dut.clk, cfg.core_period_ps, self.store,
                       rng.getrandbits(32), self.error, self.watchdog.kick, cycle)
        if cfg.iop_raw:
            self.iop = [IopRaw(dut.g_iop[i], dut.clk, i, self.error, self.watchdog.kick)
                        for i in range(cfg.n_iop)]
        else:
            self.iop = [AxiMaster(AxiBus.from_prefix(dut.g_iop[i], "iop"), dut.clk)
                        for i in range(cfg.n_iop)]
            for master in self.iop:
                master.write_if.log.setLevel("WARNING")
                master.read_if.log.setLevel("WARNING")
        self.apb.bind(dut, dut.apb_pclk, self.error, self.watchdog.kick)
        for agent in self.ccp:
            agent.monitor.ap.connect(self.msg_log.analysis_export)
        if self.scoreboard is not None:
            for agent in self.ccp:
                agent.monitor.ap.connect(self.scoreboard.ccp_export)
            for agent in self.mem:
                agent.ap.connect(self.scoreboard.mem_export)

    def end_of_elaboration_phase(self):
        if self.scoreboard is not None:
            cfg = self.cfg
            self.scoreboard.setup(cfg.n_ccp, cfg.proto, cfg.port_classes, cfg.seed,
                                  [a.cache for a in self.ccp], trk_depth=cfg.trk_depth,
                                  n_iop=cfg.n_iop if cfg.io_model else 0)
        self.iob_monitor = None
        if self.cfg.io_model:
            sink = self.scoreboard.write_io if self.scoreboard is not None else \
                (lambda iop, msg: None)
            self.iob_monitor = EhnIobMonitor(self.dut, self.cfg.n_iop,
                                             (self.cfg.trk_depth - 1).bit_length(), sink,
                                             lambda: self.engine.cycle, self.error)
            self.iob_monitor.bind()

    # -- errors ----------------------------------------------------------------------------
    def error(self, text):
        self.err_list.append(text)
        self.logger.error(text)

    def describe_outstanding(self):
        parts = []
        for a in self.ccp:
            if a.cache.busy:
                txns = ", ".join(f"{t.opcode}@{line:#x}(txnid {t.txnid})"
                                 for line, t in list(a.cache.busy.items())[:4])
                parts.append(f"port {a.port}: {len(a.cache.busy)} [{txns}]")
            counts = ", ".join(f"{k} {v}" for k, v in a.monitor.counts.items() if v)
            parts.append(f"port {a.port} transfers: {counts or 'none'}")
        snoops = [m for m in self.msg_log.msgs[-2000:] if m.link == "snp"]
        if snoops:
            parts.append("last snoop: " + self.msg_log.text(snoops[-1]))
        for m in self.mem:
            parts.append(f"mem{m.port}: reads {m.reads}, writes {m.writes}, R pending "
                         f"{len(m.r_pending)}, B pending {len(m.b_pending)}")
        return "; ".join(parts) or "nothing"

    def report_phase(self):
        """Cover points of the client agents: snoops by (kind, state, outstanding request),
        GRANT and DATA-after-Inv answers, messages per link."""
        for a in self.ccp:
            cov = a.cache.snoop_cover
            if cov:
                text = ", ".join(f"{k}/{s}/{o} {n}" for (k, s, o), n in sorted(cov.items()))
                self.logger.info(f"port {a.port} snoops (kind/state/outstanding): {text}")
            if a.cache.grant_cover:
                text = ", ".join(f"{k} {g} {n}" for (k, g), n in
                                 sorted(a.cache.grant_cover.items(), key=str))
                self.logger.info(f"port {a.port} answers: {text}")
            counts = ", ".join(f"{k} {v}" for k, v in a.monitor.counts.items())
            self.logger.info(f"port {a.port} transfers: {counts}")

    def check_phase(self):
        if self.scoreboard_missing:
            self.error(f"no scoreboard: {self.scoreboard_missing}")
        if self.err_list:
            summary = "\n  ".join(self.err_list[:20])
            raise AssertionError(f"{len(self.err_list)} test error(s):\n  {summary}")

    # -- clocks, reset ------------------------------------------------------------------------
    async def start(self):
        """Clocks, idle pins, engine, watchdog; reset held until reset_release()."""
        cfg = self.cfg
        dut = self.dut
        # A falling edge on both resets before the first clock edge: under random initial
        # state a reset input may start at 0, and then only an edge asserts the
        # asynchronous resets. Clocks start low: the first rising edge is at 1 ns.
        dut.clk.value = 0
        dut.rst_n.value = 1
        dut.apb_presetn.value = 1
        await Timer(100, "ps")
        dut.rst_n.value = 0
        dut.apb_presetn.value = 0
        cocotb.start_soon(Clock(dut.clk, cfg.core_period_ps, unit="ps").start(
            start_high=False))
        for a in self.ccp:
            a.reset()
        for m in self.mem:
            m.hold_reset()
        cocotb.start_soon(self._apb_clock())
        cocotb.start_soon(self.engine.run())
        cocotb.start_soon(self.watchdog.run())
        if self.iob_monitor is not None:
            cocotb.start_soon(self.iob_monitor.run(dut.clk))

    async def _apb_clock(self):
        self.dut.apb_pclk.value = 0
        await Timer(self.cfg.apb_offset_ps, "ps")
        await Clock(self.dut.apb_pclk, self.cfg.apb_period_ps, unit="ps").start(
            start_high=False)

    async def reset(self, hold_apb_cycles=8):
        """Assert both resets (asynchronously), hold, release at a core falling edge."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.apb_presetn.value = 0
        self.engine.enabled = False
        self.engine.clear()
        for a in self.ccp:
            a.reset()
        for m in self.mem:
            m.hold_reset()
        self.apb.reset()
        await Timer(hold_apb_cycles * self.cfg.apb_period_ps, "ps")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.apb_presetn.value = 1
        self.engine.enabled = True
        for a in self.ccp:
            a.driver.start_ready()
        for m in self.mem:
            m.release_reset()
        await ClockCycles(dut.clk, 4)
        self.watchdog.kick()

    def set_backpressure(self, on):
        for a in self.ccp:
            if on:
                a.driver.set_backpressure(gap_prob=0.3, gap_max=3, ready_prob=0.7,
                                          ready_run_max=4)
            else:
                a.driver.set_backpressure()
        for m in self.mem:
            m.set_backpressure(0.3 if on else 0.0)
