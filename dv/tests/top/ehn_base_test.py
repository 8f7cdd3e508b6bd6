"""Base of the top-level tests: configuration, environment, reset, bring-up, drain.

A test file holds one test: a subclass that sets SEED (the fixed seed, which dv/run.py reads
from the file and passes to the simulation) and overrides body(); optional hooks configure()
(options before the environment is built: set cfg.proto there to run in MOESI or MESIF) and
bringup() (default: EhnBringup.coherent(cfg.proto), MESI unless configure() changed it).

Every test ends (run_phase, after drain) with the fault check (check_end_faults): HN_FLT_STATUS
read over APB must hold exactly the sources the test declares it leaves set (END_FAULTS, a
class attribute of ehn_flt_src_e names, or an override of end_faults(); none by default),
irq_fault must be high exactly when one is declared, and fault_n low exactly when a declared
source is set in HN_FLT_FATAL (read too). A test that injects and clears what it injected
declares nothing. The idle check before it (check_home_idle) reads HN_STATUS and
HN_CRD_STATUS.
"""

import os

import cocotb
from cocotb.triggers import ClockCycles
from pyuvm import ConfigDB, uvm_test

from dv.env.ehn_bringup import EhnBringup
from dv.env.ehn_env import EhnEnv
from dv.env.ehn_regmodel import MAP, reg_has
from dv.env.ehn_tb_cfg import EhnTbCfg
from dv.known_issues import metric_line

IDLE_READS = 10     # HN_STATUS reads at the end of a test before a busy home fails it
IDLE_GAP = 100      # cycles between them
MEM_POLLS = 100     # polls of the memory agents at the end of a test for bursts in flight
MEM_POLL_GAP = 10   # cycles between them
SWEEP_SLACK = 16    # cycles past SF_SETS allowed for the clearing sweep to end
# HN_STATUS fields that read 1 when their unit holds nothing (doc/registers.rst, HN_STATUS)
# and the field that reads 1 while the isolation sweep runs
STATUS_IDLE = ("IDLE", "TRK_IDLE", "ING_IDLE", "SNP_IDLE", "DTX_IDLE", "MEM_IDLE", "IOB_IDLE",
               "ATOM_IDLE")
STATUS_BUSY = ("SWEEP_BUSY",)
FLT_SRC = MAP.enum("ehn_flt_src_e")
FLT_SRC_NAME = {v: k for k, v in FLT_SRC.items()}


def mem_idle(agent):
    """A memory agent has no read data and no write response left to send."""
    return not agent.r_pending and not agent.b_pending


def src_names(mask):
    return "+".join(FLT_SRC_NAME.get(b, str(b)) for b in range(mask.bit_length())
                    if (mask >> b) & 1) or "none"


class EhnBaseTest(uvm_test):
    SEED = None
    END_FAULTS = ()     # ehn_flt_src_e names the test leaves set in HN_FLT_STATUS at its end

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
        await self.check_end_faults()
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

        HN_STATUS is read over APB until every unit's idle field (STATUS_IDLE) reads 1 and
        SWEEP_BUSY 0, and HN_CRD_STATUS until no port holds outstanding credits or retried
        requests (PORTS 0), each at most IDLE_READS times IDLE_GAP cycles apart (an entry
        may still free after its last message, e.g. a write-back entry at its memory
        write's B; a credit comes back after the entry it waited for frees). Then, at the
        ports, no message waits on the links the home drives (SNP, RSP and DAT of every
        coherent port, AR and AW of every memory port) and no memory burst is outstanding
        at the memory agents. A field the register description lacks fails the test.
        """
        env = self.env
        busy = await self.poll_status("HN_STATUS", self.status_busy_fields)
        self.check(not busy, f"home not idle at the end: HN_STATUS {busy} in {IDLE_READS} "
                             f"reads {IDLE_GAP} cycles apart after every request completed")
        busy = await self.poll_status("HN_CRD_STATUS", self.crd_busy_ports)
        self.check(not busy, f"home not idle at the end: HN_CRD_STATUS {busy} in "
                             f"{IDLE_READS} reads {IDLE_GAP} cycles apart after every request "
                             f"completed (credits or retried requests left)")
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

    async def poll_status(self, reg, busy_of):
        """Read a status register until busy_of(value) is empty (IDLE_READS reads at most);
        returns the last description of what was busy, or "" once nothing is."""
        if not reg_has(reg):
            return f"not in the register description (no {reg})"
        missing = [n for n in STATUS_IDLE + STATUS_BUSY if not reg_has("HN_STATUS", n)] \
            if reg == "HN_STATUS" else [n for n in ("PORTS",) if not reg_has(reg, n)]
        if missing:
            return f"fields {', '.join(missing)} not in the register description"
        what = ""
        for _ in range(IDLE_READS):
            val = await self.env.apb.read(MAP.addr(reg))
            what = "answered PSLVERR" if val is None else busy_of(val)
            if not what:
                return ""
            await ClockCycles(self.env.dut.clk, IDLE_GAP)
        return what

    @staticmethod
    def status_busy_fields(val):
        bad = []
        for name in STATUS_IDLE + STATUS_BUSY:
            want = 0 if name in STATUS_BUSY else 1
            if MAP.field("HN_STATUS", name).get(val) != want:
                bad.append(f"{name}={1 - want}")
        return ", ".join(bad) + (f" (read {val:#x})" if bad else "")

    def crd_busy_ports(self, val):
        ports = MAP.field("HN_CRD_STATUS", "PORTS").get(val)
        return f"PORTS {ports:#x}" if ports else ""

    def end_faults(self):
        """Fault sources (ehn_flt_src_e names) the test leaves set in HN_FLT_STATUS."""
        return set(self.END_FAULTS)

    async def check_end_faults(self):
        """HN_FLT_STATUS holds exactly end_faults(); irq_fault high exactly when it holds one;
        fault_n low exactly when one of them is set in HN_FLT_FATAL (doc/registers.rst,
        Fault sources and classes; the outputs are registered from the status, so they are
        sampled a few cycles after the status read)."""
        env = self.env
        want = 0
        for name in self.end_faults():
            want |= 1 << FLT_SRC[name]
        apb = env.apb
        st = await apb.read(MAP.addr("HN_FLT_STATUS"))
        fatal = await apb.read(MAP.addr("HN_FLT_FATAL"))
        if st is None or fatal is None:
            self.check(False, "fault check at the end: HN_FLT_STATUS or HN_FLT_FATAL read "
                              "answered PSLVERR")
            return
        st = MAP.field("HN_FLT_STATUS", "SRC").get(st)
        fatal = MAP.field("HN_FLT_FATAL", "SRC").get(fatal)
        await ClockCycles(env.dut.clk, 4)
        irq = int(env.dut.irq_fault.value)
        fault_n = int(env.dut.fault_n.value)
        self.check(st == want, f"fault check at the end: HN_FLT_STATUS {st:#x} "
                               f"({src_names(st)}), expected {want:#x} ({src_names(want)})")
        self.check(irq == int(want != 0), f"fault check at the end: irq_fault {irq} with "
                                          f"expected sources {src_names(want)}")
        self.check(fault_n == int(not want & fatal),
                   f"fault check at the end: fault_n {fault_n} with expected sources "
                   f"{src_names(want)} and HN_FLT_FATAL {fatal:#x}")
        self.logger.info(f"fault check at the end: HN_FLT_STATUS {st:#x} ({src_names(st)}), "
                         f"irq_fault {irq}, fault_n {fault_n}; expected {src_names(want)}")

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
