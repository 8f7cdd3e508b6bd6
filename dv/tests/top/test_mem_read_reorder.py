"""mem_read_reorder: whole read bursts of different IDs returned out of order.

The memory agents pick a random due read for each burst, with read latencies of 20 to 220
cycles, so later reads often return first; random traffic as random_mix
(ehn_mem_modes.py). Fails on any data, scoreboard or protocol error, or when fewer than 20
reads overtook an older one.
"""

import pyuvm

from dv.tests.top.ehn_mem_modes import EhnMemModeTest

SEED = 3102


@pyuvm.test()
class MemReadReorder(EhnMemModeTest):
    SEED = SEED
    MEM_READ = {"latency": 20, "spread": 200, "reorder": True}
    EVIDENCE = "read_overtakes"
