"""dir_error_mesif: directory mode MESIF (HN_MODE.PROTO = PROTO_MESIF).

A double-bit error forced on the state word of a held line's snoop-filter way (its tag word
good: a recoverable way), in directory states EM, S and (with three MESI-class ports) F: the
request for that line is answered with the error response, the line is recalled from every
MESI-class port (dirty data reaches memory), the fault is reported with its port, set and
way, no client reads the line stale afterwards, and the set works. Cases and checks are in
ehn_dir_error.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_dir_error import EhnDirErrorTest

SEED = 3013


@pyuvm.test()
class DirErrorMesif(EhnDirErrorTest):
    SEED = SEED
    PROTO = D.PROTO_MESIF
