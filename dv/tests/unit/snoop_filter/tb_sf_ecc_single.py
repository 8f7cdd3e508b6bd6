"""Single-bit errors (doc/units/snoop_filter.rst, ECC handling): a stored bit is flipped
through the simulator's hierarchy (the unit has no error-injection port yet). For one set of
every bank: one bit of one way's code word (data or check bit, chosen at random) is flipped;
a lookup of that way's line must hit with the correct state, owner and sharers, flt_corr_o
high with rs_valid_o, flt_uncorr_o and rs_uncorr_o low; a lookup without update leaves the
error in the RAM (the next lookup is corrected again); the next update writes the corrected
row back (the stored row then equals the model's encoding and a lookup reports nothing).
The same with a bit of the PLRU code word (victim of a miss in the full set unchanged).
Fault pulses are checked to be low in every cycle without a result."""

import cocotb

from sf_ecc import fresh_line, make_change, no_update, one, plru_bits, setup, way_bits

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
        store.flip(s, [bit])
        dut._log.info(f"set {s}: way {w}, row bit {bit} flipped")
        await one(b, p.line_of(tag_w, s), (1, 0, 0), no_update)
        await one(b, fresh_line(b, s), (1, 0, 0), no_update)  # full-set miss: victim
        v = rng.randrange(p.sf_ways)
        await one(b, p.line_of(m.row(s).ways[v][0], s), (1, 0, 0), change)
        await b.idle(12)
        if store.read(s) != m.encoded_row(s):
            b.error(f"set {s}: stored row after the update is not the corrected row "
                    f"(differs in bits {store.read(s) ^ m.encoded_row(s):#x})")
        await one(b, p.line_of(m.row(s).ways[w][0], s), (0, 0, 0), no_update)
        # PLRU code word
        bit = rng.choice(plru_bits(p))
        store.flip(s, [bit])
        dut._log.info(f"set {s}: PLRU row bit {bit} flipped")
        await one(b, fresh_line(b, s), (1, 0, 0), no_update)
        await one(b, p.line_of(m.row(s).ways[v][0], s), (1, 0, 0), change)
        await b.idle(12)
        if store.read(s) != m.encoded_row(s):
            b.error(f"set {s}: stored row after the update is not the corrected row "
                    f"(differs in bits {store.read(s) ^ m.encoded_row(s):#x})")
        await one(b, fresh_line(b, s), (0, 0, 0), no_update)
    b.finish()
