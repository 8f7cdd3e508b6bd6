"""atomic_held_moesi: far atomics to lines held dirty, clean, shared and by the RC client, in
MOESI (dv/tests/top/ehn_atomic_held.py)."""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_atomic_held import AtomicHeld

SEED = 5712


@pyuvm.test()
class AtomicHeldMoesi(AtomicHeld):
    SEED = SEED
    PROTO = D.PROTO_MOESI
