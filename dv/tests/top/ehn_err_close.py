"""Shared parts of the tests of requests closed by RSPH_ERR (doc/coherent_port.rst, Error
response: RSPH_ERR closes the request, the client frees the txnid and the line, and a Get so
answered leaves the line as the client held it; doc/units/tracker.rst, Answers with the error
response and Error completion; doc/units/safety.rst, Timeouts and Port isolation;
doc/integration.rst, Interrupt and fault handling).

ErrCloseTest is the base of those tests. Every wait for an answer is bounded (answer()): a
request that is not answered within its bound is a failed check naming the request, and the
test then stops its body and does not drain (the drain would wait for that request until the
cycle watchdog; the check already failed the test), which the log says. Helpers:

- silence(port, line) / voice(port): the port's snoops of the line never reach its client,
  which so never answers them (the monitor still publishes them to the scoreboard);
- single(cache, opcode, line, store): one request of the client (its write() would ask again
  after an RSPH_ERR): returns its client transaction (failed: answered RSPH_ERR);
- leave_isolation(port): the integration guide's release steps (HN_ISO bit, the client reset,
  HN_ISO_SWEEP.BUSY 0 and HN_STATUS.IDLE 1, HN_ISO_CLR) through IsoRelease;
- poison_store(line): from now on the memory agents answer reads of the line SLVERR, as the
  integration guide says a memory that stores poison answers a line written poisoned (there
  is no RUSER), so a read served from memory arrives poisoned;
- read_served(cache, line, ...): the client's read of the line must be answered DATA (not
  RSPH_ERR) within its bound, with the expected data and poison.
"""

import os

import cocotb

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC, FaultRegs
from dv.env.ehn_tb_cfg import read_config
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_iso_release import IsoRelease

LINE = 64
POLL = 10               # cycles between polls of a task or a log
ANSWER_CYCLES = 3000    # bound on an answer with no timeout in its way (idle home)


def mesi_ports_of(name):
    """The MESI-class ports of a configuration by name (from its parameter file)."""
    p = read_config(name)
    mask = p.get("CCP_RC_MASK", 0)
    return [k for k in range(p["N_CCP"]) if not (mask >> k) & 1]


def skip_fewer_mesi(test_name, need, why):
    """True (and the reason printed) when the configuration of this run (EHN_CONFIG) has
    fewer than `need` MESI-class ports; `why` says what the case needs them for."""
    cfg = os.environ.get("EHN_CONFIG", "")
    if cfg and len(mesi_ports_of(cfg)) < need:
        print(f"SKIP {test_name} in {cfg}: {len(mesi_ports_of(cfg))} MESI-class port(s), "
              f"{need} needed: {why}", flush=True)
        return True
    return False


