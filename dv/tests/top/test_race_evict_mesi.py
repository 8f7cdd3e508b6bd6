"""race_evict_mesi: directory mode MESI (HN_MODE.PROTO = PROTO_MESI).

A snoop-filter back-invalidation racing a new request from the evicted sharer
(doc/protocol.rst, Back-invalidation): the request sent before the snoop, while the snoop is
held at the client (a GetM upgrade, a PutM), and after the client's answer (a GetS).
The timing and the checks that each race was reached are in ehn_evict_race.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_evict_race import EvictRace

SEED = 2811


@pyuvm.test()
class RaceEvictMesi(EvictRace):
    SEED = SEED
    PROTO = D.PROTO_MESI
