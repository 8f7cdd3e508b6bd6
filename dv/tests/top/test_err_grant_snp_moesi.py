"""err_grant_snp_moesi: the O owner's GetM (row GM6, MOESI) whose Inv to a sharer is never
answered keeps its GRANT M when the snoop timeout comes while the GRANT waits behind the
owner's bounded hrsp stall: the missing Inv-Ack is counted as given and relayed, and the GRANT
needs no line (doc/units/safety.rst, Timeouts; doc/units/tracker.rst, Error completion).
SNP_TMO is logged with the silent sharer, which is then isolated, reset and released
(doc/integration.rst, Interrupt and fault handling); the owner's later PutM of the line is
answered PUT_ACK with memory taking its line, and the released sharer reads that line
(HN_FLT_STATUS is SNP_TMO only). Cases and checks are in ehn_err_grant.py (ErrGrantTest, KIND
"snp"). Skipped where the configuration has one MESI-class port (edge-pair): the case needs
the O owner and a sharer.
"""

import pyuvm

from dv.tests.top.ehn_err_grant import ErrGrantTest, grant_skip

SEED = 4443
SKIP = grant_skip("err_grant_snp_moesi")


@pyuvm.test(skip=SKIP)
class ErrGrantSnpMoesi(ErrGrantTest):
    SEED = SEED
    KIND = "snp"
    REGION = 0x6_5A10_0000
