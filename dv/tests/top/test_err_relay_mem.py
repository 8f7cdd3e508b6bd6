"""err_relay_mem: a GetM answered RSPH_ERR by a memory timeout (HN_TMO_MEM 200, memory at 400
to 450 cycles) while one sharer holds its SNP link for 1,000 cycles; the requester then
reuses the txnid at once for a GetM of another line whose sharer's Inv is also held (1,800
cycles; in a configuration with two MESI-class ports the same sharer, its hold running).
Expected: no INV_ACK with the txnid between its RSPH_ERR and the next GetM, then exactly that
GetM's ack count of them, each after one of its sharers' Inv-Acks, and its COMP_ACK after
all of them (single-writer). The case and its checks: ehn_err_relay_mem.py.
"""

import pyuvm

from dv.tests.top.ehn_err_relay_mem import ErrRelayMemTest

SEED = 4931


@pyuvm.test()
class ErrRelayMem(ErrRelayMemTest):
    SEED = SEED
    REGION = 0x6_4930_0000
