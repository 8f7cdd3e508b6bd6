"""tmo_holder_snp_mesif: directory mode MESIF (HN_MODE.PROTO = PROTO_MESIF).

A requester answered RSPH_ERR by a snoop timeout (a GetM, and a GetS that row GS8 would make
the forwarder, each forwarded to a silent owner; and a GetM whose owner software isolates while
the forward waits for it) is no holder of the line afterwards: once the owner is isolated,
reset and released, the requester's own read, a third port's and the released owner's are each
answered DATA, poisoned. Cases and checks are in ehn_tmo_holder.py (SnpTmoHolderTest). Skipped
where the configuration has one MESI-class port (edge-pair): the silent owner is that port, and
an RC requester is never recorded as a holder, so the case cannot be built there.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_tmo_holder import SnpTmoHolderTest, snp_skip

SEED = 3437
SKIP = snp_skip("tmo_holder_snp_mesif")


@pyuvm.test(skip=SKIP)
class TmoHolderSnpMesif(SnpTmoHolderTest):
    SEED = SEED
    PROTO = D.PROTO_MESIF
    VARIANTS = ("GetM", "GetS", "GetM-iso")
