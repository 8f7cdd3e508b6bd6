"""read_miss_throughput: all coherent ports streaming read misses to distinct lines against
the 100-cycle memory, each port's lines alternating memory ports.

METRIC read_miss_throughput (lines per cycle in the steady-state window, target >= 0.9 in
soc-cluster). Method, checks and the rule for other configurations: ehn_throughput.py.
"""

import pyuvm

from dv.tests.top.ehn_throughput import EhnThroughputTest

SEED = 3201


@pyuvm.test()
class ReadMissThroughput(EhnThroughputTest):
    SEED = SEED
    METRIC = "read_miss_throughput"
    KIND = "read"
    ORDER = "alternate"
