"""Double-bit errors (doc/units/snoop_filter.rst, ECC handling): two stored bits are flipped
through the simulator's hierarchy (the unit has no error-injection port yet).
Banks 0-3, two bits of one way's code word: a lookup of that way's line must miss (a poisoned
way never hits) with rs_uncorr_o and flt_uncorr_o high and flt_corr_o low, and the poisoned
way is never offered as empty; a hit on another way of the set also reports rs_uncorr_o; an
update of another way writes the poisoned way back still uncorrectable (the stored code word
decodes as uncorrectable, the other ways equal the model's encoding) and it keeps reporting.
Banks 4-7, two check bits of the PLRU code word: flt_uncorr_o high, rs_uncorr_o low, the
victim of a full-set miss unchanged (data bits not flipped); the next update writes the field
back clean. Not checked: that writing the poisoned way itself clears it, because a legal
engine cannot write that way (it never hits, is never offered as empty, and a full-set
victim must not be written until back-invalidation exists)."""

import cocotb

from sf_ecc import fresh_line, make_change, no_update, one, plru_bits, setup, way_bits
from sf_model import secded_classify

SEED = 2111


@cocotb.test()
async def sf_ecc_double(dut):
    b, store, sets, tags = await setup(dut, SEED, "sf_ecc_double")
    p, rng, m = b.p, b.rng, b.model
    change = make_change(b)
    for s in sets[:4]:
        w = rng.randrange(p.sf_ways)
        bits = rng.sample(way_bits(p, w), 2)
        tag_w = m.row(s).ways[w][0]
        store.flip(s, bits)
        m.poisoned.setdefault(s, set()).add(w)
        dut._log.info(f"set {s}: way {w}, row bits {bits} flipped")
        await one(b, p.line_of(tag_w, s), (0, 1, 1), no_update)
        v = (w + 1 + rng.randrange(p.sf_ways - 1)) % p.sf_ways
        line_v = p.line_of(m.row(s).ways[v][0], s)
        await one(b, line_v, (0, 1, 1), change)
        await b.idle(12)
        stored = store.read(s)
        cw = (stored >> (p.ent_cw * w)) & ((1 << p.ent_cw) - 1)
        if secded_classify(cw, p.ent_w) != "uncorr":
            b.error(f"set {s}: poisoned way {w} written back as {cw:#x} "
                    f"({secded_classify(cw, p.ent_w)}), not uncorrectable")
        mask = m.valid_mask(s) & ~(((1 << p.ent_cw) - 1) << (p.ent_cw * w))
        if (stored ^ m.encoded_row(s)) & mask:
            b.error(f"set {s}: stored row after the update differs from the model in bits "
                    f"{(stored ^ m.encoded_row(s)) & mask:#x}")
        await one(b, line_v, (0, 1, 1), no_update)
        await one(b, fresh_line(b, s), (0, 1, 1), no_update)
        await one(b, p.line_of(tag_w, s), (0, 1, 1), no_update)
    for s in sets[4:]:
        chk = plru_bits(p)[p.plru_dw:]
        bits = rng.sample(chk, 2)
        store.flip(s, bits)
        dut._log.info(f"set {s}: PLRU check bits {bits} flipped")
        await one(b, fresh_line(b, s), (0, 1, 0), no_update)
        v = rng.randrange(p.sf_ways)
        await one(b, p.line_of(m.row(s).ways[v][0], s), (0, 1, 0), change)
        await b.idle(12)
        if store.read(s) != m.encoded_row(s):
            b.error(f"set {s}: PLRU field not written back clean (row differs in bits "
                    f"{store.read(s) ^ m.encoded_row(s):#x})")
        await one(b, fresh_line(b, s), (0, 0, 0), no_update)
    b.finish()
