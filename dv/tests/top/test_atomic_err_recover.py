"""atomic_err_recover: an ATOMIC whose line is the recoverable way's (doc/protocol.rst,
Directory errors, rule 1; the state word of the line's way made uncorrectable by HN_ERRINJ
SF_DBL with HN_ERRINJ1 WAY and WORD = STATE) is answered RSPH_ERR and frees its tracker entry:
the recovery's recall then reaches every MESI-class port, HN_STATUS.IDLE reads 1 again and a
second ATOMIC of the line is served with its old value. Case and checks: ehn_atomic_err.py
(CASE "recover"). MESI; edge-pair: the holder is port 0, the ATOMIC comes from the RC port 1;
soc-cluster: the holder is port 7, the ATOMIC comes from port 0.
"""

import pyuvm

from dv.tests.top.ehn_atomic_err import AtomicErrTest

SEED = 3417


@pyuvm.test()
class AtomicErrRecover(AtomicErrTest):
    SEED = SEED
    CASE = "recover"
