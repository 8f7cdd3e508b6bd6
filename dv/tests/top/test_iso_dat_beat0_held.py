"""iso_dat_beat0_held: on the first MESI-class port, in MESI: beat 0 of a GetS's DATA is on offer
(the client holds its DAT link not ready) when HN_ISO isolates the port: the beat must stay
offered, unchanged, until taken, and the line then completes as the one answer of the GetS
(IsoDatTest in dv/tests/top/ehn_iso_dat.py, which gives the steps and checks;
doc/coherent_port.rst, Handshake rules and ordering rule 9; doc/units/safety.rst, Port
isolation).
"""

import pyuvm

from dv.tests.top.ehn_iso_dat import IsoDatTest

SEED = 5761


@pyuvm.test()
class IsoDatBeat0Held(IsoDatTest):
    SEED = SEED
    CASE = "beat0"
    REGION = 0x6_2800_0000
