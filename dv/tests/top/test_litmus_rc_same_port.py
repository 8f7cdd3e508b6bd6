"""litmus_rc_same_port: every litmus file with all its threads on the first RC port, in the
fenced mapping (each store released, each load acquired), so one thread's store (its GetV
answer and the write into the line) and another thread's acquire on the same port fall
between each other at random. The client agent once lost such a store (an acquire between
the GetV answer and the write dropped the line); it now applies a store in the same step
that installs its line (dv/agents/ccp/ccp_client_cache.py). Every final state must be one
SC allows. See ehn_litmus_top.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_litmus_top import EhnLitmusTop

SEED = 5311


@pyuvm.test()
class LitmusRcSamePort(EhnLitmusTop):
    SEED = SEED
    PROTO = D.PROTO_MESI
    PLACE_ALL_ON_RC = True
