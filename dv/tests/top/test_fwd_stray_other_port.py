"""fwd_stray_other_port: a late forwarded line of a timed-out port is not taken as the data of
the transaction that reuses its tracker entry and forwards to another port (FwdStrayTest in
dv/tests/top/ehn_fwd_stray.py, which gives the case and the checks).

Here the silent port A is the first MESI-class port, the owner of L2 the second (port B,
which holds its SNP link HOLD_B cycles), with HN_CTRL.ISO_AUTO and SNP_TMO in HN_FLT_FATAL,
so A is isolated by its snoop timeout (doc/units/safety.rst, Fault collector and Port
isolation; the snoops queued for A are still offered). Readers: ports 2 and 3 with four
MESI-class ports or more; else (edge-pair) the I/O port, with port 1 programmed MESI-class
(HN_PORTCFG1.CLASS; CCP_RC_MASK is only its reset value). Expected: A's line dropped as a
stray and reported CCP_ILLEGAL, reader 2 gets B's line of L2. A leaves isolation at the end
as the safety page says (client reset, sweep, HN_ISO_CLR).
"""

import pyuvm

from dv.tests.top.ehn_fwd_stray import FwdStrayTest

SEED = 5751


@pyuvm.test()
class FwdStrayOtherPort(FwdStrayTest):
    SEED = SEED
    ISO_AUTO = True
    REGION = 0x6_2600_0000
