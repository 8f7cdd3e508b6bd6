"""reg_core_reset: the core reset alone, between and during APB accesses.

rst_n is asserted and released while the APB reset stays released (the rounds, their timing
and their checks: RegResetRounds in dv/tests/top/ehn_reg_reset.py, from
doc/units/register_block.rst). The access in flight completes exactly once (PSLVERR or its own
data), nothing is replayed on the reset register file, and every later access returns its own
word.
"""

import pyuvm

from dv.tests.top.ehn_reg_reset import RegResetRounds

SEED = 2741


@pyuvm.test()
class RegCoreReset(RegResetRounds):
    SEED = SEED
    RESET = "core"
