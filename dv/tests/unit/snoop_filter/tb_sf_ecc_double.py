"""Double-bit errors (doc/units/snoop_filter.rst, ECC handling and Background scrubber): two
stored bits are flipped through the simulator's hierarchy (the unit has no error-injection
port yet).
Banks 0-3, two bits of one way's state code word (its tag word stays good): a lookup of that way's line must miss (a poisoned
way never hits) with rs_rec_o and flt_uncorr_o high and flt_corr_o low, and the poisoned
way is never offered as empty; a hit on another way of the set also reports rs_rec_o; an
update of another way writes the poisoned way back still uncorrectable (the stored code word
decodes as uncorrectable, the other ways equal the model's encoding) and it keeps reporting.
The scrubber never rewrites it as good data: after the last lookup the set is left idle for
two scrub periods (2 * SF_SETS cycles) and the way's stored code word is checked to be
uncorrectable again.
Banks 4-7, two check bits of the PLRU code word: flt_uncorr_o high, rs_rec_o low, the
victim of a full-set miss unchanged (data bits not flipped); the next update writes the field
back clean.
In every cycle without a result, flt_corr_o / flt_uncorr_o must equal the scrub reports the
bench's scrubber model (sf_scrub_model.py) gives for the planted errors: flt_uncorr_o once
per completed scrub of a set holding an uncorrectable way or PLRU field, on every pass, in
the first cycle without a result from the scrub's W cycle on (reports waiting together give
one pulse); flt_corr_o never. Not checked: that writing the poisoned way itself clears it,
because a legal engine cannot write that way (it never hits, is never offered as empty, and
a full-set victim must not be written until back-invalidation exists)."""

import cocotb

from sf_ecc import (expect, fresh_line, make_change, no_update, one, plant_plru_uncorr,
                    plant_way_uncorr, plru_bits, setup, state_bits)

SEED = 2111


def check_poisoned(b, store, s, w, when):
    p = b.p
    cw = (store.read(s) >> (p.ent_cw * w)) & ((1 << p.ent_cw) - 1)
    if p.way_classify(cw) != ("uncorr", "ok"):
        b.error(f"set {s}: poisoned way {w} {when} stored as {cw:#x} "
                f"({p.way_classify(cw)}), not (state word uncorrectable, tag word good)")


@cocotb.test()
async def sf_ecc_double(dut):
    b, store, sets, tags = await setup(dut, SEED, "sf_ecc_double")
    p, rng, m = b.p, b.rng, b.model
    change = make_change(b)
    poisoned = []
    for s in sets[:4]:
        w = rng.randrange(p.sf_ways)
        bits = rng.sample(state_bits(p, w), 2)
        tag_w = m.row(s).ways[w][0]
        plant_way_uncorr(b, store, s, w, bits)
        poisoned.append((s, w))
        dut._log.info(f"set {s}: way {w}, row bits {bits} flipped")
        lk = await one(b, p.line_of(tag_w, s), engine=no_update)
        expect(b, lk, (0, 1, 1), f"set {s}: lookup of the poisoned way's line")
        v = (w + 1 + rng.randrange(p.sf_ways - 1)) % p.sf_ways
        line_v = p.line_of(m.row(s).ways[v][0], s)
        lk = await one(b, line_v, engine=change)
        expect(b, lk, (0, 1, 1), f"set {s}: hit on another way")
        await b.idle(12)
        check_poisoned(b, store, s, w, "after an update of another way")
        stored = store.read(s)
        mask = m.valid_mask(s) & ~(((1 << p.ent_cw) - 1) << (p.ent_cw * w))
        if (stored ^ m.encoded_row(s)) & mask:
            b.error(f"set {s}: stored row after the update differs from the model in bits "
                    f"{(stored ^ m.encoded_row(s)) & mask:#x}")
        for line in (line_v, fresh_line(b, s), p.line_of(tag_w, s)):
            lk = await one(b, line, engine=no_update)
            expect(b, lk, (0, 1, 1), f"set {s}: lookup {line:#x} after the update")
    for s in sets[4:]:
        chk = plru_bits(p)[p.plru_dw:]
        bits = rng.sample(chk, 2)
        plant_plru_uncorr(b, store, s, bits)
        dut._log.info(f"set {s}: PLRU check bits {bits} flipped")
        lk = await one(b, fresh_line(b, s), engine=no_update)
        expect(b, lk, (0, 1, 0), f"set {s}: lookup after the PLRU flip")
        v = rng.randrange(p.sf_ways)
        lk = await one(b, p.line_of(m.row(s).ways[v][0], s), engine=change)
        expect(b, lk, (0, 1, 0), f"set {s}: hit with the PLRU field uncorrectable")
        await b.idle(12)
        if store.read(s) != m.encoded_row(s):
            b.error(f"set {s}: PLRU field not written back clean (row differs in bits "
                    f"{store.read(s) ^ m.encoded_row(s):#x})")
        lk = await one(b, fresh_line(b, s), engine=no_update)
        expect(b, lk, (0, 0, 0), f"set {s}: lookup after the PLRU field was written clean")
    # Idle for two scrub passes: the scrubber reports each poisoned way on every pass (checked
    # cycle by cycle against the model) and leaves it uncorrectable.
    n_unc = b.scrub.n_uncorr_reports
    await b.idle(2 * p.sf_sets + 16)
    if b.scrub.n_uncorr_reports - n_unc < 2:
        b.error(f"{b.scrub.n_uncorr_reports - n_unc} flt_uncorr_o scrub reports in two idle "
                f"passes with {len(poisoned)} poisoned ways (model); expected at least 2")
    for s, w in poisoned:
        check_poisoned(b, store, s, w, "after two idle scrub passes")
    b.finish()
