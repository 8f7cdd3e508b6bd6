"""read_miss_throughput_random: as read_miss_throughput, each port's lines in random order,
so both memory streams often carry lines for the same client at once.

METRIC read_miss_throughput_random (lines per cycle, target >= 0.9 in soc-cluster). Method,
checks and the rule for other configurations: ehn_throughput.py.
"""

import pyuvm

from dv.tests.top.ehn_throughput import EhnThroughputTest

SEED = 3202


@pyuvm.test()
class ReadMissThroughputRandom(EhnThroughputTest):
    SEED = SEED
    METRIC = "read_miss_throughput_random"
    KIND = "read"
    ORDER = "random"
