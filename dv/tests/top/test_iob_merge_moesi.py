"""iob_merge_moesi: iob_merge (dv/tests/top/test_iob_merge.py,
which says what is run and checked) in directory mode MOESI, with its owner_shared case."""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.test_iob_merge import IobMerge

SEED = 5002


@pyuvm.test()
class IobMergeMoesi(IobMerge):
    SEED = SEED
    PROTO = D.PROTO_MOESI
    SHARED_CASE = True
