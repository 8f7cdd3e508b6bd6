"""atomic_held_mesi: far atomics to lines held dirty, clean, shared and by the RC client, in
MESI (dv/tests/top/ehn_atomic_held.py)."""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_atomic_held import AtomicHeld

SEED = 5711


@pyuvm.test()
class AtomicHeldMesi(AtomicHeld):
    SEED = SEED
    PROTO = D.PROTO_MESI
