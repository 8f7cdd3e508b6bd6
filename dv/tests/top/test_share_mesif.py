"""share_mesif: random loads, stores and replacements from every coherent port on one small
shared pool of lines in MESIF (HN_MODE.PROTO = PROTO_MESIF), with random backpressure on every
link (client valid gaps and ready, SNP ready included, memory channels).

Every port reads and writes every pool line (ehn_share_traffic.py: per-port slices of each
line, values named by port and sequence number), so lines move between owners and sharers
through Fwd-GetS, Fwd-GetM, Inv and relayed INV_ACKs; in edge-pair the RC port's GetV and
PutV snoop the MESI owner. Checked: every load against the test's own values, memory after
a final flush, and every message by the scoreboard.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_share_traffic import EhnShareTest

SEED = 2113


@pyuvm.test()
class ShareMesif(EhnShareTest):
    SEED = SEED
    PROTO = D.PROTO_MESIF
