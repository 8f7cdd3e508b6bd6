"""reg_access: APB4 byte strobes and PSLVERR (doc/registers.rst).

Checks: a write with PSTRB 0b0101 to HN_TMO_MEM changes bytes 0 and 2 only; a read of an
unlisted address (0x00C, and HN_PORTCFGn for n = N_CCP) and a write to read-only HN_ID
and HN_STATUS complete with PSLVERR; HN_ID is unchanged afterwards. Addresses and reset
values come from the register model read from the register description.
"""

import pyuvm

from dv.env.ehn_regmodel import MAP
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 2010


@pyuvm.test()
class RegAccess(EhnBaseTest):
    SEED = SEED

    async def bringup(self):
        pass

    async def body(self):
        a = self.env.apb
        tmo_mem = MAP.addr("HN_TMO_MEM")
        hn_id = MAP.addr("HN_ID")
        await a.write(tmo_mem, 0x12345678, strb=0b0101)
        exp = (MAP.field("HN_TMO_MEM", "CYCLES").reset & 0xFF00FF00) | 0x00340078
        await a.expect(tmo_mem, exp, "HN_TMO_MEM after a PSTRB 0101 write")
        await a.read(0x00C, error_expected=True)
        await a.read(MAP.addr("HN_PORTCFG0") + 4 * self.cfg.n_ccp, error_expected=True)
        await a.write(hn_id, 0, error_expected=True)
        await a.write(MAP.addr("HN_STATUS"), 0, error_expected=True)
        await a.expect(hn_id, MAP.field("HN_ID", "VALUE").reset, "HN_ID after a write")
