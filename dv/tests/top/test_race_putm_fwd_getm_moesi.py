"""race_putm_fwd_getm_moesi: directory mode MOESI (HN_MODE.PROTO = PROTO_MOESI).

A PutM crossing a Fwd-GetM (doc/coherent_port.rst, flow "Write-back crossing a
forward"): the stale PutM is acknowledged and its data dropped (row ST3); the requester's
data comes from the forward. Two timings: the owner's SNP ready held while it sends PutM,
and its WR_DATA held while the requester's request is serialized first.
The timing and the checks that the race was reached are in ehn_race.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_race import PutmFwdGetmRace

SEED = 2212


@pyuvm.test()
class RacePutmFwdGetmMoesi(PutmFwdGetmRace):
    SEED = SEED
    PROTO = D.PROTO_MOESI
