"""Fault campaign: one fault kind injected again and again under background traffic, in
MESI, MOESI and MESIF, on every port kind the kind applies to; one test file per kind.

Written from doc/units/safety.rst (sources, classes, first-error log, overflow, timeouts,
error injection), doc/registers.rst, doc/units/ingress.rst ("Parity and illegal messages")
and doc/coherent_port.rst ("Error response"); never from the RTL.

Per mode (20 injections in edge-pair, 4 in a larger configuration; the home is reset between
modes and brought up again in the next one; the
scoreboard's model restarts in that mode): a timeout kind programs its own timer short
(SHORT_TMO; the others keep their reset values, so that a slow background operation raises
no other timeout); a change restarts the time base, so timers started after the write hold
the new bound; in the second mode (MOESI) HN_FLT_FATAL also holds the kind's source, so
CLASS reads FATAL and fault_n must fall. Background traffic runs on every port
(loads, stores and replacements of BG_LINES lines of its own, checked against a data
shadow); the memory agents answer reads out of order by ID, so a slow read holds only its
own ID. Each injection uses fresh lines and is followed by these checks:

- detected: irq_fault rises inside the kind's bound (``bound()``, counted from the event
  that starts it: a message's handshake, a memory R beat, a snoop's handshake, an AR);
- logged: HN_FLT_STATUS has the source's bit; HN_FLT_LOG0-2 hold {VALID, CLASS, SRC, PORT,
  TRK, ADDR} as the source supplies them (a field marked "--" in the page's table reads
  zero); fault_n low exactly when the class is FATAL. Every fourth injection leaves the log
  uncleared, and the next one must find the log unchanged and HN_FLT_OVF.OVF set;
- contained: the faulted request has its one answer (RSPH_ERR or its normal answer, as the
  kind says), every port's background traffic completes BG_PROGRESS more operations within
  BG_WINDOW cycles, and no test or model error appeared meanwhile;
- hang: the faulted request or the background traffic did not finish within HANG cycles.

Then HN_FLT_STATUS and the log are cleared (irq_fault must fall). Printed per kind:
``METRIC fault_injections_<kind>``, ``fault_detected_frac_<kind>``,
``fault_contained_frac_<kind>``, ``fault_hangs_<kind>`` (the campaign's totals are the sums
over the kinds' tests). The test fails unless every injection is detected, logged, contained
and free of hangs.
"""

import random

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.ehn_bringup import EhnBringup
from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import (CLS, SEL, SOURCES, SRC, FaultPins, FaultRegs, tmo_step,
                                   tmo_window)
from dv.env.ehn_mem_pattern import line_pattern
from dv.env.ehn_regmodel import MAP
from dv.tests.top.ehn_base_test import EhnBaseTest

LINE = 64
RAW_TXNIDS = tuple(range(56, 64))
BG_REGION = 0x6_0000_0000
FAULT_REGION = 0x6_8000_0000
BG_LINES = 4
BG_PROGRESS = 2
BG_WINDOW = 4000
HANG = 20000
ANSWER_WAIT = 3000
MODES = (D.PROTO_MESI, D.PROTO_MOESI, D.PROTO_MESIF)
MODE_NAME = {D.PROTO_MESI: "MESI", D.PROTO_MOESI: "MOESI", D.PROTO_MESIF: "MESIF"}
SHORT_TMO = {"snp": 64, "req": 1000, "mem": 400}
RESET_TMO = {k: MAP.field(f"HN_TMO_{k.upper()}", "CYCLES").reset for k in ("snp", "req", "mem")}
SLOW_READ = {"mem": 900, "req": 1500}
# Detection bounds that the pages leave to the message path (cycles from the message's
# handshake to irq_fault): the unit's registered event (doc/units/ingress.rst: registered
# pulses), the collector's status in t+1 and irq_fault in t+2 (doc/units/safety.rst,
# Latency), and the ingress pipeline, which the ingress page does not count: 8.
MSG_BOUND = 8
# From the REQ handshake of the request whose lookup takes an SF injection or whose entry a
# TMO injection picks: admission, allocation and the lookup (doc/units/tracker.rst, T1-T2)
# plus the collector's t+2: 24.
LOOKUP_BOUND = 24
# Timer start events are the units' registered events, a cycle or so from the message the
# test sees (a snoop issued before its SNP handshake, an AR at its handshake): the test
# counts from the handshake, so the page's due window 8P + 2 .. 9P + 1 (tmo_window), plus
# t+4 to irq_fault, is widened by START_SLACK on each side.
START_SLACK = 4
REQ_FLIPS = ("req_opcode", "req_txnid", "req_addr", "req_aop", "req_asize", "req_crd",
             "req_par")


