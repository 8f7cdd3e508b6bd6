"""mem_read_interleave: read data of different IDs interleaved beat by beat.

The memory agents choose a random due read for every R beat (AMBA AXI4 specification,
section A5.3 "Read data interleaving"), with read latencies of 60 to 140 cycles; random
traffic as random_mix (ehn_mem_modes.py). Fails on any data, scoreboard or protocol error, or
when fewer than 20 beats were interleaved.
"""

import pyuvm

from dv.tests.top.ehn_mem_modes import EhnMemModeTest

SEED = 3101


@pyuvm.test()
class MemReadInterleave(EhnMemModeTest):
    SEED = SEED
    MEM_READ = {"latency": 60, "spread": 80, "interleave": True}
    EVIDENCE = "interleaved"
