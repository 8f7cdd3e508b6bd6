"""Test-only errors in one snoop-filter way, forced on the RAM model's storage through the
simulator's hierarchy (never a switch in the product).

Where a set's row is stored is computed, not searched (doc/units/snoop_filter.rst, Entry and
row layout, Storage; doc/units/common.rst, RAM mapping):

- up to 256 sets the row is word ``set`` of the register file (``ehn_ram_2p``); above, it is
  word ``line[SET_W-1:BANK_W]`` of bank ``line[BANK_W-1:0]``, one ``ehn_ram_1p`` per bank,
  ``SF_BANKS = SF_SETS/256`` banks clamped to 4..8;
- a RAM wrapper holds the row in one flop array ``<ram>.g_flops.mem_q``, or in tiles of one
  macro kind (doc/units/common.rst, RAM mapping, the tile layout): the tile
  ``<ram>.g_macro.g_row[r].g_col[c].u_tile`` holds the words of depth row ``r = addr //
  M_WORDS`` (the high address bits) at ``addr mod M_WORDS`` and the row bits
  ``[c*M_BITS +: M_BITS]`` (the row padded with zeros to whole macros);
- way w is row bits ``[ENT_CW*w +: ENT_CW]``, its state word ``{check, {sharers, owner,
  state}}`` low and its tag word ``{check, {tag, valid}}`` above; the code words are the
  snoop-filter unit model's (dv/tests/unit/snoop_filter/sf_model.py, SfParams.way_code).

The wrapper instances are ``u_sf.u_store.g_rf.u_rf.u_ram`` and
``u_sf.u_store.g_bank.u_bank.g_bank[b].u_ram`` (the same page's examples). The array inside a
tile (the page: ``g_<macro>.u_macro.u_model.mem_q``) is found by a walk of that one tile, so
that the macro kind need not be known; the tile's words and bits are read from it. The way is
then the one of the set's SF_WAYS ways that holds the expected code word: a check, failing
with the row's contents when no way (or more than one) holds it. The cost is one row read and
at most a few word writes, whatever the number of arrays. A row that the one-port store still holds in its write
buffer is not in the RAM yet: a caller lets the filter idle for some cycles first.

- flip_two(..., word="state"): two bits of the state word inverted (SECDED: uncorrectable;
  the tag word still names the line: a recoverable way, doc/protocol.rst, Directory errors);
- flip_two(..., word="tag"): two bits of the tag word inverted (a tag-lost way);
- force_state(...): the state word rewritten with good ECC and another state code (a code
  the mode lacks is a corrupt state, DIR_STATE).
"""

import importlib.util
from pathlib import Path

from cocotb.handle import ArrayObject, HierarchyArrayObject, HierarchyObject

from dv.model import ehn_rules as R

_SF_MODEL = Path(__file__).resolve().parents[1] / "unit" / "snoop_filter" / "sf_model.py"


def _load_sf_model():
    spec = importlib.util.spec_from_file_location("ehn_top_sf_model", _SF_MODEL)
    mod = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(mod)
    return mod


def _sub(h, name):
    """A child scope or signal by name; None when the hierarchy has no such name."""
    try:
        return getattr(h, name)
    except AttributeError:
        return None


def _path_to_array(h, depth=0):
    """Names from h down to the one array under it (the walk of one tile's few scopes)."""
    if depth > 8:
        return None
    for k in h:
        if isinstance(k, ArrayObject):
            return [k._name]
        if isinstance(k, (HierarchyObject, HierarchyArrayObject)):
            rest = _path_to_array(k, depth + 1)
            if rest is not None:
                return [k._name] + rest
    return None


