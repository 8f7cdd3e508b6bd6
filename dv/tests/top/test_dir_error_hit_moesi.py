"""dir_error_hit_moesi: directory mode MOESI (HN_MODE.PROTO = PROTO_MOESI).

The state word of a held line X's snoop-filter way made bad (two bits inverted, or a code the
mode lacks with good ECC) in each directory state the mode and the configuration's clients
can make, while another line Z of the same set is dirty at a MESI-class port; a client that
holds neither reads Z: a hit on a good way of the set, served with the owner's line. X is
recovered as in dir_error_other_moesi; no client reads X or Z stale afterwards.
Cases and checks are in ehn_dir_error_hit.py. Cycles: about 6,000 per case (five or six
cases) in either configuration.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_dir_error_hit import EhnDirErrorHitTest

SEED = 6112


@pyuvm.test()
class DirErrorHitMoesi(EhnDirErrorHitTest):
    SEED = SEED
    PROTO = D.PROTO_MOESI
