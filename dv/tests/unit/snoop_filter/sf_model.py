"""Reference model of the snoop filter's directory, written from the specification
(doc/units/snoop_filter.rst: Configuration, Entry and row layout, PLRU, Read-modify-write
bypass; doc/protocol.rst: directory states; rtl/include/ehn_secded.vh: the SECDED code).

The model is a sequential set-associative directory: updates are applied in the order the
results they answer came out, so every later lookup sees every earlier update. It also keeps,
per lookup, the set's contents before that lookup's update, so that a checker can form the
view that the page allows a lookup to see when a same-set update of one of the two previous
lookups is still in the pipeline (d = 1 and d = 2 of the bypass table).
"""

DIR_I, DIR_S, DIR_EM, DIR_O, DIR_F = 0, 1, 2, 3, 4
DIR_ST_W = 3
CCP_PORT_W = 4
LINE_OFF_W = 6
# doc/units/snoop_filter.rst, Storage: up to RF_MAX_SETS sets one register file (one bank, no
# write buffer); more sets one-port banks, one per 256 sets, at least 4 and at most 8.
RF_MAX_SETS = 256
SF_LAT = 3  # doc/units/snoop_filter.rst: result a fixed SF_LAT = 3 cycles after acceptance


def clog2(x):
    return (x - 1).bit_length()


