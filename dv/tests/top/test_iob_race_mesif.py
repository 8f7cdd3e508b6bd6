"""iob_race_mesif: iob_race (dv/tests/top/test_iob_race.py,
which says what is run and checked) in directory mode MESIF."""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.test_iob_race import IobRace

SEED = 5103


@pyuvm.test()
class IobRaceMesif(IobRace):
    SEED = SEED
    PROTO = D.PROTO_MESIF
