"""Shared steps of the ECC tests: fill eight consecutive sets (one of every bank) with valid
entries (and, for a bank tiled in depth, one more set in every depth tile: sf_ram), find the
stored rows (sf_ram.RowStore, which also checks the page's row layout and SECDED encoding),
and issue single lookups with a chosen engine answer. The ECC tests check the fault outputs
against the bench's scrubber and planted-error model (SfBench.check_flt_idle, set here): a
test flips stored bits with the plant_* helpers, which also tell the model."""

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
    """One lookup with nothing else in flight; waits until its update is written. flt is the
    expected (flt_corr_o, flt_uncorr_o, rs_rec_o) when check_flt_idle is off; with it on
    the bench's model gives them. Returns the lookup (None if it was not taken)."""
    b.next_flt = flt
    b.last_lookup = None
    it = iter([line])
    await b.run(1, lambda bb: next(it, None), engine=engine)
    lk = b.last_lookup
    b.next_flt = (0, 0, 0)
    await b.run(SF_LAT + 6, lambda bb: None, engine=engine)
    if b.pending_req is not None:
        b.error("a single lookup was not taken (lk_ready_o low)")
    return lk


def expect(b, lk, flt, what):
    """A lookup whose fault outputs the test knows whatever the scrubber did (the first after
    a flip: a scrub read of the set in the flip cycle is abandoned by that lookup): the
    model's expectation, which the bench checked against the result, must be flt."""
    if lk is None or lk.expect_flt != flt:
        b.error(f"{what}: expected fault outputs {flt}, model gives "
                f"{None if lk is None else lk.expect_flt}")


def plant_corr(b, store, s, bits):
    """Flip bits (one code word, one bit) of set s: a correctable error from this cycle."""
    store.flip(s, bits)
    b.scrub.plant_corr(s, b.cycle)


def plant_way_uncorr(b, store, s, way, bits):
    store.flip(s, bits)
    b.model.poisoned.setdefault(s, set()).add(way)
    b.scrub.plant_way_uncorr(s)


def plant_plru_uncorr(b, store, s, bits):
    store.flip(s, bits)
    b.scrub.plant_plru_uncorr(s, b.cycle)


async def setup(dut, seed, name):
    b = SfBench(dut, seed, name, watchdog_cycles=100000)
    b.check_flt_idle = True
    await b.start()
    await b.reset()
    p, rng = b.p, b.rng
    base = 8 * rng.randrange(p.sf_sets // 8)
    sets = [base + k for k in range(8)]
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
    # a bank tiled in depth: one more full set in every tile not yet found (sf_ram), never
    # the set checked empty below
    empty_set = (base + 8) % p.sf_sets
    extra = []
    for bank, r in store.missing():
        s = p.set_at(bank, r + p.row_of(base) % min(32, p.rows_per_bank))
        if s == empty_set or s in sets:
            s = p.set_at(bank, r)
        extra.append(s)
    if extra:
        for s in extra:
            for t in rng.sample(range(1, 1 << min(p.tag_w, 24)), p.sf_ways):
                await one(b, p.line_of(t, s), engine=alloc)
        await b.idle(20)
        store = RowStore(dut, b.model, sets + extra)
    store.check_complete()
    dut._log.info(f"bank rows found at: {store.paths}")
    if store.read(empty_set) != 0:
        b.error(f"set {empty_set}, never written after the sweep, holds "
                f"{store.read(empty_set):#x}; the encoded empty row is 0")
    return b, store, sets, tags


def way_bits(p, way):
    """Row bits of the way, both code words: one flipped bit is corrected."""
    return p.way_bits(way)


def state_bits(p, way):
    """Row bits of the way's state word: two flipped there make the way recoverable (its tag
    word still names its line; doc/units/snoop_filter.rst, ECC handling)."""
    return p.state_bits(way)


def plru_bits(p):
    base = p.ent_cw * p.sf_ways
    return [base + j for j in range(p.plru_cw)]


def fresh_line(b, s):
    b.fresh_tag = getattr(b, "fresh_tag", (1 << (b.p.tag_w - 1))) + 1
    return b.p.line_of(b.fresh_tag, s)


__all__ = ["one", "setup", "no_update", "make_change", "make_alloc", "way_bits", "state_bits",
           "plru_bits", "fresh_line", "expect", "plant_corr", "plant_way_uncorr",
           "plant_plru_uncorr"]
