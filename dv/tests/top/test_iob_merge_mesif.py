"""iob_merge_mesif: iob_merge (dv/tests/top/test_iob_merge.py,
which says what is run and checked) in directory mode MESIF, with its owner_shared case."""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.test_iob_merge import IobMerge

SEED = 5003


@pyuvm.test()
class IobMergeMesif(IobMerge):
    SEED = SEED
    PROTO = D.PROTO_MESIF
    SHARED_CASE = True
