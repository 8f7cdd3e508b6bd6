"""atomic_held_mesif: far atomics to lines held dirty, clean, shared and by the RC client, in
MESIF (dv/tests/top/ehn_atomic_held.py)."""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_atomic_held import AtomicHeld

SEED = 5713


@pyuvm.test()
class AtomicHeldMesif(AtomicHeld):
    SEED = SEED
    PROTO = D.PROTO_MESIF
