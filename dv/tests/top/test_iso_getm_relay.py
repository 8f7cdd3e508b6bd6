"""iso_getm_relay: a GetM answered DATA M with ack count 2 whose requester is isolated by
software after the first relayed INV_ACK, while the other sharer's SNP link is held for 400
cycles; the requester keeps taking RSP. Expected: the second INV_ACK is relayed to it, the
GetM completes (COMP_ACK sent) with exactly one DATA and no RSPH_ERR, and after the release
the home is idle. The case and its checks: ehn_iso_getm_relay.py. Needs three MESI-class
ports: skipped in edge-pair.
"""

import pyuvm

from dv.tests.top.ehn_iso_getm_relay import IsoGetmRelayTest, skip

SEED = 4521


@pyuvm.test(skip=skip("iso_getm_relay"))
class IsoGetmRelay(IsoGetmRelayTest):
    SEED = SEED
    CASE = "takes"
    REGION = 0x6_4530_0000
