"""err_grant_snp_late_moesi: as err_grant_snp_moesi (the O owner's GetM, row GM6, MOESI, keeps
its GRANT M at the snoop timeout of a silent sharer's Inv while the GRANT waits behind the
owner's bounded hrsp stall), and the silent sharer then sends its INV_ACK late, after the
timeout and before the GRANT: the late answer is dropped and reported CCP_ILLEGAL with the
sharer (doc/units/safety.rst, Timeouts; doc/units/snoop.rst, Faults), and the owner is relayed
one Inv-Ack only. The sharer is isolated, reset and released (doc/integration.rst, Interrupt
and fault handling); the owner's PutM is answered PUT_ACK with memory taking its line
(HN_FLT_STATUS is SNP_TMO and CCP_ILLEGAL only). Cases and checks are in ehn_err_grant.py
(ErrGrantTest, KIND "snp-late"). Skipped where the configuration has one MESI-class port
(edge-pair): the case needs the O owner and a sharer.
"""

import pyuvm

from dv.tests.top.ehn_err_grant import ErrGrantTest, grant_skip

SEED = 4447
SKIP = grant_skip("err_grant_snp_late_moesi")


@pyuvm.test(skip=SKIP)
class ErrGrantSnpLateMoesi(ErrGrantTest):
    SEED = SEED
    KIND = "snp-late"
    REGION = 0x6_5A20_0000
