"""Helpers of the tests that count the answers a port gets around its isolation
(iso_release_mesif_fwd, iso_rsp_burst).

- mesi_ports(config): the MESI-class ports of a shipped configuration (CCP_RC_MASK clear), for
  a test's skip decision at import time.
- IsoAnswerTest: EhnBaseTest with wait_done(tasks, cycles), which waits until every task is
  done or the cycles have passed and returns the tasks still running; a test that finds one
  sets hung (after failing its check), and the drain is then left out: it would wait for the
  unanswered request until the watchdog.
"""

from dv.env.ehn_tb_cfg import read_config
from dv.tests.top.ehn_base_test import EhnBaseTest

POLL = 10       # cycles between polls of the tasks


def mesi_ports(name):
    p = read_config(name)
    mask = p.get("CCP_RC_MASK", 0)
    return [k for k in range(p["N_CCP"]) if not (mask >> k) & 1]


class IsoAnswerTest(EhnBaseTest):
    hung = False

    async def drain(self, check_idle=True):
        """Left out once a request was found unanswered (that check has failed the test)."""
        if not self.hung:
            await super().drain(check_idle)

    async def wait_done(self, tasks, cycles):
        for _ in range(cycles // POLL):
            if all(t.done() for t in tasks):
                break
            await self.cycles(POLL)
        return [t for t in tasks if not t.done()]
