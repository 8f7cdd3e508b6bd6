"""Bench of the I/O coherence bridge (ehn_iob through ehn_iob_tb.v), from
doc/units/iobridge.rst and AXI4's rules; expected values from dv/model/ehn_iob_model.py (beat
addresses, line pieces, the burst check table), never from rtl/iob.

Per I/O port, THREADS threads (one AXI ID each, a region of their own) make random bursts
through IopRaw (cocotbext-axi channel classes): INCR of 1 to 80 beats with unaligned
starts, WRAP of 2 to 16 beats, FIXED of one beat, every size, all / beat-lane / random
strobes, 10% exclusive, 10% bursts the check table refuses. A thread waits for each burst's
response before its next, so its region's contents are known. The home model
(iob_home.py) answers every line request, with random latency, poison and errors.

Checks besides the home's:
- every legal burst's requests are exactly its line pieces, in order per port and side;
- BRESP: SLVERR for a refused burst or one with a piece answered RSPH_ERR, else OKAY;
- R: each beat's bytes equal the home image, RRESP OKAY; the beats of a piece that was
  poisoned or answered RSPH_ERR, and every beat of a refused burst, SLVERR with zero data;
- flt_proto_o pulses once per refused burst, flt_excl_o once per exclusive burst;
- every burst answered within the cycle watchdog.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Combine, RisingEdge, Timer

from dv.agents.iop.iop_raw import IopRaw
from dv.env.ehn_mem_pattern import line_pattern
from dv.model.ehn_iob_model import (BURST_FIXED, BURST_INCR, BURST_WRAP, RESP_OKAY,
                                    RESP_SLVERR, IoMemImage, beat_addrs, beat_bytes,
                                    check_burst, line_pieces)
from iob_home import IobHome

LINE = 64
THREAD_SPAN = 0x2000
REGION = 0x3_0000_0000
WATCHDOG = 20000


def random_legal(rng, base, span, db):
    max_size = db.bit_length() - 1
    kind = rng.random()
    size = rng.randint(0, max_size)
    n = 1 << size
    if kind < 0.25:
        length = rng.choice((2, 4, 8, 16))
        total = length * n
        low = base + rng.randrange(0, span - total + 1, total)
        return BURST_WRAP, length, size, low + rng.randrange(0, total, n)
    if kind < 0.35:
        return BURST_FIXED, 1, size, base + rng.randrange(0, span - n)
    length = rng.randint(1, 16) if rng.random() < 0.8 else rng.randint(17, 80)
    while True:
        addr = base + rng.randrange(0, span)
        end = addr - addr % n + length * n
        if end <= base + span and addr // 4096 == (end - 1) // 4096:
            return BURST_INCR, length, size, addr
        length = max(1, length // 2)


def random_refused(rng, base, db):
    max_size = db.bit_length() - 1
    k = rng.randrange(5)
    if k == 0:
        return 3, rng.randint(1, 4), 0, base + 64
    if k == 1:
        return BURST_INCR, 2, max_size + 1, base + 128
    if k == 2:
        return BURST_FIXED, 3, 0, base + 256
    if k == 3:
        return BURST_WRAP, 3, 2, base + 512
    return BURST_INCR, 4, 3, base + 0x1000 - 8


class IobBench:
    def __init__(self, dut, seed, params, threads=4, ops=60):
        self.dut = dut
        self.p = params
        self.rng = random.Random(seed)
        self.db = params["IOP_DATA_W"] // 8
        self.n_iop = params["N_IOP"]
        self.threads = threads
        self.ops = ops
        self.errors = []
        self.image = IoMemImage(lambda a: line_pattern(seed, a))
        self.n_refused = 0
        self.n_excl = 0
        self.flt = [0, 0]
        self.done = 0
        self.last_done = 0

    def err(self, text):
        if len(self.errors) < 30:
            self.errors.append(text)

    def progress(self):
        self.done += 1

    async def start(self):
        d = self.dut
        d.rst_n.value = 1
        d.clk.value = 0
        self.home = IobHome(d, self.n_iop, self.p["TRK_DEPTH"], self.image,
                            random.Random(self.rng.getrandbits(32)), self.err)
        self.home.idle()
        await Timer(100, "ps")
        d.rst_n.value = 0
        cocotb.start_soon(Clock(d.clk, 2000, unit="ps").start(start_high=False))
        self.masters = [IopRaw(d.g_iop[i], d.clk, i, self.err, self.progress)
                        for i in range(self.n_iop)]
        for i, m in enumerate(self.masters):
            m.set_pauses(0.2, seed=self.rng.getrandbits(32))
        for _ in range(5):
            await RisingEdge(d.clk)
        d.rst_n.value = 1
        await RisingEdge(d.clk)
        cocotb.start_soon(self._home_loop())

    async def _home_loop(self):
        d = self.dut
        idle = 0
        while True:
            await RisingEdge(d.clk)
            self.home.step()
            self.flt[0] += bin(int(d.flt_proto_o.value)).count("1")
            self.flt[1] += bin(int(d.flt_excl_o.value)).count("1")
            if self.done != self.last_done:
                self.last_done, idle = self.done, 0
            elif any(m.outstanding for m in self.masters):
                idle += 1
                if idle == WATCHDOG:
                    self.err(f"cycle watchdog: no burst answered for {WATCHDOG} cycles")

    async def run(self):
        tasks = []
        for i in range(self.n_iop):
            for t in range(self.threads):
                base = REGION + (i * self.threads + t) * THREAD_SPAN
                tasks.append(cocotb.start_soon(self.thread(i, t, base,
                                                           random.Random(self.rng.getrandbits(32)))))
        await Combine(*tasks)
        for _ in range(200):
            await RisingEdge(self.dut.clk)
            if not self.home.outstanding():
                break
        if self.home.outstanding():
            self.err("home still has work 200 cycles after the last response")
        if self.flt[0] != self.n_refused:
            self.err(f"flt_proto_o pulsed {self.flt[0]} times for {self.n_refused} refused "
                     f"bursts")
        if self.flt[1] != self.n_excl:
            self.err(f"flt_excl_o pulsed {self.flt[1]} times for {self.n_excl} exclusive "
                     f"bursts")

    def pieces_of(self, burst, length, size, addr, beats=None, strbs=None):
        """Line pieces with, for a write, the bytes and enables of each."""
        addrs = beat_addrs(addr, length, size, burst)
        out = []
        for line, first, count in line_pieces(addr, length, size, burst):
            pc = {"line": line, "first": first, "count": count, "bad": None}
            pc["mark"] = (lambda kind, pc=pc: pc.__setitem__("bad", kind))
            if beats is not None:
                data = bytearray(LINE)
                be = 0
                for k in range(first, first + count):
                    a = addrs[k]
                    chunk = a - a % self.db
                    for b in beat_bytes(a, size, self.db):
                        lane = b - chunk
                        if (strbs[k] >> lane) & 1:
                            data[b - line] = (beats[k] >> (8 * lane)) & 0xFF
                            be |= 1 << (b - line)
                pc["data"], pc["be"] = bytes(data), be
            out.append(pc)
        return out

    async def thread(self, iop, tid, base, rng):
        m = self.masters[iop]
        db = self.db
        for k in range(self.ops):
            refused = rng.random() < 0.1
            burst, length, size, addr = random_refused(rng, base, db) if refused else \
                random_legal(rng, base, THREAD_SPAN, db)
            resp, _ = check_burst(burst, length, size, addr, db, self.p["PA_W"])
            lock = int(rng.random() < 0.1)
            if resp != RESP_OKAY:
                self.n_refused += 1
            elif lock:
                self.n_excl += 1
            where = (f"I/O port {iop} ID {tid} op {k}: burst {burst} len {length} size {size} "
                     f"addr {addr:#x}")
            if rng.random() < 0.5:
                beats = [rng.getrandbits(8 * db) for _ in range(length)]
                strbs = [self.strobe(rng, a, size) for a in beat_addrs(addr, length, size,
                                                                        burst)]
                pieces = []
                if resp == RESP_OKAY:
                    pieces = self.pieces_of(burst, length, size, addr, beats, strbs)
                    for pc in pieces:
                        self.home.expect_piece(iop, "wr", pc)
                got = await m.write(tid, addr, length, size, burst, beats, strbs, lock)
                exp = resp if resp != RESP_OKAY else \
                    (RESP_SLVERR if any(pc["bad"] for pc in pieces) else RESP_OKAY)
                if got != exp:
                    self.err(f"{where}: BRESP {got}, expected {exp}")
            else:
                pieces = []
                if resp == RESP_OKAY:
                    pieces = self.pieces_of(burst, length, size, addr)
                    for pc in pieces:
                        self.home.expect_piece(iop, "rd", pc)
                got = await m.read(tid, addr, length, size, burst, lock)
                self.check_read(where, burst, length, size, addr, resp, pieces, got)

    def strobe(self, rng, a, size):
        db = self.db
        r = rng.random()
        if r < 0.3:
            return (1 << db) - 1
        if r < 0.6:
            chunk = a - a % db
            return sum(1 << (b - chunk) for b in beat_bytes(a, size, db))
        return rng.getrandbits(db)

    def check_read(self, where, burst, length, size, addr, resp, pieces, got):
        if len(got) != length:
            self.err(f"{where}: {len(got)} R beats, expected {length}")
            return
        bad_beat = set()
        for pc in pieces:
            if pc["bad"]:
                bad_beat |= set(range(pc["first"], pc["first"] + pc["count"]))
        exp = self.image.read_beats(addr, length, size, burst, self.db)
        for i, (data, rr) in enumerate(got):
            if resp != RESP_OKAY or i in bad_beat:
                want = resp if resp != RESP_OKAY else RESP_SLVERR
                if rr != want or data:
                    self.err(f"{where}: beat {i} RRESP {rr} data {data:#x}, expected {want} "
                             f"with zero data")
                    return
                continue
            if rr != RESP_OKAY:
                self.err(f"{where}: beat {i} RRESP {rr}, expected OKAY")
                return
            for lane, value in exp[i].items():
                if (data >> (8 * lane)) & 0xFF != value:
                    self.err(f"{where}: beat {i} lane {lane} {(data >> (8 * lane)) & 0xFF:#x}, "
                             f"expected {value:#x}")
                    return
