"""iso_getm_relay_rsp_stop: as iso_getm_relay, but from the HN_ISO write on the isolated
requester does not take its RSP link (a client that has stopped taking RSP). Expected: the
GetM's entry still closes (HN_STATUS.TRK_IDLE within the stop detection's bound and the
answers after the other sharer's INV_ACK), no RSPH_ERR follows its DATA, another port's GetM
with a relayed INV_ACK completes while the isolated requester still does not take RSP, and
after the release the home is idle. The case and its checks: ehn_iso_getm_relay.py. Needs three
MESI-class ports: skipped in edge-pair.
"""

import pyuvm

from dv.tests.top.ehn_iso_getm_relay import IsoGetmRelayTest, skip

SEED = 4523


@pyuvm.test(skip=skip("iso_getm_relay_rsp_stop"))
class IsoGetmRelayRspStop(IsoGetmRelayTest):
    SEED = SEED
    CASE = "stops"
    REGION = 0x6_4540_0000
