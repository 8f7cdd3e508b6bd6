"""iso_dat_beat1_held: on the first MESI-class port, in MESI: the client has taken beat 0 of a
GetS's DATA and holds its DAT link not ready before beat 1 when HN_ISO isolates the port: the
started line must complete (beat 1 stays offered until taken), and the GetS gets no other
answer (IsoDatTest in dv/tests/top/ehn_iso_dat.py, which gives the steps and checks;
doc/coherent_port.rst, Handshake rules and ordering rule 9; doc/units/safety.rst, Port
isolation).
"""

import pyuvm

from dv.tests.top.ehn_iso_dat import IsoDatTest

SEED = 5763


@pyuvm.test()
class IsoDatBeat1Held(IsoDatTest):
    SEED = SEED
    CASE = "beat1"
    REGION = 0x6_2900_0000