class _RamView:
    """One RAM wrapper's words as the page lays them out: read and xor a word by address."""

    def __init__(self, ram, depth, width, where):
        self.where = where
        self.depth = depth
        self.width = width
        flops = _sub(ram, "g_flops")
        macro = _sub(ram, "g_macro")
        if flops is not None:
            self.kind = "flop array"
            self.words, self.bits = depth, width
            arr = _sub(flops, "mem_q")
            self._tile = lambda r, c: arr
            if arr is None:
                raise AssertionError(f"{where}.g_flops: no array mem_q")
        elif macro is not None:
            self.kind = "macro tiles"
            t00 = self._tile_scope(macro, 0, 0)
            path = _path_to_array(t00)
            if path is None:
                raise AssertionError(f"{where}: no array under g_row[0].g_col[0].u_tile")
            a00 = self._follow(t00, path)
            self.words, self.bits = len(a00), len(a00[0])
            self._cache = {}

            def tile(r, c):
                key = (r, c)
                if key not in self._cache:
                    self._cache[key] = self._follow(self._tile_scope(macro, r, c), path)
                return self._cache[key]

            self._tile = tile
        else:
            raise AssertionError(f"{where}: neither g_flops nor g_macro (the RAM wrapper's "
                                 "storage is not where doc/units/common.rst puts it)")
        self.rows = -(-depth // self.words)
        self.cols = -(-width // self.bits)

    def _tile_scope(self, macro, r, c):
        try:
            return macro.g_row[r].g_col[c].u_tile
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"{self.where}.g_macro: tile g_row[{r}].g_col[{c}] not "
                                 f"found ({exc})") from exc

    @staticmethod
    def _follow(h, path):
        for name in path:
            h = getattr(h, name)
        return h

    def read(self, addr):
        r, a = divmod(addr, self.words)
        val = 0
        for c in range(self.cols):
            word = self._tile(r, c)[a].value
            if not word.is_resolvable:
                raise AssertionError(f"{self.where} word {addr}, tile column {c}: "
                                     f"unknown bits {word}")
            val |= int(word) << (c * self.bits)
        return val & ((1 << self.width) - 1)

    def xor(self, addr, mask):
        """Invert the masked bits of a word, one write per tile (a value written through the
        simulator reads back only later)."""
        r, a = divmod(addr, self.words)
        for c in range(self.cols):
            m = (mask >> (c * self.bits)) & ((1 << self.bits) - 1)
            if m:
                h = self._tile(r, c)[a]
                h.value = int(h.value) ^ m


class SfInject:
    def __init__(self, dut, cfg):
        self.sfm = _load_sf_model()
        p = cfg.params
        self.p = self.sfm.SfParams(p["N_CCP"], p["SF_SETS"], p["SF_WAYS"], p["PA_W"], 24)
        self.sf = dut.u_dut.u_sf
        self._views = {}

    def _view(self, bank):
        """The RAM wrapper of a bank (0 for the register file)."""
        if bank in self._views:
            return self._views[bank]
        p = self.p
        store = _sub(self.sf, "u_store")
        if store is None:
            raise AssertionError("u_dut.u_sf.u_store not found")
        try:
            if p.store_rf:
                ram, where = store.g_rf.u_rf.u_ram, "u_sf.u_store.g_rf.u_rf.u_ram"
            else:
                ram = store.g_bank.u_bank.g_bank[bank].u_ram
                where = f"u_sf.u_store.g_bank.u_bank.g_bank[{bank}].u_ram"
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"the snoop filter's {'register file' if p.store_rf else 'bank'}"
                                 f" {bank} not found under u_sf.u_store ({exc})") from exc
        view = _RamView(ram, p.rows_per_bank, p.row_w, where)
        self._views[bank] = view
        return view

    def code_word(self, line_index, state, owner, sharers):
        """The way's bits in the row (both code words) for a line in a state code."""
        mask = sum(1 << s for s in sharers)
        return self.p.way_code(line_index >> self.p.set_w, state, owner or 0, mask)

    def locate(self, line_index):
        """(view, address) of the line's set row."""
        p = self.p
        return self._view(p.bank_of(line_index)), p.row_of(line_index)

    def find(self, line_index, state, owner, sharers):
        """(view, address, way) of the line's way in the stored row; raises, with the row's
        ways, when not exactly one way holds the expected code word."""
        p = self.p
        view, addr = self.locate(line_index)
        row = view.read(addr)
        # the owner field of a state without an owner is not specified: any port matches
        owners = [owner] if owner is not None else range(p.n_ccp)
        wants = {self.code_word(line_index, state, o, sharers) for o in owners}
        mask = (1 << p.ent_cw) - 1
        codes = [(row >> (w * p.ent_cw)) & mask for w in range(p.sf_ways)]
        ways = [w for w, c in enumerate(codes) if c in wants]
        if len(ways) != 1:
            held = "; ".join(f"way {w}: {self._describe(c)}" for w, c in enumerate(codes))
            raise AssertionError(
                f"set {line_index & (p.sf_sets - 1)}: the way of line {line_index << 6:#x} "
                f"(state {state}, owner {owner}, sharers {sorted(sharers)}) found "
                f"{len(ways)} times in its stored row (expected once; {view.where} word "
                f"{addr}, {view.kind} of {view.words} x {view.bits}): {held}")
        return view, addr, ways[0]

    def _describe(self, code):
        p = self.p
        st, tg = p.way_words(code)
        cls = p.way_classify(code)
        meta = st & ((1 << p.meta_w) - 1)
        tagv = tg & ((1 << p.tg_w) - 1)
        state = meta >> (p.n_ccp + self.sfm.CCP_PORT_W)
        owner = (meta >> p.n_ccp) & ((1 << self.sfm.CCP_PORT_W) - 1)
        return (f"valid {tagv & 1} tag {tagv >> 1:#x} state {state} owner {owner} sharers "
                f"{meta & ((1 << p.n_ccp) - 1):#x} (state/tag word {cls[0]}/{cls[1]})")

    def flip_two(self, line_index, dir_state, owner, sharers, word="state"):
        """Invert two bits of one code word of the line's way (word 'state' or 'tag': a
        data bit and a check bit); returns (set, way)."""
        code = R.DIR_CODES[dir_state]
        view, addr, way = self.find(line_index, code, owner, sharers)
        bits = self.p.state_bits(way) if word == "state" else self.p.tag_bits(way)
        view.xor(addr, (1 << bits[1]) | (1 << bits[-2]))
        return line_index & (self.p.sf_sets - 1), way

    def force_state(self, line_index, dir_state, owner, sharers, new_code):
        """Rewrite the state word of the line's way with good ECC and state code new_code
        (an integer, so codes the mode lacks can be written); returns (set, way)."""
        old_code = R.DIR_CODES[dir_state]
        view, addr, way = self.find(line_index, old_code, owner, sharers)
        row = view.read(addr)
        old = (row >> (way * self.p.ent_cw)) & ((1 << self.p.ent_cw) - 1)
        # the found way's owner field (any port for a state without an owner) is kept
        st, _ = self.p.way_words(old)
        meta = st & ((1 << self.p.meta_w) - 1)
        own = (meta >> self.p.n_ccp) & ((1 << self.sfm.CCP_PORT_W) - 1)
        new = self.code_word(line_index, new_code, own, sharers)
        view.xor(addr, (old ^ new) << (way * self.p.ent_cw))
        return line_index & (self.p.sf_sets - 1), way
