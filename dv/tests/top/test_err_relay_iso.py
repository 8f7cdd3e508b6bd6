"""err_relay_iso: MESI, ports B and C in S of line L, memory slow for L; port A holds its RSP
link not ready for 200 cycles and sends a GetM of L; B and C answer their Invs at once (two
Inv-Acks relayed toward A); software writes HN_ISO bit A within the hold, so the isolation
answers the GetM RSPH_ERR; then A takes RSP. Expected on A's RSP link for the GetM's txnid:
exactly one RSPH_ERR, no INV_ACK after it, no DATA; after the release the home is idle and
HN_FLT_STATUS holds SNP_TMO only. The case and its checks: ehn_err_relay_iso.py. Needs three
MESI-class ports: skipped in edge-pair.
"""

import pyuvm

from dv.tests.top.ehn_err_relay_iso import ErrRelayIsoTest, skip

SEED = 4933


@pyuvm.test(skip=skip("err_relay_iso"))
class ErrRelayIso(ErrRelayIsoTest):
    SEED = SEED
    REGION = 0x6_4931_0000
