"""err_relay_iso: MESI, memory slow for line L; port A holds its RSP link not ready for 200
cycles and sends a GetM of L, whose Invs its sharers answer at once (their Inv-Acks relayed
toward A); software writes HN_ISO bit A within the hold, so the isolation answers the GetM
RSPH_ERR; then A takes RSP. Three MESI-class ports: B and C in S of L, two Inv-Acks relayed.
Two (edge-pair, its port 1 programmed MESI-class): A and B in S of L0 and L; A's GetM of L0
(DATA from memory at once, B's Inv-Ack relayed) goes first, so that the held link's first
message is a relayed INV_ACK, and then the GetM of L with one Inv-Ack relayed. Expected on
A's RSP link for the GetM of L's txnid: exactly one RSPH_ERR, no INV_ACK after it, no DATA;
two ports: the GetM of L0 gets its DATA and its one INV_ACK and completes. After the release
the home is idle and HN_FLT_STATUS holds SNP_TMO only. The case and its checks:
ehn_err_relay_iso.py (err_relay_iso_pair: the two-port form in every configuration).
"""

import pyuvm

from dv.tests.top.ehn_err_relay_iso import ErrRelayIsoTest

SEED = 4933


@pyuvm.test()
class ErrRelayIso(ErrRelayIsoTest):
    SEED = SEED
    REGION = 0x6_4931_0000
