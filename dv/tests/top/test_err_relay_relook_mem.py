"""err_relay_relook_mem: a GetM of a line held in S by the other MESI-class ports, whose
lookups recover the SF_WAYS - 1 damaged empty ways of its set one at a time while its
speculative read times out (HN_TMO_MEM = 1, memory answering after 400 cycles); the
re-lookup that applies row GM2 sends its Invs with a new read, which times out after that
action: the GetM is answered RSPH_ERR while its Inv-Acks are relayed. Expected: no INV_ACK
with the GetM's txnid after its RSPH_ERR, and a GetM of another line that reuses the txnid
at once completes only after its own sharer's Inv-Ack; the repaired directory serves the
line as DIR_I. The case and its checks: ehn_err_relay_paths.py. Both configurations
(edge-pair with its port 1 programmed MESI-class).
"""

import pyuvm

from dv.tests.top.ehn_err_relay_paths import ErrRelayPathsTest

SEED = 7491


@pyuvm.test()
class ErrRelayRelookMem(ErrRelayPathsTest):
    SEED = SEED
    CASE = "relook_mem"
    REGION = 0x6_4910_0000
