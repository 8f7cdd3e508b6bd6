"""dir_error_tag: a snoop-filter way whose tag word is lost (doc/protocol.rst, Directory errors,
rule 3 Set fence; doc/units/snoop_filter.rst, Set fence and software clear), MESI.

In a fresh set s the first MESI-class port E reads Z (DIR_EM, E clean) and stores to X (M,
new data); the home is left idle and two bits of X's way's tag word are inverted in the RAM
model's storage (ehn_sf_inject.py, a test-only force). Checked, from the pages:

- HN_FLT_FATAL reads DIR_TAG (source 11) set before the error (fatal at reset); the test then
  clears SF_UNCORR's bit in it, so that fault_n can fall for DIR_TAG only;
- the set is fenced: another client's read of a line Y of s that no way holds is answered
  RSPH_ERR (txnid; hid, grant, ack count 0), and so is a second read of Y later; E's PutM of
  X (which misses: X's tag is lost) is answered RSPH_ERR and its data written to memory
  poisoned (the scoreboard checks AWUSER; the memory agent holds the bytes);
- a request that hits a good way of s is served: the other client's read of Z gets Z's data
  (GV3 or GS6 by the mode's row, a Fwd-GetS to E);
- DIR_TAG is reported: HN_FLT_STATUS bit 11, irq_fault high, fault_n low (fatal), and the
  filter's flt_dir_tag_o pulses with flt_dir_set_o = s and flt_dir_way_o = X's way;
- the software clear (HN_SF_CLR with SET s and WAY X's way, BUSY polled to 0) ends the fence:
  Y's read is then served with memory's data, E's PutM of X (the line it still holds, which
  the home lost) meets ST3 (PUT_ACK, data dropped), Z is given up normally, and in two idle
  scrub passes (2 * SF_SETS cycles) no flt_dir_tag_o pulse comes.
The model checks every other message; X is a lost line for the model after its poisoned write
(the home no longer tracks E's copy: the reason DIR_TAG is fatal).
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from dv.env.ehn_defs import D
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_dir_error import FLT_ALL, FLT_DIR_TAG, LINE, REGION
from dv.tests.top.ehn_sf_inject import SfInject

SEED = 3031
SET = 21
CLEAR_POLLS = 50        # HN_SF_CLR.BUSY reads, 20 cycles apart
CLR_NAMES = ("HN_SF_CLR", "HN_SF_CLR_SET_LSB", "HN_SF_CLR_WAY_LSB", "HN_SF_CLR_BUSY_B")


async def watch_dir_tag(sf, clk, events):
    """Append (cycle count, set, way) of every flt_dir_tag_o pulse of the filter."""
    n = 0
    while True:
        await RisingEdge(clk)
        n += 1
        if int(sf.flt_dir_tag_o.value):
            events.append((n, int(sf.flt_dir_set_o.value), int(sf.flt_dir_way_o.value)))


@pyuvm.test()
class DirErrorTag(EhnBaseTest):
    SEED = SEED

    async def body(self):
        cfg, env = self.cfg, self.env
        await self.wait_sweep()
        await self.cycles(20)
        sf = env.dut.u_dut.u_sf
        missing = [n for n in ("flt_dir_tag_o", "flt_dir_set_o", "flt_dir_way_o")
                   if not hasattr(sf, n)]
        if not self.check(not missing, f"DIR_TAG outputs of the filter {missing} not found"):
            return
        clr = [n for n in CLR_NAMES if not hasattr(D, n)]
        self.check(not clr, f"register fields {clr} of the software clear not in the register "
                            f"map: the fence is checked, the clear is not run")
        tags = []
        cocotb.start_soon(watch_dir_tag(sf, env.dut.clk, tags))
        mesi = [p for p in range(cfg.n_ccp) if not cfg.port_rc(p)]
        e = env.ccp[mesi[0]].cache
        r = env.ccp[next(p for p in range(cfg.n_ccp) if p != mesi[0])].cache
        s = SET % cfg.sf_sets
        x, z, y = (REGION + ((t + 1) * cfg.sf_sets + s) * LINE for t in range(3))
        sb = env.scoreboard
        bad = set()
        for a in env.ccp:
            a.cache.expect_err = lambda line: line in bad
        fatal = await env.apb.read(D.HN_FLT_FATAL)
        self.check(fatal is not None and (fatal >> FLT_DIR_TAG) & 1,
                   f"HN_FLT_FATAL {fatal}: DIR_TAG (bit {FLT_DIR_TAG}) not fatal at reset")
        # the tag word's uncorrectable read also raises SF_UNCORR: made non-fatal here, so
        # that fault_n low below comes from DIR_TAG alone
        if fatal is not None:
            await env.apb.write(D.HN_FLT_FATAL, fatal & ~(1 << D.FLT_SF_UNCORR))

        dirty = bytes((0x3C + 5 * i) & 0xFF for i in range(64))
        await e.read(z)
        await e.write(x, dirty)
        await self.cycles(100)
        st, owner, sharers = sb.model.lines[x >> 6].dir()
        if not self.check(st == "EM", f"line {x:#x} in {st} before the error (construction)"):
            return
        try:
            set_idx, way = SfInject(env.dut, cfg).flip_two(x >> 6, st, owner, sharers,
                                                           word="tag")
        except AssertionError as exc:
            self.check(False, str(exc))
            return
        for line in (x, y):
            bad.add(line)
            sb.expect_dir_error(line, recall=False)

        # the fence: a miss of the set is answered RSPH_ERR; a hit on a good way is served
        await self.read(r, y)
        self.errs(r, y, 1, "the first read of Y in the fenced set")
        await self.served(r, z, 0, "the read of Z, a good way of the fenced set")
        await e.evict(x)
        self.errs(e, x, 1, "E's PutM of X, whose tag is lost")
        await self.cycles(300)      # the poisoned write reaches memory and is checked
        got = env.store.line(x)
        self.check(got == dirty, f"memory holds {got.hex()} for X after the fenced PutM, "
                                 f"expected its data {dirty.hex()} (written poisoned)")
        sb.expect_fault_line(x)     # E keeps X in M, which the home no longer tracks

        sts = await env.apb.read(D.HN_FLT_STATUS)
        self.check(sts is not None and (sts >> FLT_DIR_TAG) & 1,
                   f"HN_FLT_STATUS {sts} without DIR_TAG (bit {FLT_DIR_TAG})")
        self.check(int(env.dut.irq_fault.value) == 1, "irq_fault low after DIR_TAG")
        self.check(int(env.dut.fault_n.value) == 0,
                   "fault_n high after DIR_TAG (fatal; SF_UNCORR made non-fatal)")
        want = [t for t in tags if (t[1], t[2]) == (set_idx, way)]
        self.check(bool(want), f"no flt_dir_tag_o pulse with set {set_idx} way {way}; pulses "
                               f"{tags[:8]}")
        await self.read(r, y)
        self.errs(r, y, 2, "a second read of Y, the fence still up")

        if clr:
            return
        # the software clear ends the fence
        await env.apb.write(D.HN_SF_CLR, (set_idx << D.HN_SF_CLR_SET_LSB)
                            | (way << D.HN_SF_CLR_WAY_LSB))
        busy = 1
        for _ in range(CLEAR_POLLS):
            val = await env.apb.read(D.HN_SF_CLR)
            busy = 1 if val is None else (val >> D.HN_SF_CLR_BUSY_B) & 1
            if not busy:
                break
            await self.cycles(20)
        self.check(not busy, f"HN_SF_CLR.BUSY still 1 after {CLEAR_POLLS} reads")
        bad.discard(y)
        sb.clear_dir_error(y)
        await self.served(r, y, 2, "the read of Y after the clear")
        await e.evict(x)
        self.errs(e, x, 1, "E's PutM of X after the clear (ST3 expected)")
        await e.evict(z)
        await env.apb.write(D.HN_FLT_STATUS, FLT_ALL)
        n_tags = len(tags)
        await self.cycles(2 * cfg.sf_sets + 16)
        self.check(len(tags) == n_tags, f"flt_dir_tag_o pulsed {len(tags) - n_tags} times in "
                                        f"two idle scrub passes after the clear: {tags[n_tags:]}")
        for c in (e, r):
            await c.evict(y)
        self.logger.info(f"set {set_idx} way {way}: DIR_TAG pulses {tags}")

    async def read(self, cache, line):
        if cache.rc:
            await cache.acquire()
        return await cache.read(line)

    async def served(self, cache, line, n_err, what):
        """A read answered with memory's data, unpoisoned, and no RSPH_ERR beyond n_err."""
        data, poison = await self.read(cache, line)
        exp = self.env.store.line(line)
        self.check(data == exp and not poison, f"{what}: {data.hex()} poisoned {poison}, "
                                               f"memory {exp.hex()}")
        self.errs(cache, line, n_err, what)

    def errs(self, cache, line, n, what):
        got = [x for x in cache.err_answers if x[1] == line]
        return self.check(len(got) == n, f"{what}: port {cache.port} has {len(got)} RSPH_ERR "
                                         f"for line {line:#x} in all, expected {n}")
