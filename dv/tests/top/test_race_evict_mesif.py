"""race_evict_mesif: directory mode MESIF (HN_MODE.PROTO = PROTO_MESIF).

A snoop-filter back-invalidation racing a new request from the evicted sharer
(doc/protocol.rst, Back-invalidation): the request sent before the snoop, while the snoop is
held at the client (a GetM upgrade, a PutM), and after the client's answer (a GetS).
The timing and the checks that each race was reached are in ehn_evict_race.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_evict_race import EvictRace

SEED = 2813


@pyuvm.test()
class RaceEvictMesif(EvictRace):
    SEED = SEED
    PROTO = D.PROTO_MESIF
