"""reg_apb_reset: the APB reset alone, between and during APB accesses.

apb_presetn is asserted and released while the core reset stays released (the rounds, their
timing and their checks: RegResetRounds in dv/tests/top/ehn_reg_reset.py, from
doc/units/register_block.rst). The registers are in the core domain and keep their values; no
transfer completes while the reset is held; the interrupted write is taken at most once; every
later access returns its own word.
"""

import pyuvm

from dv.tests.top.ehn_reg_reset import RegResetRounds

SEED = 2740


@pyuvm.test()
class RegApbReset(RegResetRounds):
    SEED = SEED
    RESET = "apb"
