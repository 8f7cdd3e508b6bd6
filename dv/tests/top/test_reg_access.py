"""reg_access: APB4 byte strobes and PSLVERR (doc/registers.rst).

Checks: a write with PSTRB 0b0101 to HN_TMO_MEM changes bytes 0 and 2 only; a read of an
unlisted address (0x00C, and HN_PORTCFGn for n = N_CCP) and a write to read-only HN_ID
and HN_STATUS complete with PSLVERR; HN_ID is unchanged afterwards.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 2010


@pyuvm.test()
class RegAccess(EhnBaseTest):
    SEED = SEED

    async def bringup(self):
        pass

    async def body(self):
        a = self.env.apb
        await a.write(D.HN_TMO_MEM, 0x12345678, strb=0b0101)
        exp = (D.HN_TMO_MEM_RST & 0xFF00FF00) | 0x00340078
        await a.expect(D.HN_TMO_MEM, exp, "HN_TMO_MEM after a PSTRB 0101 write")
        await a.read(0x00C, error_expected=True)
        await a.read(D.HN_PORTCFG0 + 4 * self.cfg.n_ccp, error_expected=True)
        await a.write(D.HN_ID, 0, error_expected=True)
        await a.write(D.HN_STATUS, 0, error_expected=True)
        await a.expect(D.HN_ID, D.HN_ID_VALUE, "HN_ID after a write")
