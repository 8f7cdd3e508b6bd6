"""mem_late_b_same_line: a write ended by the write timeout whose B then comes, in AXI4 order,
while a newer full-line write of the same line awaits its own B; the later read of the line
returns the newer write's data, unpoisoned (the merged row enables all 64 bytes), and the
late B is dropped and reported (ehn_mem_late_b.py, SAME_LINE, says what is done and
checked)."""

import pyuvm

from dv.tests.top.ehn_mem_late_b import EhnLateBTest

SEED = 6162


@pyuvm.test()
class MemLateBSameLine(EhnLateBTest):
    SEED = SEED
    SAME_LINE = True
