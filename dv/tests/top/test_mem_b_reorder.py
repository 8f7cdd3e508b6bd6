"""mem_b_reorder: B responses of different IDs out of write order.

The memory agents pick a random due write for each B, with B latencies of 20 to 300
cycles after the last W beat (a write becomes visible at its B); random traffic as
random_mix (ehn_mem_modes.py). Fails on any data, scoreboard or protocol error, or when
fewer than 20 B responses overtook an older write's.
"""

import pyuvm

from dv.tests.top.ehn_mem_modes import EhnMemModeTest

SEED = 3103


@pyuvm.test()
class MemBReorder(EhnMemModeTest):
    SEED = SEED
    MEM_WRITE = {"latency": 20, "spread": 280, "reorder": True}
    EVIDENCE = "b_overtakes"
