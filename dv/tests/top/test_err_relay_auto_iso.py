"""err_relay_auto_iso: a GetM whose DATA waits for a slow memory, with its sharers' Inv-Acks
relayed into the requester's held RSP queue, when a REQ with bad parity from the requester isolates
its port automatically (HN_CTRL.ISO_AUTO, CCP_PARITY fatal) and the isolation answers the GetM
RSPH_ERR; a third sharer, where there is one (not in edge-pair), answers its Inv only after that.
Expected: every INV_ACK of the txnid before its RSPH_ERR, none after it; after the release the line,
recalled from the isolated owner, is served poisoned as DIR_I. The case and its checks:
ehn_err_relay_paths.py. Both configurations (edge-pair with its port 1 programmed MESI-class).
"""

import pyuvm

from dv.tests.top.ehn_err_relay_paths import ErrRelayPathsTest

SEED = 7492


@pyuvm.test()
class ErrRelayAutoIso(ErrRelayPathsTest):
    SEED = SEED
    CASE = "auto_iso"
    REGION = 0x6_4920_0000
