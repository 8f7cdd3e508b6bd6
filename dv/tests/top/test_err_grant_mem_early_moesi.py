"""err_grant_mem_early_moesi: as err_grant_mem_moesi (the O owner's GetM, row GM6, MOESI,
keeps its GRANT M at a memory timeout of its speculative read while the GRANT waits behind the
owner's bounded hrsp stall), with HN_TMO_MEM = 1: the read is due 3 to 10 cycles after its AR,
so the timeout may come before the GetM's lookup has its action (doc/units/tracker.rst, Error
completion, the MEM kind before the action); the ports do not show which came first, and
either way the GRANT needs no line. MEM_TMO with the owner, MEM_RESP at the late R; the
owner's later PutM answered PUT_ACK with memory taking its line (HN_FLT_STATUS is MEM_TMO and
MEM_RESP only). Cases and checks are in ehn_err_grant.py (ErrGrantTest, KIND "mem-early").
Skipped where the configuration has one MESI-class port (edge-pair): the case needs the O
owner and a sharer.
"""

import pyuvm

from dv.tests.top.ehn_err_grant import ErrGrantTest, grant_skip

SEED = 4449
SKIP = grant_skip("err_grant_mem_early_moesi")


@pyuvm.test(skip=SKIP)
class ErrGrantMemEarlyMoesi(ErrGrantTest):
    SEED = SEED
    KIND = "mem-early"
    REGION = 0x6_5A30_0000
