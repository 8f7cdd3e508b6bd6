"""Atomic unit: TRK_DEPTH captures, then their lines back to back with both outputs always
ready (doc/units/atomic.rst, Pipelining and Latency: one line per cycle into the unit, 4
cycles from the line handshake to wb_valid and rt_valid). Checks every output as the random
test does, that ln_ready_o stayed high (one line per cycle: METRIC atomic_unit_line_rate,
lines per cycle over the line phase, target >= 1.0, the page's figure) and that every
write-back came exactly 4 cycles after its line."""

import cocotb

from at_bench import AtBench
from unit_params import metric, params

SEED = 5402


@cocotb.test()
async def at_rate(dut):
    p = params()
    n = p["TRK_DEPTH"]
    bench = AtBench(dut, SEED, n, p["PA_W"])
    await bench.reset()
    first = {}
    orig = bench.sample

    def sample(cap, ln, wb_ready, rt_ready):
        taken = orig(cap, ln, wb_ready, rt_ready)
        if taken is not None:
            first.setdefault("lo", bench.cycle)
            first["hi"] = bench.cycle
        return taken
    bench.sample = sample
    await bench.run(n, cap_prob=1.0, ln_prob=1.0, lines_after_all=True, poison_pct=0)
    assert not bench.errors, "\n".join(bench.errors)
    span = first["hi"] - first["lo"] + 1
    rate = round(n / span, 4)
    ok = metric("atomic_unit_line_rate", rate, "lines/cycle", ">=", 1.0)
    assert ok, f"{n} lines took {span} cycles"
    lat = set(bench.wb_lat)
    assert lat == {4}, f"line handshake to wb_valid: {sorted(lat)} cycles, expected 4"