class SfParams:
    """Configuration and derived widths (doc/units/snoop_filter.rst, Configuration)."""

    def __init__(self, n_ccp, sf_sets, sf_ways, pa_w, side_w):
        self.n_ccp = n_ccp
        self.sf_sets = sf_sets
        self.sf_ways = sf_ways
        self.pa_w = pa_w
        self.side_w = side_w
        self.line_w = pa_w - LINE_OFF_W
        self.set_w = clog2(sf_sets)
        self.tag_w = self.line_w - self.set_w
        self.way_w = clog2(sf_ways)
        # Entry and row layout: a way is two SECDED code words, the state word (data
        # {sharers, owner, state}, sharers lowest) and above it the tag word (data
        # {tag, valid}, valid lowest); ent_w is the decoded way, ent_cw the way in the row
        self.meta_w = n_ccp + CCP_PORT_W + DIR_ST_W
        self.st_cw = self.meta_w + secded_ecc_w(self.meta_w)
        self.tg_w = self.tag_w + 1
        self.tg_cw = self.tg_w + secded_ecc_w(self.tg_w)
        self.ent_w = self.meta_w + self.tg_w
        self.ent_cw = self.st_cw + self.tg_cw
        self.plru_w = sf_ways - 1
        self.plru_dw = max(self.plru_w, 8)
        self.plru_cw = self.plru_dw + secded_ecc_w(self.plru_dw)
        self.row_w = sf_ways * self.ent_cw + self.plru_cw
        self.store_rf = sf_sets <= RF_MAX_SETS
        self.banks = 1 if self.store_rf else min(8, max(4, sf_sets // 256))
        self.bank_w = clog2(self.banks)
        self.has_wb = not self.store_rf  # write buffer; lk_ready_o low when it is full
        self.rows_per_bank = sf_sets // self.banks
        self.sweep_cycles = sf_sets // self.banks

    @classmethod
    def from_string(cls, text):
        kv = dict(item.split("=") for item in text.split(","))
        return cls(int(kv["N_CCP"]), int(kv["SF_SETS"]), int(kv["SF_WAYS"]), int(kv["PA_W"]),
                   int(kv["SIDE_W"]))

    def set_of(self, line):
        return line & (self.sf_sets - 1)

    def tag_of(self, line):
        return line >> self.set_w

    def bank_of(self, line):
        return line & (self.banks - 1)

    def row_of(self, line):
        return (line & (self.sf_sets - 1)) >> self.bank_w

    def set_at(self, bank, row):
        return (row << self.bank_w) | bank

    def line_of(self, tag, set_idx):
        return (tag << self.set_w) | set_idx

    # -- a way's two code words (doc/units/snoop_filter.rst, Entry and row layout) --------
    def way_code(self, tag, state, owner, sharers, valid=None):
        """The way's bits in the row: {tag word, state word}, each {check, data}; valid
        is 1 exactly when the state is not DIR_I unless given."""
        if valid is None:
            valid = int(state != DIR_I)
        meta = sharers | (owner << self.n_ccp) | (state << (self.n_ccp + CCP_PORT_W))
        return (secded_encode(meta, self.meta_w)
                | (secded_encode(valid | (tag << 1), self.tg_w) << self.st_cw))

    def way_words(self, code):
        """(state code word, tag code word) of a way's bits."""
        return code & ((1 << self.st_cw) - 1), code >> self.st_cw

    def way_classify(self, code):
        """(state word, tag word) classes of a way's bits: 'ok', 'corr' or 'uncorr'."""
        st, tg = self.way_words(code)
        return secded_classify(st, self.meta_w), secded_classify(tg, self.tg_w)

    def way_bits(self, way):
        """Row bit positions of the way (both words)."""
        return [self.ent_cw * way + j for j in range(self.ent_cw)]

    def state_bits(self, way):
        """Row bit positions of the way's state code word."""
        return [self.ent_cw * way + j for j in range(self.st_cw)]

    def tag_bits(self, way):
        """Row bit positions of the way's tag code word."""
        return [self.ent_cw * way + self.st_cw + j for j in range(self.tg_cw)]


# ---------------------------------------------------------------------------
# SECDED (Hsiao), from the description in rtl/include/ehn_secded.vh
# ---------------------------------------------------------------------------
def secded_ecc_w(k):
    """Smallest r (4..12) with 2^(r-1) - r >= k."""
    for r in range(4, 13):
        if (1 << (r - 1)) - r >= k:
            return r
    raise ValueError(k)


_HCACHE = {}


def secded_columns(k):
    """Data columns of H: all weight-3 vectors over r bits in increasing order, then weight 5,
    and so on, k of them."""
    if k not in _HCACHE:
        r = secded_ecc_w(k)
        cols = []
        for w in range(3, r + 1, 2):
            for v in range(1 << r):
                if len(cols) < k and bin(v).count("1") == w:
                    cols.append(v)
        _HCACHE[k] = (r, cols)
    return _HCACHE[k]


def secded_encode(data, k):
    """Code word {check, data} of a k-bit data word."""
    r, cols = secded_columns(k)
    chk = 0
    for j in range(k):
        if (data >> j) & 1:
            chk ^= cols[j]
    return (chk << k) | data


def secded_classify(code, k):
    """'ok', 'corr' (single-bit error) or 'uncorr' for a stored code word {check, data}:
    the syndrome is the stored check bits XOR those recomputed from the data bits; zero is
    no error, a data column or a unit vector is a single-bit error, anything else is
    uncorrectable."""
    r, cols = secded_columns(k)
    data = code & ((1 << k) - 1)
    syn = (code >> k) ^ (secded_encode(data, k) >> k)
    if syn == 0:
        return "ok"
    if syn in cols or bin(syn).count("1") == 1:
        return "corr"
    return "uncorr"


# ---------------------------------------------------------------------------
# Tree pseudo-LRU (doc/units/snoop_filter.rst, PLRU)
# ---------------------------------------------------------------------------
def plru_victim(bits, ways):
    """Leaf the node bits lead to from the root: node n has children 2n+1 (lower half) and
    2n+2 (upper half); bit 0 points at the lower half, 1 at the upper half."""
    node = 0
    lo, size = 0, ways
    while size > 1:
        half = size // 2
        if (bits >> node) & 1:
            lo += half
            node = 2 * node + 2
        else:
            node = 2 * node + 1
        size = half
    return lo


def plru_touch(bits, ways, way):
    """Every node on the path to way is set to point away from it."""
    node = 0
    lo, size = 0, ways
    while size > 1:
        half = size // 2
        upper = way >= lo + half
        if upper:
            bits &= ~(1 << node)  # point at the lower half
            lo += half
            node = 2 * node + 2
        else:
            bits |= 1 << node  # point at the upper half
            node = 2 * node + 1
        size = half
    return bits


# ---------------------------------------------------------------------------
# Directory
# ---------------------------------------------------------------------------
class SetRow:
    """One set: per way (tag, state, owner, sharers) and the PLRU node bits."""

    __slots__ = ("ways", "plru")

    def __init__(self, n_ways):
        self.ways = [(0, DIR_I, 0, 0) for _ in range(n_ways)]
        self.plru = 0

    def copy(self):
        c = SetRow.__new__(SetRow)
        c.ways = list(self.ways)
        c.plru = self.plru
        return c

    def empty_ways(self):
        return [w for w, e in enumerate(self.ways) if e[1] == DIR_I]


class SfModel:
    """The directory after every update so far, in result order."""

    def __init__(self, p):
        self.p = p
        self.sets = {}
        # Ways with an uncorrectable error, {set: {way}}: a poisoned way never hits and is
        # never offered as empty; an update that writes the way clears it (ECC handling).
        self.poisoned = {}

    def reset(self):
        """Reset sweep: every way {tag 0, DIR_I, owner 0, sharers 0}, PLRU 0."""
        self.sets = {}
        self.poisoned = {}

    def row(self, set_idx):
        r = self.sets.get(set_idx)
        if r is None:
            r = SetRow(self.p.sf_ways)
            self.sets[set_idx] = r
        return r

    def lookup(self, line):
        """(hit, way, state, owner, sharers) of the line; way None on a miss."""
        tag = self.p.tag_of(line)
        set_idx = self.p.set_of(line)
        r = self.row(set_idx)
        bad = self.poisoned.get(set_idx, ())
        for w, (t, st, ow, sh) in enumerate(r.ways):
            if st != DIR_I and t == tag and w not in bad:
                return True, w, st, ow, sh
        return False, None, DIR_I, 0, 0

    def update(self, line, way, state, owner, sharers):
        """Apply an update; returns the set's row as it was before (for the bypass view)."""
        set_idx = self.p.set_of(line)
        r = self.row(set_idx)
        before = r.copy()
        self.poisoned.get(set_idx, set()).discard(way)
        r.ways[way] = (self.p.tag_of(line), state, owner, sharers)
        r.plru = plru_touch(r.plru, self.p.sf_ways, way)
        return before

    def encoded_row(self, set_idx):
        """Stored row of a set (doc/units/snoop_filter.rst, Entry and row layout): way w at
        [ENT_CW*w +: ENT_CW], its state word {check, {sharers, owner, state}} low and its tag
        word {check, {tag, valid}} above it (SfParams.way_code), PLRU code word on top."""
        p = self.p
        r = self.row(set_idx)
        val = 0
        for w, (t, st, ow, sh) in enumerate(r.ways):
            # The model does not know the tag bits an emptied way keeps; callers compare only
            # ways that are valid (valid_mask). An empty way is encoded as all zeros.
            code = 0 if st == DIR_I else p.way_code(t, st, ow, sh)
            val |= code << (p.ent_cw * w)
        val |= secded_encode(r.plru, p.plru_dw) << (p.ent_cw * p.sf_ways)
        return val

    def valid_mask(self, set_idx):
        """Bit mask over the row of the code words the model fully knows (valid ways, PLRU)."""
        p = self.p
        r = self.row(set_idx)
        m = 0
        for w, e in enumerate(r.ways):
            if e[1] != DIR_I:
                m |= ((1 << p.ent_cw) - 1) << (p.ent_cw * w)
        m |= ((1 << p.plru_cw) - 1) << (p.ent_cw * p.sf_ways)
        return m