class Outcome:
    def __init__(self, what):
        self.what = what
        self.detected = False
        self.logged = False
        self.contained = False
        self.hang = False
        self.problems = []


class Background:
    """Per port: loads, stores and replacements of its own lines against a data shadow."""

    def __init__(self, test):
        self.t = test
        self.done = [0] * test.cfg.n_ccp
        self.paused = [False] * test.cfg.n_ccp
        self.busy = [False] * test.cfg.n_ccp
        self.gen = [0] * test.cfg.n_ccp    # a port's lines move on after its client reset
        self.tasks = []
        self.stop = False

    def lines(self, port):
        return [BG_REGION + ((self.gen[port] * 16 + port) * 64 + k) * LINE
                for k in range(BG_LINES)]

    def start(self):
        self.stop = False
        self.tasks = [cocotb.start_soon(self.run(p)) for p in range(self.t.cfg.n_ccp)]

    async def run(self, port):
        t = self.t
        cache = t.env.ccp[port].cache
        rng = random.Random(t.cfg.seed * 31 + port)
        while not self.stop:
            if self.paused[port]:
                await t.cycles(10)
                continue
            self.busy[port] = True
            line = rng.choice(self.lines(port))
            op = rng.random()
            if op < 0.45:
                data, poison = await cache.read(line)
                exp = bytes(t.value(line))
                t.check(data == exp and not poison, f"background load of {line:#x} on port "
                        f"{port}: {data.hex()} poison {poison}, expected {exp.hex()}")
            elif op < 0.8:
                off = rng.randrange(0, LINE, 8)
                val = bytes(rng.getrandbits(8) for _ in range(8))
                await cache.write(line + off, val)
                t.value(line)[off:off + 8] = val
            else:
                if cache.rc:
                    await cache.release()
                    await cache.acquire()
                else:
                    await cache.evict(line)
            self.done[port] += 1
            self.busy[port] = False
            await t.cycles(rng.randint(0, 6))

    async def pause(self, ports=None):
        ports = range(self.t.cfg.n_ccp) if ports is None else ports
        for p in ports:
            self.paused[p] = True
        for _ in range(HANG // 10):
            if not any(self.busy[p] for p in ports):
                break
            await self.t.cycles(10)
        for p in ports:
            await self.t.env.ccp[p].cache.wait_idle()

    def resume(self):
        self.paused = [False] * self.t.cfg.n_ccp

    async def finish(self):
        self.stop = True
        for _ in range(HANG // 10):
            if not any(self.busy):
                break
            await self.t.cycles(10)
        for a in self.t.env.ccp:
            await a.cache.wait_idle()

    async def progress(self, since):
        """Every port completed BG_PROGRESS operations past `since` within BG_WINDOW."""
        for _ in range(BG_WINDOW // 10):
            if all(d - s >= BG_PROGRESS for d, s in zip(self.done, since)):
                return True
            await self.t.cycles(10)
        return False


class RProbe:
    """Cycles of the memory ports' last R beats with an error response (MEM_RESP bound)."""

    def __init__(self, dut, n_mem, cycle):
        self.g = [dut.g_mem[m] for m in range(n_mem)]
        self.cycle = cycle
        self.err_beats = []          # (cycle, rid)

    async def run(self, clk):
        while True:
            await RisingEdge(clk)
            for g in self.g:
                if int(g.mem_rvalid.value) and int(g.mem_rready.value) and \
                        int(g.mem_rresp.value) and int(g.mem_rlast.value):
                    self.err_beats.append((self.cycle(), int(g.mem_rid.value)))


class FaultCampaignTest(EhnBaseTest):
    KIND = None            # name used in the METRIC lines
    SOURCE = None          # expected HN_FLT_LOG0.SRC (ehn_flt_src_e name)
    PER_MODE = 20          # injections per mode in edge-pair (the campaign's main share)
    PER_MODE_LARGE = 4     # in a configuration with more than 16 tracker entries
    TMO = RESET_TMO        # HN_TMO_SNP / REQ / MEM programmed in every mode (a kind
                           # shortens its own timer: other timers would fire on slow
                           # background operations)

    def configure(self, cfg):
        cfg.proto = MODES[0]
        cfg.watchdog_cycles = 40000

    # -- data shadow of the background lines ---------------------------------------------
    def value(self, line):
        v = self.shadow.get(line)
        if v is None:
            v = bytearray(self.env.store.line(line))
            self.shadow[line] = v
        return v

    def fresh_line(self):
        self.n_fresh += 1
        return FAULT_REGION + (self.mode_idx * 4096 + self.n_fresh) * LINE

    def take_txnid(self):
        self.raw_k += 1
        return RAW_TXNIDS[2 * (self.raw_k % (len(RAW_TXNIDS) // 2))]

    def now(self):
        return self.env.engine.cycle

    def per_mode(self):
        return self.PER_MODE if self.cfg.trk_depth <= 16 else self.PER_MODE_LARGE

    def mesi_ports(self):
        return [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]

    def ports(self):
        """Ports an injection of this kind is made on, in turn (override per kind)."""
        return list(range(self.cfg.n_ccp))

    # -- raw answers kept from the client caches -------------------------------------------
    def listener(self, port, forward):
        def take(msg):
            if msg.link == "snp" and self.drop_snoops.get(port, set()) and \
                    (msg.addr & ~(LINE - 1)) in self.drop_snoops[port]:
                self.dropped_snoops.append(msg)
                return                          # a silent snoop target: never answered
            if msg.link in ("hrsp", "hdat") and msg.txnid in RAW_TXNIDS and not (
                    msg.link == "hrsp" and msg.opcode in (D.RSPH_CREDIT, D.RSPH_RETRY)):
                self.raw_rsp.setdefault((port, msg.txnid), []).append(msg)
                return
            forward(msg)
        return take

    def install(self):
        for a in self.env.ccp:
            a.cache.free_ids = type(a.cache.free_ids)(
                t for t in a.cache.free_ids if t not in RAW_TXNIDS)
            a.monitor.listener = self.listener(a.port, a.cache.on_msg)
            a.cache.expect_err = lambda line: line in self.err_lines
        for m in self.env.mem:
            m.set_read_timing(latency=100, reorder=True)

    # -- run -------------------------------------------------------------------------------
    async def body(self):
        env = self.env
        self.regs = FaultRegs(env)
        self.pins = FaultPins(env.dut, self.now)
        self.pins.start()
        self.rprobe = RProbe(env.dut, self.cfg.n_mem, self.now)
        cocotb.start_soon(self.rprobe.run(env.dut.clk))
        self.shadow = {}
        self.err_lines = set()
        self.drop_snoops = {}
        self.dropped_snoops = []
        self.raw_rsp = {}
        self.raw_k = 0
        self.results = []
        self.prev_log = None
        self.bg = Background(self)
        for self.mode_idx, proto in enumerate(MODES):
            self.n_fresh = 0
            if self.mode_idx:
                await self.switch_mode(proto)
            self.install()
            await self.wait_sweep()
            await self.program()
            self.bg.start()
            ports = self.ports()
            for k in range(self.per_mode()):
                port = ports[k % len(ports)]
                res = await self.one(port, k)
                self.bg.resume()
                self.results.append(res)
                for p in res.problems:
                    self.env.error(f"{self.KIND} {MODE_NAME[proto]} #{k} port {port} "
                                   f"({res.what}): {p}")
                if res.hang:
                    break
            await self.bg.finish()
        self.report()

    async def switch_mode(self, proto):
        await self.bg.finish()
        sb = self.env.scoreboard
        if sb is not None:
            sb.on_reset(mem_line=self.env.store.line, proto=proto)
        self.shadow = {}
        self.err_lines = set()
        self.drop_snoops = {}
        self.raw_rsp = {}
        self.prev_log = None
        await self.env.reset()
        self.cfg.proto = proto
        for a in self.env.ccp:
            a.cache.proto = proto
        await EhnBringup(self.env).coherent(proto)

    async def program(self):
        r = self.regs
        r.reset()
        wait = await r.set_tmo(snp=self.TMO["snp"], req=self.TMO["req"], mem=self.TMO["mem"])
        await self.cycles(wait)
        fatal = MAP_FATAL_RESET
        if self.mode_idx == 1:
            fatal |= 1 << SRC[self.SOURCE]
        await r.set_fatal(fatal)
        await r.clear_all()
        self.prev_log = None

    # -- one injection -----------------------------------------------------------------------
    async def one(self, port, k):
        res = Outcome("")
        since = list(self.bg.done)
        errs0 = len(self.env.err_list)
        keep_log = k % 4 == 1
        expect_ovf = self.prev_log is not None
        t0 = self.now()
        exp = await self.inject(port, k, res)
        if res.hang:
            return res
        if exp is None:
            res.problems.append("the injection could not be made (see the lines above)")
            return res
        lo, hi = exp["bound"]
        start = exp["start"]
        rise = None
        for _ in range((hi + 200) // 10 + 1):
            rise = self.pins.first_rise(max(t0, start + lo - 2 * START_SLACK))
            if rise is not None:
                break
            await self.cycles(10)
        if rise is None:
            res.problems.append(f"irq_fault did not rise within {hi} cycles of cycle {start}")
        elif not start + lo <= rise <= start + hi:
            res.problems.append(f"irq_fault rose {rise - start} cycles after cycle {start}: "
                                f"outside the bound {lo} to {hi}")
        else:
            res.detected = True
        await self.cycles(4)
        res.logged = await self.check_log(exp, expect_ovf, res)
        done, answered = await self.wait_answer(exp, res)
        if not done:
            res.hang = True
            return res
        if "after" in exp:
            await exp["after"](res)
        self.bg.resume()
        ok_bg = await self.bg.progress(since)
        if not ok_bg:
            res.problems.append(f"background traffic did not complete {BG_PROGRESS} "
                                f"operations per port within {BG_WINDOW} cycles: "
                                f"{[d - s for d, s in zip(self.bg.done, since)]}")
        res.contained = ok_bg and answered and len(self.env.err_list) == errs0
        if keep_log and res.logged:
            await self.regs.clear_status()
            self.prev_log = await self.regs.read_log()
        else:
            await self.regs.clear_all()
            self.prev_log = None
            await self.cycles(6)
            if int(self.env.dut.irq_fault.value):
                res.problems.append("irq_fault still high after HN_FLT_STATUS was cleared")
                res.logged = False
        return res

    async def check_log(self, exp, expect_ovf, res):
        r = self.regs
        src = self.SOURCE
        ok = True
        status = await r.status()
        if not (status >> SRC[src]) & 1:
            res.problems.append(f"HN_FLT_STATUS {status:#x} without {src}")
            ok = False
        extra = status & ~(1 << SRC[src]) & ~exp.get("also", 0)
        if extra:
            res.problems.append(f"HN_FLT_STATUS {status:#x}: sources the injection does not "
                                f"raise")
            ok = False
        log = await r.read_log()
        if expect_ovf:
            if log != self.prev_log:
                res.problems.append(f"first-error log changed while it held a fault: "
                                    f"{self.prev_log.text()} then {log.text()}")
                ok = False
            if not await r.overflow():
                res.problems.append("HN_FLT_OVF.OVF not set by a fault while the log held one")
                ok = False
        else:
            want = {"valid": 1, "cls": r.expected_class(src), "src": SRC[src]}
            base, has_port, has_trk, has_addr = SOURCES[src]
            for fld, has in (("port", has_port), ("trk", has_trk), ("addr", has_addr)):
                val = exp.get(fld)
                if fld in exp.get("unchecked", ()):
                    continue
                want[fld] = (val if val is not None else None) if has else 0
            bad = {f: (getattr(log, f), v) for f, v in want.items()
                   if v is not None and getattr(log, f) != v}
            if bad:
                res.problems.append(f"HN_FLT_LOG0-2 {log.text()}: fields (read, expected) "
                                    f"{bad}")
                ok = False
        fatal = r.expected_class(src) == CLS["FATAL"]
        fn = int(self.env.dut.fault_n.value)
        if fatal == bool(fn):
            res.problems.append(f"fault_n {fn} with class "
                                f"{'FATAL' if fatal else SOURCES[src][0]}")
            ok = False
        return ok

    async def wait_answer(self, exp, res):
        """(finished, answered as the kind expects) of the faulted operation."""
        task = exp.get("task")
        if task is None:
            return True, True
        for _ in range(HANG // 10):
            if task.done():
                break
            await self.cycles(10)
        if not task.done():
            res.problems.append(f"the faulted request was not answered within {HANG} cycles")
            return False, False
        check = exp.get("answer")
        if check is not None:
            problem = check(task.result())
            if problem:
                res.problems.append(problem)
                return True, False
        return True, True

    # -- helpers the kinds use ---------------------------------------------------------------
    async def raw_answer(self, port, txnid, what, res, opcode=None):
        """One RSPH_ERR (or the given opcode) for a raw txnid within ANSWER_WAIT cycles."""
        opcode = D.RSPH_ERR if opcode is None else opcode
        for _ in range(ANSWER_WAIT // 10):
            if (port, txnid) in self.raw_rsp:
                break
            await self.cycles(10)
        await self.cycles(20)
        got = self.raw_rsp.pop((port, txnid), [])
        if not (len(got) == 1 and got[0].link == "hrsp" and got[0].opcode == opcode):
            res.problems.append(f"{what}: expected one hrsp opcode {opcode} for txnid {txnid}, "
                                f"got {[(m.link, m.opcode) for m in got]}")
            return False
        return True

    async def handshake(self, port, link, since, **fields):
        """Cycle of the first message on a link since a cycle (waits up to ANSWER_WAIT)."""
        for _ in range(ANSWER_WAIT // 5):
            m = self.env.msg_log.first(port=port, link=link, since=since, **fields)
            if m is not None:
                return m
            await self.cycles(5)
        return None

    def give_up(self, port, line, sel_none=False):
        """After-check: HN_ERRINJ.SEL reads NONE (the injection was applied once), then
        the port gives the line up (RC: acquire drops its clean V copy)."""
        async def after(res):
            if sel_none:
                sel = await self.regs.inject_sel()
                if sel != SEL["NONE"]:
                    res.problems.append(f"HN_ERRINJ.SEL reads {sel} after the injection")
            cache = self.env.ccp[port].cache
            if cache.rc:
                await cache.acquire()
            else:
                await cache.evict(line)
        return after

    def report(self):
        n = len(self.results)
        det = sum(r.detected and r.logged for r in self.results)
        cont = sum(r.contained for r in self.results)
        hangs = sum(r.hang for r in self.results)
        k = self.KIND
        want = self.per_mode() * len(MODES)
        self.metric(f"fault_injections_{k}", n, "injections", ">=", want)
        frac = (lambda x: round(x / n, 3) if n else 0.0)  # noqa: E731
        self.metric(f"fault_detected_frac_{k}", frac(det), "fraction", "==", 1.0)
        self.metric(f"fault_contained_frac_{k}", frac(cont), "fraction", "==", 1.0)
        self.metric(f"fault_hangs_{k}", hangs, "injections", "==", 0)
        self.check(n >= want, f"{n} injections made, {want} planned")

    # -- the kind ----------------------------------------------------------------------------
    async def inject(self, port, k, res):
        """Make one injection; return its expectation: {'start': cycle, 'bound': (lo, hi),
        'port', 'trk', 'addr' (None: not checked), 'also': other status bits allowed,
        'task': the faulted operation, 'answer': check of its result, 'after': coroutine}
        or None when it could not be made."""
        raise NotImplementedError


MAP_FATAL_RESET = MAP.field("HN_FLT_FATAL", "SRC").reset

def tmo_bound(tmo):
    """Cycles from the handshake the test sees to irq_fault: the due window, t+4 to
    irq_fault, START_SLACK either way for the unit's registered start event."""
    lo, hi = tmo_window(tmo)
    return lo + 4 - START_SLACK, hi + 4 + START_SLACK


__all__ = ["FaultCampaignTest", "LINE", "MSG_BOUND", "LOOKUP_BOUND", "REQ_FLIPS",
           "SHORT_TMO", "SLOW_READ", "ANSWER_WAIT", "MODES", "RAW_TXNIDS", "tmo_bound",
           "tmo_step", "line_pattern"]
