"""race_inv_upgrade: directory mode MESI (HN_MODE.PROTO = PROTO_MESI).

Inv arriving before data on an S-to-M upgrade (doc/coherent_port.rst, flow "Upgrade
with an earlier invalidation"): the upgrader's GetM, sent while its SNP ready holds the Inv
back, continues as from I and receives the whole line with grant M.
The timing and the checks that the race was reached are in ehn_race.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_race import InvUpgradeRace

SEED = 2311


@pyuvm.test()
class RaceInvUpgradeMesi(InvUpgradeRace):
    SEED = SEED
    PROTO = D.PROTO_MESI
