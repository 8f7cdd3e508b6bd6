"""write_back_throughput: all coherent ports streaming write-backs (PutM; PutV on a
release-consistency port) of dirty lines, the memory's B 100 cycles after the last W beat.

METRIC write_back_throughput (lines written per cycle, target >= 0.9 in soc-cluster).
Method, checks and the rule for other configurations: ehn_throughput.py.
"""

import pyuvm

from dv.tests.top.ehn_throughput import EhnThroughputTest

SEED = 3203


@pyuvm.test()
class WriteBackThroughput(EhnThroughputTest):
    SEED = SEED
    METRIC = "write_back_throughput"
    KIND = "write"
    ORDER = "alternate"
