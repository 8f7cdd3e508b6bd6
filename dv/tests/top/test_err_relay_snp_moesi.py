"""err_relay_snp_moesi: MOESI, HN_TMO_SNP 256. A GetM of a line held in O by a silent owner and
in S by two sharers (row GM7: Fwd-GetM to the owner, Inv to the sharers) whose requester
holds its RSP link not ready for 700 cycles: the sharers' two Inv-Acks are relayed toward it
and the forward's snoop timeout answers the GetM RSPH_ERR while the link is held. Expected
on the requester's RSP link for the txnid: exactly one RSPH_ERR, every INV_ACK before it and
none after it (doc/coherent_port.rst, Error response, ordering rule 10), no DATA; SNP_TMO
logged with the silent owner and the line, the owner's line written to memory poisoned; after
the owner's isolation and release the requester's read is served from memory with grant E
and no snoop (doc/protocol.rst, Error completion repair: DIR_I), and the home is idle. The
case and its checks: ehn_err_relay_snp.py. Needs four MESI-class ports: skipped in edge-pair.
"""

import pyuvm

from dv.tests.top.ehn_err_relay_snp import ErrRelaySnpTest, skip

SEED = 4953


@pyuvm.test(skip=skip("err_relay_snp_moesi"))
class ErrRelaySnpMoesi(ErrRelaySnpTest):
    SEED = SEED
    REGION = 0x6_4930_0000
