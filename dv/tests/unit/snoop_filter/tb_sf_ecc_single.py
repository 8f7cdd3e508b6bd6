"""Single-bit errors (doc/units/snoop_filter.rst, ECC handling and Background scrubber): a
stored bit is flipped through the simulator's hierarchy (the unit has no error-injection port
yet). For one set of every bank: one bit of one way's code word (data or check bit, chosen at
random) is flipped; a lookup of that way's line must hit with the correct state, owner and
sharers. The first lookup after the flip reports flt_corr_o with rs_valid_o, flt_uncorr_o and
rs_rec_o low, whatever the scrubber did (a scrub read of the set in the flip cycle is
abandoned by that lookup). Later lookups without an update report flt_corr_o while the error
is still stored: a lookup without an update writes nothing, and the scrubber writes the row
back only when it completes a scrub of the set (the bench's scrubber model, sf_scrub_model.py,
decides which lookups still find the error). The next update writes the corrected row back,
unless the scrubber did first: either way the stored row then equals the model's encoding and
a lookup reports nothing. The same with a bit of the PLRU code word (victim of a miss in the
full set unchanged). In every cycle without a result, flt_corr_o / flt_uncorr_o must equal
the scrub reports the model gives for the planted errors (one flt_corr_o per completed scrub
that corrected a row, in the first cycle without a result from the scrub's W cycle on), so
no pulse is left unexplained."""

import cocotb

from sf_ecc import (expect, fresh_line, make_change, no_update, one, plant_corr, plru_bits,
                    setup, way_bits)

SEED = 2010


@cocotb.test()
async def sf_ecc_single(dut):
    b, store, sets, tags = await setup(dut, SEED, "sf_ecc_single")
    p, rng, m = b.p, b.rng, b.model
    change = make_change(b)
    for s in sets:
        w = rng.randrange(p.sf_ways)
        bit = rng.choice(way_bits(p, w))
        tag_w = m.row(s).ways[w][0]
        plant_corr(b, store, s, [bit])
        dut._log.info(f"set {s}: way {w}, row bit {bit} flipped")
        lk = await one(b, p.line_of(tag_w, s), engine=no_update)
        expect(b, lk, (1, 0, 0), f"set {s}: first lookup after a way bit flip")
        await one(b, fresh_line(b, s), engine=no_update)  # full-set miss: victim
        v = rng.randrange(p.sf_ways)
        await one(b, p.line_of(m.row(s).ways[v][0], s), engine=change)
        await b.idle(12)
        if store.read(s) != m.encoded_row(s):
            b.error(f"set {s}: stored row after the update is not the corrected row "
                    f"(differs in bits {store.read(s) ^ m.encoded_row(s):#x})")
        lk = await one(b, p.line_of(m.row(s).ways[w][0], s), engine=no_update)
        expect(b, lk, (0, 0, 0), f"set {s}: lookup after the corrected row was written")
        # PLRU code word
        bit = rng.choice(plru_bits(p))
        plant_corr(b, store, s, [bit])
        dut._log.info(f"set {s}: PLRU row bit {bit} flipped")
        lk = await one(b, fresh_line(b, s), engine=no_update)
        expect(b, lk, (1, 0, 0), f"set {s}: first lookup after a PLRU bit flip")
        await one(b, p.line_of(m.row(s).ways[v][0], s), engine=change)
        await b.idle(12)
        if store.read(s) != m.encoded_row(s):
            b.error(f"set {s}: stored row after the update is not the corrected row "
                    f"(differs in bits {store.read(s) ^ m.encoded_row(s):#x})")
        lk = await one(b, fresh_line(b, s), engine=no_update)
        expect(b, lk, (0, 0, 0), f"set {s}: lookup after the corrected PLRU field")
    await b.idle(16)  # scrub reports still waiting go out and are checked
    b.finish()
