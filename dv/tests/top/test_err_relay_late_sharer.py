"""err_relay_late_sharer: in MOESI, a GetM of a line whose O owner and one of two sharers are
silent: the snoop timeout counts the silent sharer's Inv-Ack as given and answers the GetM
RSPH_ERR; the requester reuses the txnid at once for a GetM of another line (GRANT with ack
count 1, its sharer's SNP link held) and the silent sharer then sends its Inv-Ack late.
Expected: the late Inv-Ack is not relayed (CCP_ILLEGAL), no INV_ACK of the txnid after the
RSPH_ERR, the second GetM completes after its own sharer's Inv-Ack. The case and its checks:
ehn_err_relay_paths.py. Needs four MESI-class ports: skipped in edge-pair.
"""

import pyuvm

from dv.tests.top.ehn_err_relay_paths import ErrRelayPathsTest, skip_late_sharer

SEED = 7493


@pyuvm.test(skip=skip_late_sharer("err_relay_late_sharer"))
class ErrRelayLateSharer(ErrRelayPathsTest):
    SEED = SEED
    CASE = "late_sharer"
    REGION = 0x6_4930_0000
