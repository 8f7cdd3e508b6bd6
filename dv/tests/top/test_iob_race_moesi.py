"""iob_race_moesi: iob_race (dv/tests/top/test_iob_race.py,
which says what is run and checked) in directory mode MOESI."""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.test_iob_race import IobRace

SEED = 5102


@pyuvm.test()
class IobRaceMoesi(IobRace):
    SEED = SEED
    PROTO = D.PROTO_MOESI
