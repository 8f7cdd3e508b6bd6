"""err_relay_iso_pair: the two-port form of err_relay_iso in every configuration (edge-pair
with its port 1 programmed MESI-class; elsewhere the first two MESI-class ports, the others
idle). MESI, A and B in S of lines L0 and L, memory slow for L; A holds its RSP link not
ready for 200 cycles and sends a GetM of L0 (DATA from memory at once, B's Inv-Ack relayed:
the held link's first message) and then a GetM of L (one Inv-Ack relayed); software writes
HN_ISO bit A within the hold, so the isolation answers the GetM of L RSPH_ERR; then A takes
RSP. Expected on A's RSP link for the GetM of L's txnid: exactly one RSPH_ERR, no INV_ACK
after it, no DATA; the GetM of L0 gets its DATA and its one INV_ACK and completes. After the
release the home is idle and HN_FLT_STATUS holds SNP_TMO only. The case and its checks:
ehn_err_relay_iso.py.
"""

import pyuvm

from dv.tests.top.ehn_err_relay_iso import ErrRelayIsoTest

SEED = 4934


@pyuvm.test()
class ErrRelayIsoPair(ErrRelayIsoTest):
    SEED = SEED
    TWO_PORTS = True
    REGION = 0x6_4934_0000
