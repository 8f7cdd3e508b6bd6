"""mem_late_b_same_awid: a write ended by the write timeout whose B then comes, in AXI4 order,
while a write of another line with the same AWID (the same low eight line bits, the same
memory port) awaits its own B; the later read of that line returns its new data, the late
B is dropped and reported, and the lost line reads poisoned (ehn_mem_late_b.py says what
is done and checked)."""

import pyuvm

from dv.tests.top.ehn_mem_late_b import EhnLateBTest

SEED = 6161


@pyuvm.test()
class MemLateBSameAwid(EhnLateBTest):
    SEED = SEED
