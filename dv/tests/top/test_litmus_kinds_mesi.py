"""litmus_kinds_mesi: every litmus file of dv/tests/cases/litmus on the design in directory
mode MESI with threads on every assignment to the three client kinds (MESI-class, RC with
plain accesses, I/O masters), each final state checked against the model of its placement
(SC, or the release-consistency cache model for RC threads). See ehn_litmus_top.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_litmus_top import EhnLitmusTop

SEED = 5301


@pyuvm.test()
class LitmusKindsMesi(EhnLitmusTop):
    SEED = SEED
    PROTO = D.PROTO_MESI
    KINDS = True
