"""fwd_stray_same_port: the same-port variant of fwd_stray_other_port (FwdStrayTest in
dv/tests/top/ehn_fwd_stray.py, which gives the case and the checks): the silent port A owns
both lines, so the transaction that reuses the timed-out entry forwards to A again and its
Fwd-GetS of L2 queues behind the timed-out Fwd-GetS of L1 (same hid) on A's SNP link; A then
answers both in order, the late answer to L1's snoop first. No late answer may be counted
for the new transaction: reader 2 must get A's line of L2, never L1's, and the late answer
is reported CCP_ILLEGAL. No isolation here (ISO_AUTO off): A keeps taking snoops once it is
released. Readers: ports 2 and 3 with four MESI-class ports or more; else (edge-pair) the
I/O port.
"""

import pyuvm

from dv.tests.top.ehn_fwd_stray import FwdStrayTest

SEED = 5753


@pyuvm.test()
class FwdStraySamePort(FwdStrayTest):
    SEED = SEED
    SAME_PORT = True
    REGION = 0x6_2700_0000
