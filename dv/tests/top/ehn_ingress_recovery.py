"""Base of the ingress recovery tests: link errors, pairing bounds, credit reclaim.

Expected behaviour from doc/units/ingress.rst ("Parity and illegal messages", "Recovery")
and doc/coherent_port.rst ("Retry and credit", "Error response", "Write data"); register
names, fields and encodings from the register description (dv/env/ehn_regmodel.py), with
the values agreed for the ingress recovery where the description does not have them yet:
fault source CCP_TMO = 10, HN_CRD_STATUS at 0x01C (PORTS[15:0], bit n: port n holds
credits, retried requests or entries to give back), HN_STATUS.ING_IDLE bit 2.

The ingress's own outputs are read through the hierarchy (u_dut.u_ingress) as the page
names them: ing_flt_tmo_o (CCP_TMO pulse, bit n = port n), ing_crd_busy_o (the level that
HN_CRD_STATUS bit n shows) and ing_idle_o (the ingress part of HN_STATUS.IDLE). The
register-level views are checked too: HN_FLT_STATUS for every source a case raises,
HN_CRD_STATUS and HN_STATUS.ING_IDLE at the end. Where the register description lacks
HN_TMO_ING the bounds are those of its reset value (P = 1024, the page's); where it lacks
the CCP_TMO source, HN_CRD_STATUS or HN_STATUS.ING_IDLE, that register check cannot run
and fails the test (one error each, at the end).

What the base gives a test:

- ``setup()`` (``setup_raw()`` without the registers, for a test that needs only the raw
  messages and the probe): raw txnids 56 to 63 taken out of every client cache (their answers go to the
  test, ``raw_rsp``), lines of a region per port for the raw messages (``inj_line``; they
  must still hold their initial pattern at the end), the fault probe below, and
  HN_TMO_ING.PERIOD programmed to ``PERIOD`` (a class attribute, 64 unless a test sets
  another) so that a bound is 2P to 3P cycles (the page: a waiter is retired after between
  2P and 3P counted cycles, plus the wait for room in the port's ingress response queue);
  ``period`` is the P in force.
- ``start_fault_probe()`` (also alone, for a test that programs nothing else): every pulse
  of the per-port fault outputs (u_dut.u_ingress: flt_req_parity_o, flt_req_illegal_o,
  flt_dat_parity_o, flt_dat_illegal_o, ing_flt_tmo_o; u_dut.u_ccp_rsp_in:
  flt_crsp_parity_o, flt_crsp_illegal_o; bit n = port n) in ``faults`` as (cycle, name,
  value). A build without one of them fails the test.
- ``expect_fault(lo, hi, name, port)``: the output pulsed with exactly the port's bit in
  cycles lo..hi; every pulse no case expects fails the test at the end.
- ``raw_answer(port, txnid, what, lo, hi)``: exactly one RSPH_ERR for a raw txnid, its
  cycle within lo..hi when given.
- ``normal_traffic(port)``: a load, a store and a write-back on each of two lines of the
  port, against the data shadow (and on an RC port the acquire).
- ``crd_clear(port, bound)``: ing_crd_busy_o bit n low within ``bound`` cycles.
- ``check_status(sources)``: HN_FLT_STATUS has every source named; then cleared with the log.
- ``finish()`` (``finish_data()`` then ``finish_status()``): every line given up, memory against the shadow, the raw lines unchanged,
  no stray fault pulse, no stray raw answer, ing_crd_busy_o 0 and ing_idle_o 1, and the
  register views HN_CRD_STATUS 0 and HN_STATUS.ING_IDLE 1.
"""

import random

import cocotb
from cocotb.triggers import RisingEdge

from dv.agents.mem.mem_agent import wait_quiet
from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC, FaultRegs
from dv.env.ehn_mem_pattern import line_pattern
from dv.env.ehn_regmodel import MAP
from dv.tests.top.ehn_base_test import EhnBaseTest

RAW_TXNIDS = tuple(range(56, 64))
INJ_REGION = 0x5_2000_0000
NORMAL_REGION = 0x5_a000_0000
LINE = 64
PERIOD = 64                 # HN_TMO_ING.PERIOD for the tests: bounds of 128 to 192 cycles
BOUND_SLACK = 24            # cycles past 3P: the answer's queue and link, registered stages
MSG_WINDOW = 8              # cycles from a transfer to its fault event
ANSWER_WAIT = 1000
# agreed for the ingress recovery (the page and the register description say the same)
CCP_TMO = 10
TMO_ING_RESET = 1024        # HN_TMO_ING.PERIOD's reset value (the page)
FAULTS = {"u_ingress": ("flt_req_parity_o", "flt_req_illegal_o", "flt_dat_parity_o",
                        "flt_dat_illegal_o", "ing_flt_tmo_o"),
          "u_ccp_rsp_in": ("flt_crsp_parity_o", "flt_crsp_illegal_o")}


