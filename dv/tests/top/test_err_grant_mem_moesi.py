"""err_grant_mem_moesi: the O owner's GetM (row GM6, MOESI) whose speculative memory read times
out while its GRANT waits behind the owner's bounded hrsp stall keeps its GRANT M: the read's
line was never needed (doc/units/tracker.rst, Error completion). MEM_TMO is logged with the
owner and the late R is reported MEM_RESP; the sharer's Inv-Ack is relayed, the GetM completes
with COMP_ACK, and the owner's later PutM of the line is answered PUT_ACK with memory taking its
line (no CCP_ILLEGAL: HN_FLT_STATUS is MEM_TMO and MEM_RESP only). Cases and checks are in
ehn_err_grant.py (ErrGrantTest, KIND "mem"). Skipped where the configuration has one MESI-class
port (edge-pair): the case needs the O owner and a sharer.
"""

import pyuvm

from dv.tests.top.ehn_err_grant import ErrGrantTest, grant_skip

SEED = 4441
SKIP = grant_skip("err_grant_mem_moesi")


@pyuvm.test(skip=SKIP)
class ErrGrantMemMoesi(ErrGrantTest):
    SEED = SEED
    KIND = "mem"
    REGION = 0x6_5A00_0000
