"""mem_latency_spread: read and write latencies spread at random, responses in order.

Read latencies of 30 to 250 cycles and B latencies of 10 to 250 cycles, drawn per burst;
the memory agents keep AR and write order (a burst waits for the older ones), so a long
latency holds the bursts behind it; random traffic as random_mix (ehn_mem_modes.py). Fails
on any data, scoreboard or protocol error, or when fewer than 20 distinct read latencies
were drawn.
"""

import pyuvm

from dv.tests.top.ehn_mem_modes import EhnMemModeTest

SEED = 3104


@pyuvm.test()
class MemLatencySpread(EhnMemModeTest):
    SEED = SEED
    MEM_READ = {"latency": 30, "spread": 220}
    MEM_WRITE = {"latency": 10, "spread": 240}
    EVIDENCE = "read_lat_spread"