class EhnIngressRecoveryTest(EhnBaseTest):
    PERIOD = PERIOD             # HN_TMO_ING.PERIOD a test programs
    INJ_REGION = INJ_REGION     # lines of the raw messages
    NORMAL_REGION = NORMAL_REGION   # lines of the normal traffic

    def configure(self, cfg):
        cfg.backpressure = False

    # -- set-up ---------------------------------------------------------------------------
    def setup_raw(self, outputs=FAULTS):
        """Raw txnids, their answers, the lines, the shadow and the fault probe of
        ``outputs`` ({instance: names}); False when a fault output is missing."""
        self.rng = random.Random(self.cfg.seed)
        self.shadow = {}
        self.inj_lines = []
        self.raw_rsp = {}                       # (port, txnid) -> [(link, opcode, cycle)]
        self.next_inj = {p: 0 for p in range(self.cfg.n_ccp)}
        for a in self.env.ccp:
            self.reserve_raw_ids(a.cache)
            a.monitor.listener = self._listener(a.port, a.cache.on_msg)
        return self.start_fault_probe(outputs)

    async def setup(self):
        self.regs = FaultRegs(self.env)
        self.unwired = set()                    # register views the description lacks
        if not self.setup_raw():
            return False
        self.ing = self.env.dut.u_dut.u_ingress
        for nm in ("ing_crd_busy_o", "ing_idle_o"):
            if not self.check(getattr(self.ing, nm, None) is not None,
                              f"ingress output u_dut.u_ingress.{nm} not found"):
                return False
        rdl_tmo = SRC.get("CCP_TMO")
        self.check(rdl_tmo in (None, CCP_TMO), f"the register description's CCP_TMO is "
                                               f"{rdl_tmo}, the agreed source number {CCP_TMO}")
        self.period = TMO_ING_RESET
        self.bound_to_model()
        if "HN_TMO_ING" not in MAP.regs:
            self.logger.info(f"HN_TMO_ING is not in the register description: bounds of its "
                             f"reset value, P = {TMO_ING_RESET}")
            return True
        fld = MAP.field("HN_TMO_ING", "PERIOD")
        await self.regs.write("HN_TMO_ING", fld.put(0, self.PERIOD))
        got = fld.get(await self.regs.read("HN_TMO_ING"))
        self.period = self.PERIOD
        self.bound_to_model()
        return self.check(got == self.PERIOD, f"HN_TMO_ING.PERIOD reads {got}, written "
                                              f"{self.PERIOD}")

    def bound_to_model(self):
        """The reference model accepts retirements by the pairing bound from 2P on."""
        self.env.scoreboard.model.ingress.bound_min = 2 * self.period

    def reserve_raw_ids(self, cache):
        """Keep the raw txnids out of a client cache (again after its client_reset)."""
        cache.free_ids = type(cache.free_ids)(t for t in cache.free_ids if t not in RAW_TXNIDS)

    def start_fault_probe(self, outputs=FAULTS):
        """Record every pulse of the per-port fault outputs in ``faults``."""
        self.faults = []
        self.expected = []
        handles = []
        for inst, names in outputs.items():
            for nm in names:
                h = getattr(getattr(self.env.dut.u_dut, inst, None), nm, None)
                if not self.check(h is not None, f"fault output u_dut.{inst}.{nm} not found: "
                                                 f"the per-port fault events cannot be checked"):
                    return False
                handles.append((nm, h))
        cocotb.start_soon(self._fault_probe(handles))
        return True

    def _listener(self, port, forward):
        def take(msg):
            if msg.link in ("hrsp", "hdat") and msg.txnid in RAW_TXNIDS and not (
                    msg.link == "hrsp" and msg.opcode in (D.RSPH_CREDIT, D.RSPH_RETRY)):
                self.raw_rsp.setdefault((port, msg.txnid), []).append(
                    (msg.link, msg.opcode, msg.cycle))
                return
            forward(msg)
        return take

    async def _fault_probe(self, handles):
        edge = RisingEdge(self.env.dut.clk)
        while True:
            await edge
            for nm, h in handles:
                v = int(h.value)
                if v:
                    self.faults.append((self.now(), nm, v))

    # -- small helpers -------------------------------------------------------------------
    def now(self):
        return self.env.engine.cycle

    def bound(self):
        """(lo, hi) cycles from a wait's start to its retirement's answer on the link."""
        return 2 * self.period, 3 * self.period + BOUND_SLACK

    def inj_line(self, port):
        k = self.next_inj[port]
        self.next_inj[port] = k + 1
        line = self.INJ_REGION + (port * 256 + k) * LINE
        self.inj_lines.append(line)
        return line

    def take_txnid(self, port):
        """A raw txnid; even, so that its bit-0 flip is a raw txnid too."""
        k = self.next_inj[port]
        return RAW_TXNIDS[2 * (k % (len(RAW_TXNIDS) // 2))]

    def normal_lines(self, port):
        return [self.NORMAL_REGION + (port * 16 + k) * LINE for k in range(2)]

    def value(self, line):
        v = self.shadow.get(line)
        if v is None:
            v = bytearray(line_pattern(self.cfg.seed, line))
            self.shadow[line] = v
        return v

    async def load(self, port, line):
        data, poison = await self.env.ccp[port].cache.read(line)
        exp = bytes(self.value(line))
        self.check(data == exp, f"port {port} load of {line:#x}: {data.hex()} expected "
                                f"{exp.hex()}")
        return poison

    async def store(self, port, line):
        off = self.rng.randrange(0, LINE, 8)
        data = bytes(self.rng.getrandbits(8) for _ in range(8))
        await self.env.ccp[port].cache.write(line + off, data)
        self.value(line)[off:off + 8] = data

    def written_poisoned(self, line):
        """A memory write of the line carried poison (AWUSER)."""
        return any(a == line and p for m in self.env.mem for a, p in m.write_log)

    async def give_up(self, port, line):
        cache = self.env.ccp[port].cache
        if cache.rc:
            await cache.release()
            await cache.acquire()
        else:
            await cache.evict(line)

    async def normal_traffic(self, port, what):
        """Loads, stores and write-backs on the port's own lines; something must complete."""
        cache = self.env.ccp[port].cache
        c0 = cache.completed
        for line in self.normal_lines(port):
            await self.load(port, line)
            await self.store(port, line)
            await self.give_up(port, line)
        self.check(cache.completed > c0, f"port {port} after {what}: no request completed")

    async def both_ports_traffic(self, port, what):
        """Normal traffic on the port of the case and on every other port, at once."""
        tasks = [cocotb.start_soon(self.normal_traffic(p, f"{what} on port {port}"))
                 for p in range(self.cfg.n_ccp)]
        for t in tasks:
            await t

    async def expect_fault(self, lo, hi, name, port, what):
        """name pulsed with exactly the port's bit in cycles lo..hi (waits until hi)."""
        if self.now() < hi:
            await self.cycles(hi - self.now())
        self.expected.append((lo, hi, name, port))
        hits = [(c, v) for c, nm, v in self.faults if nm == name and lo <= c <= hi]
        self.check(any(v == 1 << port for _, v in hits),
                   f"port {port} {what}: {name} did not pulse with bit {port} only in cycles "
                   f"{lo} to {hi} (seen {[(c, hex(v)) for c, v in hits]})")
        return [c for c, v in hits if v == 1 << port]

    async def raw_answer(self, port, txnid, what, lo=None, hi=None, settle=200):
        """Exactly one RSPH_ERR for a raw txnid (its cycle in lo..hi when given); settle:
        cycles after it in which a second answer would be seen."""
        until = max(self.now(), hi or 0) + ANSWER_WAIT
        while self.now() < until and (port, txnid) not in self.raw_rsp:
            await self.cycles(10)
        await self.cycles(settle)
        got = self.raw_rsp.pop((port, txnid), [])
        ok = len(got) == 1 and got[0][:2] == ("hrsp", D.RSPH_ERR)
        self.check(ok, f"port {port} {what}: expected one RSPH_ERR for txnid {txnid}, got "
                       f"{got}")
        if ok and lo is not None:
            c = got[0][2]
            self.check(lo <= c <= hi, f"port {port} {what}: RSPH_ERR for txnid {txnid} at "
                                      f"cycle {c}, the page's bound puts it in {lo} to {hi}")
        return got[0][2] if ok else None

    async def handshake(self, port, link, since, **fields):
        """The first message on a link of the port at or after `since` matching fields."""
        for _ in range(ANSWER_WAIT // 5):
            for m in self.env.msg_log.find(port=port, link=link, since=since):
                if all(getattr(m, k) == v for k, v in fields.items()):
                    return m
            await self.cycles(5)
        return None

    # -- registers and the ingress's status outputs ------------------------------------
    def crd_busy(self):
        return int(self.ing.ing_crd_busy_o.value)

    async def crd_clear(self, port, bound, what):
        """ing_crd_busy_o bit n (HN_CRD_STATUS bit n) low within bound cycles; its cycle."""
        t0 = self.now()
        while self.now() - t0 <= bound:
            if not (self.crd_busy() >> port) & 1:
                return self.now()
            await self.cycles(1)
        self.check(False, f"port {port} {what}: ing_crd_busy_o (HN_CRD_STATUS) reads "
                          f"{self.crd_busy():#x} {bound} cycles on, expected bit {port} clear")
        return None

    async def crd_status(self):
        """HN_CRD_STATUS.PORTS over APB, or None when the register cannot be read."""
        if "HN_CRD_STATUS" not in MAP.regs:
            self.unwired.add("HN_CRD_STATUS")
            return None
        val = await self.env.apb.read(MAP.addr("HN_CRD_STATUS"))
        return None if val is None else MAP.field("HN_CRD_STATUS", "PORTS").get(val)

    async def check_status(self, sources, what):
        """HN_FLT_STATUS has every source named set; then cleared, with the log."""
        st = await self.regs.status()
        for name, num in sources:
            if name not in SRC:
                self.unwired.add(f"source {name} of HN_FLT_STATUS")
                continue
            self.check((st >> num) & 1, f"{what}: HN_FLT_STATUS {st:#x} lacks {name} "
                                        f"(bit {num})")
        await self.regs.clear_all()

    # -- end ------------------------------------------------------------------------------
    async def finish(self):
        await self.finish_data()
        await self.finish_status()

    async def finish_data(self):
        """Lines given up, memory against the shadow, raw lines, stray faults and answers."""
        for p in range(self.cfg.n_ccp):
            for line in list(self.shadow):
                await self.give_up(p, line)
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        self.check(await wait_quiet(self.env.mem, self.env.dut.clk),
                   "memory agents still busy after 200,000 cycles")
        for line, val in self.shadow.items():
            got = self.env.store.line(line)
            self.check(got == bytes(val), f"memory line {line:#x} holds {got.hex()}, "
                                          f"expected {bytes(val).hex()}")
        for line in self.inj_lines:
            got = self.env.store.line(line)
            exp = line_pattern(self.cfg.seed, line)
            self.check(got == exp, f"memory line {line:#x} of a raw message changed: "
                                   f"{got.hex()}")
        stray = [(c, nm, hex(v)) for c, nm, v in self.faults
                 if not any(lo <= c <= hi and nm == enm and v == 1 << ep
                            for lo, hi, enm, ep in self.expected)]
        self.check(not stray, f"fault events no case expects: {stray[:8]}")
        self.check(not self.raw_rsp, f"answers to raw messages no case expects: "
                                     f"{self.raw_rsp}")

    async def finish_status(self):
        """The ingress's status outputs and their register views at their reset values."""
        self.check(self.crd_busy() == 0, f"ing_crd_busy_o reads {self.crd_busy():#x} at the "
                                         f"end, expected 0 (every port's credit state at reset)")
        idle = int(self.ing.ing_idle_o.value)
        self.check(idle == 1, f"ing_idle_o reads {idle} at the end, expected 1")
        crd = await self.crd_status()
        if crd is not None or "HN_CRD_STATUS" not in self.unwired:
            self.check(crd == 0, f"HN_CRD_STATUS reads {'error' if crd is None else hex(crd)} "
                                 f"at the end, expected 0")
        if any(f.name == "ING_IDLE" for f in MAP.regs["HN_STATUS"].fields):
            st = await self.env.apb.read(MAP.addr("HN_STATUS"))
            bit = MAP.field("HN_STATUS", "ING_IDLE").lsb
            self.check(st is not None and (st >> bit) & 1,
                       f"HN_STATUS reads {st if st is None else hex(st)} at the end: "
                       f"ING_IDLE (bit {bit}) is not 1")
        else:
            self.unwired.add("HN_STATUS.ING_IDLE")
        self.check(not self.unwired, f"register checks that cannot run: "
                                     f"{', '.join(sorted(self.unwired))} not in the register "
                                     f"description (the ingress outputs behind them were "
                                     f"checked through the hierarchy)")
