"""dir_error_mesif: directory mode MESIF (HN_MODE.PROTO = PROTO_MESIF).

A double-bit error forced on the snoop-filter way of a held line, in directory states
EM, S and (with three MESI-class ports) F: the request that meets it is answered with the error response, dirty
data reaches memory poisoned, the fault is reported with its port, set and way, and the set
works afterwards. Cases and checks are in ehn_dir_error.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_dir_error import EhnDirErrorTest

SEED = 3013


@pyuvm.test()
class DirErrorMesif(EhnDirErrorTest):
    SEED = SEED
    PROTO = D.PROTO_MESIF
