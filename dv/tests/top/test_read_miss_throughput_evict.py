"""read_miss_throughput_evict: all coherent ports streaming read misses to distinct lines
against the 100-cycle memory, on a footprint far beyond the ways of the snoop-filter sets it
uses, so that nearly every GetS miss evicts a line by back-invalidation; lines alternating
memory ports.

METRIC read_miss_throughput_evict (lines per cycle in the steady-state window, target >= 0.9
in soc-cluster: the requirements' read-miss figure, which no footprint limit qualifies).
Method, the footprint "evict", checks and the rule for other configurations:
ehn_throughput.py.
"""

import pyuvm

from dv.tests.top.ehn_throughput import EhnThroughputTest

SEED = 3204


@pyuvm.test()
class ReadMissThroughputEvict(EhnThroughputTest):
    SEED = SEED
    METRIC = "read_miss_throughput_evict"
    KIND = "read"
    ORDER = "alternate"
    FOOTPRINT = "evict"
