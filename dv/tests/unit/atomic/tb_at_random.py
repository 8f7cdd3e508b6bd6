"""Atomic unit: random captures and lines, every aop 0 to 15 (8% drawn from all sixteen),
both sizes, random addresses (bits below the size set at random), corner operands and the
old word as operand in 30%, 5% poisoned lines and 5% poisoned operands, in three rounds of
output backpressure (both ready, 70% ready, 30% ready on each side independently). Every
output against the model (at_bench.py)."""

import cocotb

from at_bench import AtBench
from unit_params import params

SEED = 5401


@cocotb.test()
async def at_random(dut):
    p = params()
    bench = AtBench(dut, SEED, p["TRK_DEPTH"], p["PA_W"])
    await bench.reset()
    for wb, rt in ((1.0, 1.0), (0.7, 0.7), (0.3, 0.6)):
        await bench.run(400, cap_prob=0.5, ln_prob=0.8, wb_prob=wb, rt_prob=rt)
    assert not bench.errors, "\n".join(bench.errors)
    dut._log.info(f"{bench.ln_taken} lines checked")
