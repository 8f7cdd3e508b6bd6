"""dir_error_moesi: directory mode MOESI (HN_MODE.PROTO = PROTO_MOESI).

A double-bit error forced on the snoop-filter way of a held line, in directory states
EM and O: the request that meets it is answered with the error response, dirty
data reaches memory poisoned, the fault is reported with its port, set and way, and the set
works afterwards. Cases and checks are in ehn_dir_error.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_dir_error import EhnDirErrorTest

SEED = 3012


@pyuvm.test()
class DirErrorMoesi(EhnDirErrorTest):
    SEED = SEED
    PROTO = D.PROTO_MOESI
