"""litmus_mesi: every litmus file of dv/tests/cases/litmus on the design in directory mode
MESI (HN_MODE.PROTO = PROTO_MESI): 60 repetitions per file in edge-pair, 20 in soc-cluster,
with random timing and thread-to-port placement over both client classes; fails on any
final state that sequential consistency forbids. See ehn_litmus_top.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_litmus_top import EhnLitmusTop

SEED = 2511


@pyuvm.test()
class LitmusMesi(EhnLitmusTop):
    SEED = SEED
    PROTO = D.PROTO_MESI
