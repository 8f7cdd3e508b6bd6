"""Test-only errors in one snoop-filter way, forced on the RAM model's storage through the
simulator's hierarchy (never a switch in the product).

The stored layout is the page's (doc/units/snoop_filter.rst, Entry and row layout, Storage):
way w at row bits [ENT_CW*w +: ENT_CW], two SECDED code words {check, data} per way, the
state word (data {sharers, owner, state}, sharers lowest) low and the tag word (data
{tag, valid}, valid lowest) above it; the encoding is the snoop-filter unit model's
(dv/tests/unit/snoop_filter/sf_model.py, loaded from its file, SfParams.way_code). A set's row
is one word of the register file, or of its bank, and the RAM wrapper may tile the row from
several macros side by side whose order the page does not name. So the way is found by its
contents: among the arrays under the filter with as many words as a bank has rows, the
ordered tiles whose concatenated word of the set's row holds the way's expected bits at a way
position. Then, as a test asks:

- flip_two(..., word="state"): two bits of the state word inverted (SECDED: uncorrectable;
  the tag word still names the line: a recoverable way, doc/protocol.rst, Directory errors);
- flip_two(..., word="tag"): two bits of the tag word inverted (a tag-lost way);
- force_state(...): the state word rewritten with good ECC and another state code (a code
  the mode lacks is a corrupt state, DIR_STATE).
"""

import importlib.util
import itertools
from pathlib import Path

from cocotb.handle import ArrayObject, HierarchyArrayObject, HierarchyObject

from dv.model import ehn_rules as R

_SF_MODEL = Path(__file__).resolve().parents[1] / "unit" / "snoop_filter" / "sf_model.py"
MAX_TILES = 5


def _load_sf_model():
    spec = importlib.util.spec_from_file_location("ehn_top_sf_model", _SF_MODEL)
    mod = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(mod)
    return mod


def _walk(h, depth, out):
    if depth > 24:
        return
    for k in h:
        if isinstance(k, ArrayObject):
            out.append(k)
        elif isinstance(k, (HierarchyObject, HierarchyArrayObject)):
            _walk(k, depth + 1, out)


class SfInject:
    def __init__(self, dut, cfg):
        self.sfm = _load_sf_model()
        p = cfg.params
        self.p = self.sfm.SfParams(p["N_CCP"], p["SF_SETS"], p["SF_WAYS"], p["PA_W"], 24)
        self.sf = dut.u_dut.u_sf
        arrays = []
        _walk(self.sf, 0, arrays)
        self.arrays = arrays

    def code_word(self, line_index, state, owner, sharers):
        """The way's bits in the row (both code words) for a line in a state code."""
        mask = sum(1 << s for s in sharers)
        return self.p.way_code(line_index >> self.p.set_w, state, owner or 0, mask)

    def find(self, line_index, state, owner, sharers):
        """(tiles, row, way): the ordered tiles [(array, width)] of the line's set row and
        the way holding the line; raises when not exactly one placement matches."""
        p = self.p
        s = line_index & (p.sf_sets - 1)
        row = p.row_of(line_index)
        cands = [a for a in self.arrays if len(a) == p.rows_per_bank]
        words = []
        for a in cands:
            w = len(a[row])
            words.append((a, w, int(a[row].value)))
        # the owner field of a state without an owner is not specified: any port matches
        owners = [owner] if owner is not None else range(p.n_ccp)
        wants = {self.code_word(line_index, state, o, sharers) for o in owners}
        mask = (1 << p.ent_cw) - 1
        found = []
        for n in range(1, MAX_TILES + 1):
            for combo in itertools.permutations(words, n):
                width = sum(c[1] for c in combo)
                if width < p.row_w or width - combo[-1][1] >= p.row_w:
                    continue
                val, off = 0, 0
                for _, w, v in combo:
                    val |= v << off
                    off += w
                for way in range(p.sf_ways):
                    if (val >> (way * p.ent_cw)) & mask in wants:
                        found.append(([(c[0], c[1]) for c in combo], row, way))
            if found:
                break
        # Tile orders that differ only in tiles the way does not touch place its code word on
        # the same bits of the same arrays: they are one placement.
        unique = {}
        for tiles, r, way in found:
            unique.setdefault(self._bits_of(tiles, way), (tiles, r, way))
        found = list(unique.values())
        if len(found) != 1:
            raise AssertionError(f"set {s}: the way of line {line_index << 6:#x} (state "
                                 f"{state}, owner {owner}, sharers {sorted(sharers)}) found "
                                 f"{len(found)} times in the stored rows (expected once)")
        return found[0]

    def _bits_of(self, tiles, way):
        """The (array, bit) of every bit of the way's code words under a tile order."""
        out = []
        for bit in range(way * self.p.ent_cw, (way + 1) * self.p.ent_cw):
            off = 0
            for a, w in tiles:
                if off <= bit < off + w:
                    out.append((id(a), bit - off))
                    break
                off += w
        return tuple(out)

    @staticmethod
    def _xor(tiles, row, bits):
        """Invert the given row bits of the set's stored row, one write per word (a value
        written through the simulator reads back only later)."""
        flips = {}
        for bit in bits:
            off = 0
            for k, (_, w) in enumerate(tiles):
                if off <= bit < off + w:
                    flips[k] = flips.get(k, 0) | (1 << (bit - off))
                    break
                off += w
        for k, mask in flips.items():
            a = tiles[k][0]
            a[row].value = int(a[row].value) ^ mask

    def flip_two(self, line_index, dir_state, owner, sharers, word="state"):
        """Invert two bits of one code word of the line's way (word 'state' or 'tag': a
        data bit and a check bit); returns (set, way)."""
        code = R.DIR_CODES[dir_state]
        tiles, row, way = self.find(line_index, code, owner, sharers)
        bits = self.p.state_bits(way) if word == "state" else self.p.tag_bits(way)
        self._xor(tiles, row, (bits[1], bits[-2]))
        return line_index & (self.p.sf_sets - 1), way

    def force_state(self, line_index, dir_state, owner, sharers, new_code):
        """Rewrite the state word of the line's way with good ECC and state code new_code
        (an integer, so codes the mode lacks can be written); returns (set, way)."""
        tiles, row, way = self.find(line_index, R.DIR_CODES[dir_state], owner, sharers)
        old = self.code_word(line_index, R.DIR_CODES[dir_state], owner, sharers)
        new = self.code_word(line_index, new_code, owner, sharers)
        diff = old ^ new
        base = way * self.p.ent_cw
        self._xor(tiles, row, [base + b for b in range(self.p.ent_cw) if (diff >> b) & 1])
        return line_index & (self.p.sf_sets - 1), way
