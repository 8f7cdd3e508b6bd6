"""err_relay_grant_iso: in MOESI, an O owner's GetM (row GM6: GRANT M with an ack count) whose
GRANT waits behind its own PUT_ACKs on its held RSP link while the first sharer's Inv-Ack is
relayed, when software isolates the requester: the pending GRANT becomes RSPH_ERR; a second sharer,
where there is one (not in edge-pair), answers its Inv only after that. Expected: every INV_ACK of
the txnid before its RSPH_ERR, none after it; after the release the line, recalled from the isolated
owner, is served poisoned as DIR_I. The case and its checks: ehn_err_relay_paths.py. Both
configurations (edge-pair with its port 1 programmed MESI-class).
"""

import pyuvm

from dv.tests.top.ehn_err_relay_paths import ErrRelayPathsTest

SEED = 7494


@pyuvm.test()
class ErrRelayGrantIso(ErrRelayPathsTest):
    SEED = SEED
    CASE = "grant_iso"
    REGION = 0x6_4940_0000
