"""ingress_client_reset: a client resets without the home's reset after RETRY, with credits
outstanding; its credits are reclaimed within the window and the other port's rate holds.

Expected behaviour from doc/units/ingress.rst ("Recovery": time base, unused credits, port
clear) and doc/coherent_port.rst ("Retry and credit": the credit window, a reset client;
"Error response"): with HN_TMO_ING.PERIOD = P = 256, a port that holds credits and uses none
has them reclaimed between 2P and 3P cycles after its credit age was cleared (here: its first
CREDIT, as the client never resends), each reclaim pulsing CCP_TMO for the port; its retried
requests are then credited anew and those credits reclaimed in turn, so its accounting is
back at zero within 64 / CRD_OUT_MAX windows (HN_CRD_STATUS bit n reads 0); a port at its
credit cap or reclaiming is no live waiter, so it does not hold off the other port's pool
admissions.

The reset client is the RC port (its GetV lines are not tracked, so its reset leaves no
directory state behind), the other port the MESI-class one. Sequence:

1. The MESI-class port runs a closed loop (THREADS threads, each a load and the line's
   PutE on two lines of its own); its completions over WINDOW cycles are the baseline.
2. The RC client holds its credited resends (CcpRetry.hold) and reads BURST fresh lines at
   once: the pool is taken, so it is retried and granted credits it keeps unused. Once it
   has at least one RETRY and one credit and no admitted request left unanswered, it
   resets (CcpClientCache.client_reset): its retried requests and credits are forgotten.
3. Checks: a CCP_TMO pulse for the port no earlier than 2P and no later than 3P (+ slack)
   after its first CREDIT; HN_CRD_STATUS bit n at 0 within 64 / CRD_OUT_MAX windows of the
   reset (ing_crd_busy_o); HN_FLT_STATUS has CCP_TMO. The MESI-class port's completions per
   cycle from the reset until the accounting is back at zero (at least WINDOW cycles)
   against the baseline: ``METRIC client_reset_rate_ratio`` with the port-independence aim
   of the test plan's stalled_client (0.9; the pages give no aim of their own); its rate
   over WINDOW cycles after that is logged.
4. The RC client then reads and writes lines of its own again: all complete. (The page has
   software clear the port, by isolation or HN_PORTRST, before a reset client sends again;
   here the window has already brought the port's accounting to zero, which is what the
   test checks. The soft reset is not exercised: HN_PORTRST is in no register description
   yet.)

At the end every data check of the base (memory against the shadow), no fault event but the
reclaims' and HN_CRD_STATUS 0 and HN_STATUS.ING_IDLE 1.
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_ingress_recovery import (BOUND_SLACK, CCP_TMO, LINE, MSG_WINDOW,
                                               EhnIngressRecoveryTest)

SEED = 3521
THREADS = 12
BURST = 8
WINDOW = 2000
RATIO_TARGET = 0.9
CRD_OUT_MAX = 4
RESET_WAIT = 6000           # cycles to reach the reset condition
WORK_REGION = 0x5_e000_0000


@pyuvm.test()
class IngressClientReset(EhnIngressRecoveryTest):
    SEED = SEED
    PERIOD = 256        # a window (512 to 768 cycles) longer than a read's round trip
    # (the reset value 1024 where the register description has no HN_TMO_ING)

    async def body(self):
        await self.cycles(2 * self.cfg.sf_sets + 200)
        if not await self.setup():
            return
        await self.regs.clear_all()
        rc = [p for p in range(self.cfg.n_ccp) if self.cfg.port_rc(p)]
        mesi = [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]
        if not self.check(rc and mesi, "the test needs an RC port and a MESI-class port"):
            return
        self.victim, self.other = rc[0], mesi[0]
        self.next_line = 0
        self.stop = False
        work = [cocotb.start_soon(self.work(self.other, self.lines(2)))
                for _ in range(THREADS)]
        await self.cycles(500)
        base = await self.rate()
        self.logger.info(f"baseline: port {self.other} {base:.4f} completions/cycle")
        ratio = await self.reset_by_window(base)
        await self.victim_traffic("after the window's reclaim")
        self.stop = True
        for t in work:
            await t
        self.metric("client_reset_rate_ratio", round(ratio, 3), "ratio", ">=", RATIO_TARGET)
        self.check(ratio >= RATIO_TARGET, f"port {self.other}'s rate after port "
                                          f"{self.victim}'s client reset: {ratio:.3f} of its "
                                          f"baseline, below {RATIO_TARGET}")
        await self.finish()

    # -- the other port's closed loop -----------------------------------------------------
    def lines(self, n):
        """n lines, each in a snoop-filter set of its own."""
        out = [WORK_REGION + (self.next_line + k) * LINE for k in range(n)]
        self.next_line += n
        if self.next_line > self.cfg.sf_sets:
            raise ValueError("more lines than the snoop filter has sets")
        return out

    async def work(self, port, lines):
        k = 0
        while not self.stop:
            line = lines[k % len(lines)]
            await self.load(port, line)
            await self.give_up(port, line)
            k += 1

    async def rate(self):
        cache = self.env.ccp[self.other].cache
        c0 = cache.completed
        await self.cycles(WINDOW)
        return (cache.completed - c0) / WINDOW

    # -- the reset client -------------------------------------------------------------------
    async def retried_and_reset(self, what):
        """Step 2: the burst, held credits, the client's reset. Returns (cycle of the reset,
        cycle of the first CREDIT after the burst) or None."""
        v = self.victim
        cache = self.env.ccp[v].cache
        retry = cache.retry
        retry.hold(True)
        t0 = self.now()
        r0 = retry.retries
        for line in self.lines(BURST):
            cocotb.start_soon(cache.read(line))
        for _ in range(RESET_WAIT):
            await self.cycles(1)
            in_flight = [t for t in cache.txns.values() if not getattr(t, "retried", False)
                         and t not in retry.resend_q]
            if retry.retries > r0 and retry.held_credits() and not in_flight and \
                    not self.env.ccp[v].driver.busy():
                break
        else:
            self.check(False, f"port {v} {what}: no cycle with a RETRY, a credit held and no "
                              f"request in flight within {RESET_WAIT} cycles (retries "
                              f"{retry.retries - r0}, credits held {retry.held_credits()})")
            retry.hold(False)
            return None
        held, waiting = retry.held_credits(), retry.waiting_count()
        links = cache.client_reset()
        self.reserve_raw_ids(cache)
        t_reset = self.now()
        self.check(not links, f"port {v}: links {links} still offering at the client reset")
        credits = self.env.msg_log.find(port=v, link="hrsp", since=t0,
                                        opcode=D.RSPH_CREDIT)
        self.logger.info(f"port {v} {what}: client reset at {t_reset} with {held} credits held "
                         f"and {waiting} retried requests waiting")
        return t_reset, credits[0].cycle

    async def reset_by_window(self, base):
        v = self.victim
        what = "client reset without a soft reset"
        got = await self.retried_and_reset(what)
        if got is None:
            return 0.0
        t_reset, t_crd = got
        cache = self.env.ccp[self.other].cache
        c0 = cache.completed
        lo, hi = self.bound()
        hits = await self.expect_fault(t_crd + lo - MSG_WINDOW, t_crd + hi, "ing_flt_tmo_o", v,
                                       f"{what}: the first reclaim")
        self.logger.info(f"port {v}: first CREDIT at {t_crd}, reclaims at {hits}")
        limit = (64 // CRD_OUT_MAX) * (3 * self.period + BOUND_SLACK)
        t_clear = await self.crd_clear(v, limit, f"{what}: accounting back at zero")
        if t_clear is not None:
            self.env.scoreboard.model.ingress.credits_cleared(v)
            self.logger.info(f"port {v}: HN_CRD_STATUS bit clear {t_clear - t_reset} cycles "
                             f"after the client reset")
        # every reclaim of the port until its bit read 0 is expected
        self.expected.append((t_reset, self.now(), "ing_flt_tmo_o", v))
        if self.now() - t_reset < WINDOW:
            await self.cycles(WINDOW - (self.now() - t_reset))
        rate = (cache.completed - c0) / (self.now() - t_reset)
        after = await self.rate()
        self.logger.info(f"port {self.other} after the accounting is back at zero: "
                         f"{after:.4f} completions/cycle, "
                         f"{after / base if base else 0.0:.3f} of the baseline")
        await self.check_status([("CCP_TMO", CCP_TMO)], f"port {v} {what}")
        self.logger.info(f"port {self.other} from the reset until port {v}'s accounting is "
                         f"back at zero (at least {WINDOW} cycles): {rate:.4f} completions/cycle, "
                         f"{rate / base if base else 0.0:.3f} of the baseline")
        return rate / base if base else 0.0

    async def victim_traffic(self, what):
        cache = self.env.ccp[self.victim].cache
        cache.retry.hold(False)
        await self.normal_traffic(self.victim, what)
