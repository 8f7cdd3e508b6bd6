"""reg_bringup: the requirements' bring-up example over APB, every register read back.

First the reset values and the identification registers (HN_CFG_INFO0/1 from the
configuration's parameters), expected values from the register model read from the register
description; then exactly: HN_MODE.PROTO=MOESI; HN_PORTCFG5.CLASS=RC (edge-pair has ports 0
and 1 only, so there port 1); HN_TMO_SNP=4096; HN_TMO_REQ=65536; HN_FLT_EN=all;
HN_CTRL.EN=1; and each value read back. PROTO=MOESI is only programmed and read back.
"""

import pyuvm

from dv.env.ehn_bringup import PROTO, EhnBringup
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 1909


@pyuvm.test()
class RegBringup(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.proto = PROTO["MOESI"]

    async def bringup(self):
        pass

    async def body(self):
        b = EhnBringup(self.env)
        await b.identify()
        await b.reset_values()
        port = await b.requirements()
        self.logger.info(f"requirements' bring-up done, RC port programmed: {port}")
