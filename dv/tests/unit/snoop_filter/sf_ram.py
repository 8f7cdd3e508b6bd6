"""Access to the snoop filter's stored rows through the simulator's hierarchy (Verilator
--public-flat-rw), for the ECC tests: flips of stored bits are a test-only force, not a port
of the unit.

The page gives the storage layout (doc/units/snoop_filter.rst, Storage: a register file of
SF_SETS rows, or one-port banks of SF_SETS/SF_BANKS rows, bank line[BANK_W-1:0], row
line[SET_W-1:BANK_W]) and the row layout (Entry and row layout), but not the instance names of
the RAMs; the RAM wrappers (ehn_ram_1p, ehn_ram_2p) may tile a bank from several macros side
by side (width tiles, each a slice of the row) and one above the other (depth tiles, selected
by the high row-address bits, so that row r of a bank is word r mod D of the tile of D words
that covers it), or keep it as one flop array of the bank's depth.
So the arrays are found without names: every unpacked array under the unit whose word count
is a power of two is a candidate, and each is identified by its contents. The test first
fills probe sets with valid entries (one set of every bank); the model's encoding of each
probe row (sf_model.SfModel.encoded_row) must then be found in consecutive slices of words at
index row mod D of arrays of D words (one slice per width tile); that records the arrays of
the depth tile covering the row. When a bank's tiles found are shallower than the bank, the
test fills one more probe set in every tile not yet found (missing()) and searches again;
every row of every bank must then lie in a found tile (check_complete()). A probe row not
found means the stored layout differs from the page's, and the test fails; a read or write of
a row in no found tile fails as well.
"""

from cocotb.handle import ArrayObject, HierarchyArrayObject, HierarchyObject

# Smallest depth of a macro of the RAM wrappers (fakeregfile_32x46, fakeram_32x46): the
# probe step of a bank in which no tile was found.
PROBE_BLOCK = 32


def _walk(h, depth, out):
    if depth > 24:
        return
    for k in h:
        if isinstance(k, ArrayObject):
            out.append(k)
        elif isinstance(k, (HierarchyObject, HierarchyArrayObject)):
            _walk(k, depth + 1, out)


def find_arrays(dut):
    """Every unpacked array under dut with a power-of-two word count of at least 2."""
    arrays = []
    _walk(dut, 0, arrays)
    return [a for a in arrays if len(a) >= 2 and len(a) & (len(a) - 1) == 0]


class RowStore:
    """Bank b, row r <-> list of (array, bit offset in the row, width), per depth tile."""

    def __init__(self, dut, model, probe_sets):
        """probe_sets: fully valid sets (model holds every way), at least one per bank."""
        p = model.p
        self.p = p
        cands = find_arrays(dut)
        if not cands:
            raise AssertionError("no RAM array found under the unit")
        self.tiles = {}       # bank -> list of (first row, words, parts)
        problems = []
        for s in probe_sets:
            b, r = p.bank_of(s), p.row_of(s)
            want = model.encoded_row(s)
            parts = []
            off = 0
            words = None
            while off < p.row_w:
                found = None
                for a in cands:
                    if words is not None and len(a) != words:
                        continue       # the slices of one depth tile have one depth
                    if len(a) < min(p.rows_per_bank, PROBE_BLOCK):
                        continue
                    word = a[r % len(a)]
                    w = min(len(word), p.row_w - off)
                    mask = (1 << w) - 1
                    if (int(word.value) & mask) == ((want >> off) & mask):
                        if found is not None and found[0] is not a:
                            problems.append(f"bank {b} row {r} bits {off}+: matches two "
                                            f"arrays ({found[0]._path}, {a._path})")
                        if found is None:
                            found = (a, off, w)
                if found is None:
                    problems.append(f"bank {b} (set {s}, row {r}): row bits from {off} "
                                    f"not found in any array (expected "
                                    f"{(want >> off):#x})")
                    break
                words = len(found[0])
                parts.append(found)
                off += found[2]
            if off < p.row_w:
                continue
            span = min(words, p.rows_per_bank)
            first = r - r % span
            tiles = self.tiles.setdefault(b, [])
            known = [t for t in tiles if t[0] == first]
            if known and [x[0] for x in known[0][2]] != [x[0] for x in parts]:
                problems.append(f"bank {b} rows {first}+: two probe rows found in different "
                                f"arrays")
            elif not known:
                tiles.append((first, span, parts))
        if problems:
            raise AssertionError("stored rows do not match the page's layout: " +
                                 "; ".join(problems[:4]))
        self.paths = {b: [(t[0], [pt[0]._path for pt in t[2]]) for t in tiles]
                      for b, tiles in self.tiles.items()}

    def missing(self):
        """First rows of the depth tiles no probe row found: (bank, row), one per tile, by
        the depth of the tiles found in that bank (PROBE_BLOCK rows for a bank none found)."""
        p = self.p
        out = []
        for b in range(p.banks):
            spans = [t[1] for t in self.tiles.get(b, [])]
            step = min(spans) if spans else min(PROBE_BLOCK, p.rows_per_bank)
            for r in range(0, p.rows_per_bank, step):
                if self._tile(b, r) is None:
                    out.append((b, r))
        return out

    def check_complete(self):
        """Fail unless every row of every bank lies in a depth tile a probe row found."""
        p = self.p
        gaps = [(b, r) for b in range(p.banks) for r in range(p.rows_per_bank)
                if self._tile(b, r) is None]
        if gaps:
            raise AssertionError(f"stored rows not found for {len(gaps)} rows (first: bank "
                                 f"{gaps[0][0]} row {gaps[0][1]}): no probe row found their "
                                 f"depth tile")

    def _tile(self, b, r):
        for first, span, parts in self.tiles.get(b, []):
            if first <= r < first + span:
                return parts
        return None

    def _parts(self, set_idx):
        b, r = self.p.bank_of(set_idx), self.p.row_of(set_idx)
        parts = self._tile(b, r)
        if parts is None:
            raise AssertionError(f"set {set_idx} (bank {b}, row {r}) lies in no depth tile "
                                 f"found by the probe rows")
        return r, parts

    def read(self, set_idx):
        r, parts = self._parts(set_idx)
        val = 0
        for a, off, w in parts:
            val |= (int(a[r % len(a)].value) & ((1 << w) - 1)) << off
        return val & ((1 << self.p.row_w) - 1)

    def write(self, set_idx, val):
        r, parts = self._parts(set_idx)
        for a, off, w in parts:
            word = a[r % len(a)]
            old = int(word.value)
            keep = old & ~((1 << w) - 1)
            word.value = keep | ((val >> off) & ((1 << w) - 1))

    def flip(self, set_idx, bits):
        """Invert the given row bit positions of a set's stored row."""
        val = self.read(set_idx)
        for bit in bits:
            val ^= 1 << bit
        self.write(set_idx, val)
