"""Access to the snoop filter's stored rows through the simulator's hierarchy (Verilator
--public-flat-rw), for the ECC tests: the unit has no error-injection port yet
(doc/units/snoop_filter.rst, Slots kept for features not yet implemented).

The page gives the storage layout (Storage: a register file of SF_SETS rows, or banks of
SF_SETS/banks rows, bank line[bank_w-1:0], row line[SET_W-1:bank_w]) and the row layout, but
not the instance names of the RAMs, and the RAM wrapper may tile a bank from several macros.
So the arrays are found without names: every unpacked array under the unit with as many words
as a bank has rows is a candidate, and each is identified by
its contents. The test first fills one set of every bank with valid entries; the model's
encoding of those rows (sf_model.SfModel.encoded_row) must then be found in exactly one array
word (or, for a tiled bank, in consecutive slices of the row, one per macro). A bank or slice
not found means the stored layout differs from the page's, and the test fails.
"""

from cocotb.handle import ArrayObject, HierarchyArrayObject, HierarchyObject


def _walk(h, depth, out):
    if depth > 24:
        return
    for k in h:
        if isinstance(k, ArrayObject):
            out.append(k)
        elif isinstance(k, (HierarchyObject, HierarchyArrayObject)):
            _walk(k, depth + 1, out)


def find_arrays(dut, words):
    arrays = []
    _walk(dut, 0, arrays)
    return [a for a in arrays if len(a) == words]


class RowStore:
    """Bank b, row r <-> list of (array, bit offset in the row, width)."""

    def __init__(self, dut, model, probe_sets):
        """probe_sets: fully valid sets (model holds every way), at least one per bank."""
        p = model.p
        self.p = p
        cands = find_arrays(dut, p.rows_per_bank)
        if not cands:
            raise AssertionError(f"no array of {p.rows_per_bank} words under the unit")
        self.banks = {}
        problems = []
        for s in probe_sets:
            b, r = p.bank_of(s), p.row_of(s)
            want = model.encoded_row(s)
            parts = []
            off = 0
            while off < p.row_w:
                found = None
                for a in cands:
                    w = min(len(a[r]), p.row_w - off)
                    mask = (1 << w) - 1
                    if (int(a[r].value) & mask) == ((want >> off) & mask):
                        if found is not None and found[0] is not a:
                            problems.append(f"bank {b} bits {off}+: matches two arrays "
                                            f"({found[0]._path}, {a._path})")
                        if found is None:
                            found = (a, off, w)
                if found is None:
                    problems.append(f"bank {b} (set {s}, row {r}): row bits from {off} "
                                    f"not found in any array (expected "
                                    f"{(want >> off):#x})")
                    break
                parts.append(found)
                off += found[2]
            self.banks[b] = parts
        if problems:
            raise AssertionError("stored rows do not match the page's layout: " +
                                 "; ".join(problems[:4]))
        self.paths = {b: [pt[0]._path for pt in parts] for b, parts in self.banks.items()}

    def read(self, set_idx):
        b, r = self.p.bank_of(set_idx), self.p.row_of(set_idx)
        val = 0
        for a, off, w in self.banks[b]:
            val |= (int(a[r].value) & ((1 << w) - 1)) << off
        return val & ((1 << self.p.row_w) - 1)

    def write(self, set_idx, val):
        b, r = self.p.bank_of(set_idx), self.p.row_of(set_idx)
        for a, off, w in self.banks[b]:
            old = int(a[r].value)
            keep = old & ~((1 << w) - 1)
            a[r].value = keep | ((val >> off) & ((1 << w) - 1))

    def flip(self, set_idx, bits):
        """Invert the given row bit positions of a set's stored row."""
        val = self.read(set_idx)
        for bit in bits:
            val ^= 1 << bit
        self.write(set_idx, val)
