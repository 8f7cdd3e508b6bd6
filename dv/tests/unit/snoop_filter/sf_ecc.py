"""Shared steps of the ECC tests: fill one set of every bank with valid entries, find the
stored rows (sf_ram.RowStore, which also checks the page's row layout and SECDED encoding),
and issue single lookups with a chosen engine answer and expected fault outputs."""

from sf_bench import SfBench
from sf_model import SF_LAT
from sf_ram import RowStore


def no_update(lk, hit, way, res_way, res_alloc):
    return None


def make_change(bench):
    def change(lk, hit, way, res_way, res_alloc):
        if hit:
            return (way,) + bench.random_entry()
        return None
    return change


def make_alloc(bench):
    def alloc(lk, hit, way, res_way, res_alloc):
        if not hit and res_alloc:
            return (res_way,) + bench.random_entry()
        return None
    return alloc


async def one(b, line, flt=(0, 0, 0), engine=no_update):
    """One lookup with nothing else in flight; waits until its update is written."""
    b.next_flt = flt
    it = iter([line])
    await b.run(1, lambda bb: next(it, None), engine=engine)
    b.next_flt = (0, 0, 0)
    await b.run(SF_LAT + 6, lambda bb: None, engine=engine)
    if b.pending_req is not None:
        b.error("a single lookup was not taken (lk_ready_o low)")


async def setup(dut, seed, name):
    b = SfBench(dut, seed, name, watchdog_cycles=100000)
    b.check_flt_idle = True
    await b.start()
    await b.reset()
    p, rng = b.p, b.rng
    row = rng.randrange(p.rows_per_bank)
    sets = [(row << 3) | bank for bank in range(8)]
    alloc = make_alloc(b)
    tags = {}
    for s in sets:
        tags[s] = rng.sample(range(1, 1 << min(p.tag_w, 24)), p.sf_ways)
        for t in tags[s]:
            await one(b, p.line_of(t, s), engine=alloc)
    for s in sets:
        if b.model.row(s).empty_ways():
            b.error(f"set {s} not full after the fill")
    await b.idle(20)  # the write buffer drains in cycles without reads
    store = RowStore(dut, b.model, sets)
    dut._log.info(f"bank rows found at: {store.paths}")
    empty_set = ((row + 1) % p.rows_per_bank) << 3
    if store.read(empty_set) != 0:
        b.error(f"set {empty_set}, never written after the sweep, holds "
                f"{store.read(empty_set):#x}; the encoded empty row is 0")
    return b, store, sets, tags


def way_bits(p, way):
    return [p.ent_cw * way + j for j in range(p.ent_cw)]


def plru_bits(p):
    base = p.ent_cw * p.sf_ways
    return [base + j for j in range(p.plru_cw)]


def fresh_line(b, s):
    b.fresh_tag = getattr(b, "fresh_tag", (1 << (b.p.tag_w - 1))) + 1
    return b.p.line_of(b.fresh_tag, s)


__all__ = ["one", "setup", "no_update", "make_change", "make_alloc", "way_bits",
           "plru_bits", "fresh_line"]
