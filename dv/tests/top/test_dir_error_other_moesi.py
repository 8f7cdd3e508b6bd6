"""dir_error_other_moesi: directory mode MOESI (HN_MODE.PROTO = PROTO_MOESI).

The state word of a held line X's snoop-filter way made bad (two bits inverted, or a code the
mode lacks with good ECC), in directory states EM, O and EM with the code DIR_F; then a
client that is not X's owner reads another line Y of the same set. Y is served; X is recalled
from every MESI-class port (its dirty data reaches memory), the fault is reported with the
requester's port, the set and X's way, no client reads X stale afterwards, and the set works.
Cases and checks are in ehn_dir_error.py (OTHER_LINE).
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_dir_error import EhnDirErrorTest

SEED = 3022


@pyuvm.test()
class DirErrorOtherMoesi(EhnDirErrorTest):
    SEED = SEED
    PROTO = D.PROTO_MOESI
    OTHER_LINE = True