class ErrCloseTest(EhnBaseTest):
    PROTO = D.PROTO_MESI
    WATCHDOG = 12000

    def configure(self, cfg):
        cfg.proto = self.PROTO
        cfg.watchdog_cycles = self.WATCHDOG

    def now(self):
        return self.env.engine.cycle

    def mesi_ports(self):
        return [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]

    def need_mesi(self, n):
        """The MESI-class ports, or None (a failed check) where there are fewer than n."""
        mesi = self.mesi_ports()
        need = {2: "two", 3: "three"}.get(n, str(n))
        if not self.check(len(mesi) >= n, f"{len(mesi)} MESI-class ports: the case needs "
                                          f"{need}"):
            return None
        return mesi

    def rc_ports(self):
        return [p for p in range(self.cfg.n_ccp) if self.cfg.port_rc(p)]

    async def run_phase(self):
        self.hung = []
        self.regs = FaultRegs(self.env)
        self.err_ok = set()
        self._silent = {}
        await super().run_phase()

    async def drain(self, check_idle=True):
        if self.hung:
            self.logger.error("drain and idle check not run: requests never answered: "
                              + "; ".join(self.hung))
            return
        await super().drain(check_idle)

    # -- bounded waits ----------------------------------------------------------------
    async def answer(self, task, cycles, what):
        """Wait for a started task at most `cycles` cycles; False (and a failed check, and
        the test's body should stop) when it is not done by then."""
        for _ in range(max(1, cycles // POLL)):
            if task.done():
                return True
            await self.cycles(POLL)
        if task.done():
            return True
        self.hung.append(what)
        self.check(False, f"{what}: not answered in {cycles} cycles")
        return False

    async def until(self, cond, cycles):
        for _ in range(max(1, cycles // POLL)):
            if cond():
                return True
            await self.cycles(POLL)
        return cond()

    # -- clients ----------------------------------------------------------------------
    def expect_err_on(self, line):
        """Requests of the line may be answered RSPH_ERR (the tests count them)."""
        self.err_ok.add(line)
        for a in self.env.ccp:
            a.cache.expect_err = lambda ln: ln in self.err_ok

    def errs(self, cache, line, since=0):
        return [x for x in cache.err_answers if x[1] == line and x[2] >= since]

    def silence(self, port, line):
        agent = self.env.ccp[port]
        lines = self._silent.setdefault(port, set())
        lines.add(line)
        fwd = agent.cache.on_msg
        agent.monitor.listener = lambda m: None if (
            m.link == "snp" and (m.addr & ~(LINE - 1)) in lines) else fwd(m)

    def voice(self, port):
        self._silent.pop(port, None)
        self.env.ccp[port].monitor.listener = self.env.ccp[port].cache.on_msg

    def single(self, cache, opcode, line, store=None):
        """Start one request of the client: a task returning its CcpClientTxn."""
        async def one():
            await cache._wait_line(line)
            return await cache._request(opcode, line, store=store)
        return cocotb.start_soon(one())

    async def snoop_to(self, port, line, since, cycles=ANSWER_CYCLES, opcode=None):
        """The first snoop of the line to the port at or after `since` (None if none)."""
        found = []

        def seen():
            m = self.env.msg_log.first(port=port, link="snp", since=since, addr=line)
            if m is not None and (opcode is None or m.opcode == opcode):
                found.append(m)
                return True
            return False
        await self.until(seen, cycles)
        return found[0] if found else None

    # -- faults and isolation ------------------------------------------------------------
    async def snp_tmo_logged(self, port, line, what):
        """HN_FLT_STATUS holds SNP_TMO and the first-fault log names the port and line."""
        status = await self.regs.status()
        log = await self.regs.read_log()
        ok = (status >> SRC["SNP_TMO"]) & 1 and log.valid and log.src == SRC["SNP_TMO"] \
            and log.port == port and log.addr == line
        self.check(ok, f"{what}: HN_FLT_STATUS {status:#x}, log {log.text()}: expected "
                       f"SNP_TMO logged with port {port}, addr {line:#x}")
        return log

    async def written_poisoned(self, line, since_writes, cycles=ANSWER_CYCLES):
        """A poisoned write of the line reaches memory (after the given write_log lengths)."""
        def seen():
            return any(a == line and p for m, n in zip(self.env.mem, since_writes)
                       for a, p in m.write_log[n:])
        return await self.until(seen, cycles)

    def write_marks(self):
        return [len(m.write_log) for m in self.env.mem]

    def poison_store(self, line):
        for m in self.env.mem:
            m.inject_error(line, line + LINE, D.AXI_RESP_SLVERR, kinds=("read",))

    async def leave_isolation(self, port, lost_lines=()):
        """Isolate the port (HN_ISO), reset its client and release it (IsoRelease: sweep
        done, HN_STATUS.IDLE 1, HN_ISO_CLR); its snoops reach its client again."""
        await self.regs.set_iso(1 << port)
        await self.cycles(20)
        self.voice(port)
        problems = await IsoRelease(self, self.regs).run([port], lost_lines)
        for text in problems:
            self.check(False, f"port {port} leaving isolation: {text}")
        return not problems

    # -- reads ------------------------------------------------------------------------
    async def read_served(self, cache, line, what, data=None, poison=None,
                          cycles=ANSWER_CYCLES):
        """The client's read of the line is answered DATA within `cycles`: no RSPH_ERR, the
        data (when given) and poison (when given) as expected. False when it is not."""
        if cache.rc:
            await cache.acquire()
        elif not self.check(cache.line_state(line) == "I",
                            f"{what}: port {cache.port} holds {line:#x} in "
                            f"{cache.line_state(line)}, so its read would not reach the home "
                            f"(construction)"):
            return False
        n_err = len(self.errs(cache, line))
        task = cocotb.start_soon(cache.read(line))
        if not await self.answer(task, cycles, f"{what} (port {cache.port} read of "
                                                f"{line:#x})"):
            return False
        got, got_poison = task.result()
        new = self.errs(cache, line)[n_err:]
        ok = self.check(not new, f"{what}: port {cache.port}'s read of {line:#x} answered "
                                 f"RSPH_ERR (cycle {new[0][2] if new else 0}), expected DATA")
        if ok and data is not None:
            ok = self.check(got == data, f"{what}: port {cache.port} read {line:#x} as "
                                         f"{got.hex()}, expected {data.hex()}")
        if ok and poison is not None:
            ok = self.check(got_poison == poison, f"{what}: port {cache.port}'s read of "
                                                  f"{line:#x} poisoned {got_poison}, "
                                                  f"expected {poison}")
        return ok

    async def give_up(self, line, ports=None):
        """The ports (all by default) give the line up (RC: acquire drops a clean copy)."""
        for p in (range(self.cfg.n_ccp) if ports is None else ports):
            c = self.env.ccp[p].cache
            if c.rc:
                await c.release()
                await c.acquire()
            else:
                await c.evict(line)
