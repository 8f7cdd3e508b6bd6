"""Shared parts of the I/O-port top-level tests (doc/units/iobridge.rst): the test's memory
image (dv/model/ehn_iob_model.py, written from the page and AXI4's address rules), random
bursts, the check of a burst's answer and read data, and the base class that turns on the
bridge monitor for the reference model.

Every expected value comes from the model's image and check table, never from the design;
the scoreboard checks the home side of every I/O line request (GetV data, PutV memory
writes and merges, snoops) through EhnIobMonitor.
"""

from dv.env.ehn_mem_pattern import line_pattern
from dv.model.ehn_iob_model import (BURST_FIXED, BURST_INCR, BURST_WRAP, RESP_OKAY,
                                    IoMemImage, beat_addrs, beat_bytes, check_burst)
from dv.tests.top.ehn_base_test import EhnBaseTest

LINE = 64
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}


class IobTest(EhnBaseTest):
    """Base of the I/O tests: the bridge monitor feeds the model; I/O ports as the test
    asks (AxiMaster by default, IopRaw with RAW)."""
    RAW = False

    def configure(self, cfg):
        cfg.io_model = True
        cfg.iop_raw = self.RAW

    @property
    def data_bytes(self):
        return self.cfg.params["IOP_DATA_W"] // 8

    @property
    def pa_w(self):
        return self.cfg.params["PA_W"]

    def image(self):
        return IoMemImage(lambda a: line_pattern(self.cfg.seed, a))

    async def drain(self, check_idle=True):
        for master in self.env.iop:
            while getattr(master, "outstanding", 0):
                await self.cycles(10)
        await super().drain(check_idle)
        if check_idle:
            for i in range(self.cfg.n_iop):
                g = self.env.dut.g_iop[i]
                for ch in ("rvalid", "bvalid"):
                    self.check(not int(getattr(g, f"iop_{ch}").value),
                               f"home not idle at the end: I/O port {i} {ch} high with no "
                               f"burst outstanding")


def random_burst(rng, base, span, data_bytes, kinds=("incr", "wrap", "fixed1")):
    """(burst, length, size, addr) of a legal burst inside [base, base + span)."""
    max_size = data_bytes.bit_length() - 1
    kind = rng.choice(kinds)
    size = rng.randint(0, max_size)
    nbytes = 1 << size
    if kind == "wrap":
        length = rng.choice((2, 4, 8, 16))
        total = length * nbytes
        low = base + rng.randrange(0, span - total + 1, total) if span >= total else base
        addr = low + rng.randrange(0, total, nbytes)
        return BURST_WRAP, length, size, addr
    if kind == "fixed1":
        addr = base + rng.randrange(0, span - nbytes + 1)
        return BURST_FIXED, 1, size, addr
    length = rng.choice((1, 2, 3, 4, 5, 8, 12, 16)) if rng.random() < 0.8 \
        else rng.randint(17, 80)
    # stay inside the span and one 4 KiB page
    while True:
        addr = base + rng.randrange(0, span)
        aligned = addr - addr % nbytes
        end = aligned + length * nbytes
        if end <= base + span and addr // 4096 == (end - 1) // 4096:
            return BURST_INCR, length, size, addr
        length = max(1, length // 2)


def random_strobes(rng, addr, length, size, burst, data_bytes):
    """Per beat a strobe: all lanes, the beat's lanes, random lanes (some outside the
    beat's bytes, which the bridge ignores)."""
    out = []
    for a in beat_addrs(addr, length, size, burst):
        chunk = a - a % data_bytes
        lanes = 0
        for b in beat_bytes(a, size, data_bytes):
            lanes |= 1 << (b - chunk)
        r = rng.random()
        if r < 0.3:
            out.append((1 << data_bytes) - 1)
        elif r < 0.6:
            out.append(lanes)
        else:
            out.append(rng.getrandbits(data_bytes))
    return out


def check_read(test, where, img, burst, length, size, addr, beats, exp_resp):
    """Check a read burst's beats (RDATA, RRESP) against the image and the check table."""
    db = test.data_bytes
    if len(beats) != length:
        test.check(False, f"{where}: {len(beats)} R beats, expected {length}")
        return False
    ok = True
    exp = img.read_beats(addr, length, size, burst, db) if exp_resp == RESP_OKAY else None
    for i, (data, resp) in enumerate(beats):
        if resp != exp_resp:
            ok = test.check(False, f"{where}: beat {i} RRESP {RESP_NAMES[resp]}, expected "
                                   f"{RESP_NAMES[exp_resp]}")
            break
        if exp is None:
            if data:
                ok = test.check(False, f"{where}: beat {i} of an error burst carries data "
                                       f"{data:#x}")
            continue
        for lane, value in exp[i].items():
            got = (data >> (8 * lane)) & 0xFF
            if got != value:
                ok = test.check(False, f"{where}: beat {i} lane {lane}: {got:#04x}, expected "
                                       f"{value:#04x}")
                break
        if not ok:
            break
    return ok


def expected_resp(test, burst, length, size, addr):
    return check_burst(burst, length, size, addr, test.data_bytes, test.pa_w)[0]
