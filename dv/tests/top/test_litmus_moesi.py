"""litmus_moesi: every litmus file of dv/tests/cases/litmus on the design in directory mode
MOESI (HN_MODE.PROTO = PROTO_MOESI): 60 repetitions per file in edge-pair, 20 in soc-cluster,
with random timing and thread-to-port placement over both client classes; fails on any
final state that sequential consistency forbids. See ehn_litmus_top.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_litmus_top import EhnLitmusTop

SEED = 2512


@pyuvm.test()
class LitmusMoesi(EhnLitmusTop):
    SEED = SEED
    PROTO = D.PROTO_MOESI
