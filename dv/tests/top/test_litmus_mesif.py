"""litmus_mesif: every litmus file of dv/tests/cases/litmus on the design in directory mode
MESIF (HN_MODE.PROTO = PROTO_MESIF): 60 repetitions per file in edge-pair, 20 in soc-cluster,
with random timing and thread-to-port placement over both client classes; fails on any
final state that sequential consistency forbids. See ehn_litmus_top.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_litmus_top import EhnLitmusTop

SEED = 2513


@pyuvm.test()
class LitmusMesif(EhnLitmusTop):
    SEED = SEED
    PROTO = D.PROTO_MESIF
