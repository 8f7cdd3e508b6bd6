"""atomic_err_fence: an ATOMIC of a line that misses in a fenced set (doc/protocol.rst,
Directory errors, rule 3; a way's tag word made uncorrectable by HN_ERRINJ SF_DBL with
HN_ERRINJ1 WAY and WORD = TAG, taken by a read that hits another way of the set) is answered
RSPH_ERR and frees its tracker entry: HN_STATUS.IDLE reads 1 again and, after the software
clear of the way (HN_SF_CLR), another port's read of the line is served with memory's data
and a second ATOMIC of it with its old value. Case and checks: ehn_atomic_err.py (CASE
"fence"). MESI; edge-pair: the holder is port 0, the reader of the good way and the ATOMIC
are the RC port 1's; soc-cluster: holder port 7, requester port 0.
"""

import pyuvm

from dv.tests.top.ehn_atomic_err import AtomicErrTest

SEED = 3419


@pyuvm.test()
class AtomicErrFence(AtomicErrTest):
    SEED = SEED
    CASE = "fence"
