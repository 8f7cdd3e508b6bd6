"""race_evict_sweep_mesi: directory mode MESI (HN_MODE.PROTO = PROTO_MESI).

The eviction races of doc/protocol.rst (a Put crossing the Inv or recall, a GetM upgrade whose
S copy is invalidated, a GetS from the evicted sharer right after its INV_ACK) with the
evicted holder's request sent at every delay from 0 cycles until past the crossing window, so
that it falls before, across and after the eviction's snoop. Kinds, classes and checks are in
ehn_evict_sweep.py.
Cycles: about 21,000 in edge-pair, by estimate about 45,000 in soc-cluster.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_evict_sweep import EvictSweep

SEED = 6121


@pyuvm.test()
class RaceEvictSweepMesi(EvictSweep):
    SEED = SEED
    PROTO = D.PROTO_MESI
