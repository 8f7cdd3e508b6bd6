"""iso_comp_ack_held: on the first MESI-class port, in MESI: the client has taken both beats of a
GetS's DATA and holds its COMP_ACK when HN_ISO isolates the port: the request whose DATA has
left gets no second answer (no RSPH_ERR from the isolation) (IsoDatTest in
dv/tests/top/ehn_iso_dat.py, which gives the steps and checks; doc/coherent_port.rst, Handshake
rules and ordering rule 9; doc/units/safety.rst, Port isolation).
"""

import pyuvm

from dv.tests.top.ehn_iso_dat import IsoDatTest

SEED = 5765


@pyuvm.test()
class IsoCompAckHeld(IsoDatTest):
    SEED = SEED
    CASE = "comp_ack"
    REGION = 0x6_2A00_0000
