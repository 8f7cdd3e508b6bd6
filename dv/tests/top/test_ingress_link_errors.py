"""ingress_link_errors: every link error kind, one case each, on every coherent port, each
followed by normal traffic on that port and on the other ports.

Expected behaviour from doc/units/ingress.rst ("Parity and illegal messages", "Recovery",
"Write-data pairing") and doc/coherent_port.rst ("Retry and credit", "Error response",
"Write data"); the driver corrupts on purpose (a field's bit 0 flipped after its parity was
computed; test-only, never a design switch). HN_TMO_ING.PERIOD = P = 64 (the reset value
1024 where the register description has no HN_TMO_ING), so a wait for a partner is retired
2P to 3P cycles after it starts (plus the answer's way out). Cases:

- req_<field> for opcode, txnid, addr, aop, asize, crd and par of a raw GetS: one RSPH_ERR
  with the received txnid, flt_req_parity (CCP_PARITY).
- crsp_<field> for opcode, hid and par of a raw COMP_ACK to a victim entry no requester
  holds: dropped, flt_crsp_parity; nothing answered.
- cdat_<field>: a write-back whose WR_DATA has dpar (beat 1), cpar or poison (beat 0)
  flipped: kept and written poisoned with the data sent, flt_dat_parity.
- data_id: a write-back whose WR_DATA beat 0 has its id flipped (bad control parity, an
  untrusted id): its beat 1 differs from beat 0 and is dropped (flt_dat_illegal), the open
  line is abandoned by its bound and the request at the queue head is retired by its bound:
  one RSPH_ERR with the request's txnid 2P to 3P cycles after the REQ, CCP_TMO for the port,
  nothing written; the client keeps its line and writes it back again.
- txnid: a raw write-back (PutM; PutV on an RC port) with its txnid flipped and its WR_DATA
  with the true id: the request is paired by order with the line (no flt_dat_illegal, the
  line is no orphan), answered one RSPH_ERR with the received txnid after its data,
  flt_req_parity, nothing written.
- orphan: a raw WR_DATA line whose request never comes: released by the pairing bound and
  answered RSPH_ERR with its id 2P to 3P cycles after its last beat, CCP_TMO, nothing
  written.
- credit_bit: every port reads ceil(REQ_ENTRIES / N_CCP) + 4 fresh lines (at most 48) at
  once, answered by memory 400 cycles after AR (so that the entries stay taken and the pool
  fills, soc-cluster's 124 entries too), so that the port is retried; the port's first
  credited resend has its crd bit flipped: answered RSPH_ERR (its txnid, flt_req_parity)
  without using its credit, so one credit stays unused; it is reclaimed 2P to 3P cycles
  after the port's last credit use before the reclaim (CCP_TMO) and HN_CRD_STATUS bit n
  reads 0. The read that failed is read again; every other port's reads are checked
  against the shadow.

After each case: the normal traffic (a load, a store and a write-back on each of two lines
of each port, all ports at once) completes; HN_CRD_STATUS bit n (ing_crd_busy_o) reads 0;
HN_FLT_STATUS has the case's sources; then it is cleared. At the end: memory equals the
shadow, the raw messages' lines hold their initial pattern, no fault event pulsed that no
case expects, HN_CRD_STATUS is 0 and HN_STATUS.ING_IDLE is 1; the scoreboard's model checks
every grant and expects each of these answers (reference model, ingress recovery).
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC
from dv.tests.top.ehn_ingress_recovery import CCP_TMO, LINE, MSG_WINDOW, EhnIngressRecoveryTest

SEED = 3511
REQ_FLIPS = ("req_opcode", "req_txnid", "req_addr", "req_aop", "req_asize", "req_crd",
             "req_par")
CRSP_FLIPS = ("crsp_opcode", "crsp_hid", "crsp_par")
CDAT_FLIPS = ((1, "cdat_dpar"), (0, "cdat_cpar"), (0, "cdat_poison"))
CRD_SLACK = 200         # cycles past 3P for HN_CRD_STATUS to clear after a case
PAR = ("CCP_PARITY", SRC["CCP_PARITY"])
ILL = ("CCP_ILLEGAL", SRC["CCP_ILLEGAL"])
TMO = ("CCP_TMO", CCP_TMO)
FRESH_REGION = 0x5_c000_0000
BURST_MARGIN = 4        # reads per port beyond its share of the request entries
MAX_BURST = 48          # reads per port at most (txnids 56 to 63 are the test's)
BURST_LATENCY = 400     # memory read latency of the credit_bit bursts, cycles


@pyuvm.test()
class IngressLinkErrors(EhnIngressRecoveryTest):
    SEED = SEED

    async def body(self):
        await self.cycles(2 * self.cfg.sf_sets + 200)
        if not await self.setup():
            return
        await self.regs.clear_all()
        self.next_fresh = 0
        self.req_entries = self.cfg.trk_depth - max(2, self.cfg.trk_depth // 32)
        for p in range(self.cfg.n_ccp):
            cases = [(f"req_{f[4:]}", self.req_flip, (f,)) for f in REQ_FLIPS]
            cases += [(f"crsp_{f[5:]}", self.crsp_flip, (f,)) for f in CRSP_FLIPS]
            cases += [(f"cdat_{f[5:]}", self.cdat_flip, (b, f)) for b, f in CDAT_FLIPS]
            cases += [("data_id", self.data_id, ()), ("txnid", self.corrupt_txnid, ()),
                      ("orphan", self.orphan, ()), ("credit_bit", self.credit_bit, ())]
            for name, fn, args in cases:
                self.logger.info(f"port {p}: case {name} at cycle {self.now()}")
                sources = await fn(p, *args)
                await self.both_ports_traffic(p, name)
                await self.crd_clear(p, 3 * self.period + CRD_SLACK, f"after {name}")
                await self.check_status(sources, f"port {p} {name}")
        await self.finish()

    def fresh(self, n):
        out = [FRESH_REGION + (self.next_fresh + k) * LINE for k in range(n)]
        self.next_fresh += n
        return out

    # -- REQ, crsp and cdat parity ------------------------------------------------------
    async def req_flip(self, port, flip):
        txnid = self.take_txnid(port)
        t0 = self.now()
        self.env.ccp[port].driver.send_raw_req(D.REQ_GETS, txnid, self.inj_line(port),
                                               flip=flip)
        got = txnid ^ 1 if flip == "req_txnid" else txnid
        m = await self.handshake(port, "req", t0, bad_par=True)
        if not self.check(m is not None, f"port {port}: GetS with {flip} flipped not taken"):
            return [PAR]
        await self.raw_answer(port, got, f"GetS with {flip} flipped")
        await self.expect_fault(m.cycle, m.cycle + MSG_WINDOW, "flt_req_parity_o", port,
                                f"GetS with {flip} flipped")
        return [PAR]

    async def crsp_flip(self, port, flip):
        t0 = self.now()
        self.env.ccp[port].driver.send_raw_crsp(D.RSPC_COMP_ACK, self.cfg.trk_depth - 1,
                                                flip=flip)
        m = await self.handshake(port, "crsp", t0, bad_par=True)
        if not self.check(m is not None, f"port {port}: COMP_ACK with {flip} not taken"):
            return [PAR]
        await self.expect_fault(m.cycle, m.cycle + MSG_WINDOW, "flt_crsp_parity_o", port,
                                f"COMP_ACK with {flip} flipped")
        return [PAR]

    async def cdat_flip(self, port, beat, field):
        line = self.fresh(1)[0]
        await self.store(port, line)
        self.env.ccp[port].driver.corrupt("cdat", D.DATC_WR_DATA, field, beat=beat)
        t0 = self.now()
        await self.give_up(port, line)
        m = await self.handshake(port, "cdat", t0, bad_par=True)
        if not self.check(m is not None, f"port {port}: WR_DATA with {field} not taken"):
            return [PAR]
        await self.expect_fault(m.cycle - 1, m.cycle + MSG_WINDOW, "flt_dat_parity_o", port,
                                f"WR_DATA with {field} flipped in beat {beat}")
        for _ in range(100):
            if self.written_poisoned(line):
                break
            await self.cycles(10)
        self.check(self.written_poisoned(line), f"port {port}: the write-back with {field} "
                                                f"flipped did not reach memory poisoned")
        return [PAR]

    # -- a corrupt data id ----------------------------------------------------------------
    async def data_id(self, port):
        cache = self.env.ccp[port].cache
        line = self.fresh(1)[0]
        await self.store(port, line)
        before = self.env.store.line(line)
        cache.expect_err = lambda ln: ln == line
        self.env.ccp[port].driver.corrupt("cdat", D.DATC_WR_DATA, "cdat_id", beat=0)
        t0 = self.now()
        n_err = len(cache.err_answers)
        await self.give_up(port, line)
        cache.expect_err = lambda ln: False
        what = "write-back with WR_DATA beat 0's id flipped"
        errs = [e for e in cache.err_answers[n_err:] if e[1] == line]
        put = [m for m in self.env.msg_log.find(port=port, link="req", since=t0)
               if m.addr == line]
        dat = self.env.msg_log.find(port=port, link="cdat", since=t0, bad_par=True)
        if not self.check(len(errs) == 1 and put and dat,
                          f"port {port} {what}: expected one RSPH_ERR (got {errs}), the "
                          f"request and its line on the links"):
            return [PAR, ILL, TMO]
        c_req, c_err, c_dat = put[0].cycle, errs[0][2], dat[0].cycle
        lo, hi = self.bound()
        self.check(c_req + lo <= c_err <= c_req + hi,
                   f"port {port} {what}: RSPH_ERR {c_err - c_req} cycles after the REQ, the "
                   f"head bound puts it {lo} to {hi} after")
        self.check(self.env.store.line(line) == before,
                   f"port {port} {what}: memory written for a request answered RSPH_ERR")
        await self.expect_fault(c_dat - 1, c_dat + MSG_WINDOW, "flt_dat_parity_o", port, what)
        await self.expect_fault(c_dat - 1, c_dat + MSG_WINDOW, "flt_dat_illegal_o", port,
                                f"{what} (beat 1's id differs from beat 0's)")
        await self.expect_fault(c_dat, c_req + hi, "ing_flt_tmo_o", port, what)
        return [PAR, ILL, TMO]

    # -- a corrupt txnid --------------------------------------------------------------------
    async def corrupt_txnid(self, port):
        drv = self.env.ccp[port].driver
        opcode = D.REQ_PUTV if self.env.ccp[port].cache.rc else D.REQ_PUTM
        txnid = self.take_txnid(port)
        t0 = self.now()
        drv.send_raw_req(opcode, txnid, self.inj_line(port), flip="req_txnid")
        drv.send_raw_line(D.DATC_WR_DATA, txnid, bytes(range(LINE)))
        what = f"write-back (opcode {opcode}) with its txnid flipped"
        m = await self.handshake(port, "req", t0, bad_par=True)
        if not self.check(m is not None, f"port {port}: {what}: not taken"):
            return [PAR]
        await self.raw_answer(port, txnid ^ 1, what)
        await self.expect_fault(m.cycle, m.cycle + MSG_WINDOW, "flt_req_parity_o", port, what)
        return [PAR]

    # -- an orphan line ---------------------------------------------------------------------
    async def orphan(self, port):
        txnid = self.take_txnid(port)
        self.next_inj[port] += 1
        t0 = self.now()
        self.env.ccp[port].driver.send_raw_line(D.DATC_WR_DATA, txnid, bytes(range(LINE)))
        what = "WR_DATA line with no request"
        m = await self.handshake(port, "cdat", t0, raw_id=txnid)
        if not self.check(m is not None, f"port {port}: {what}: not taken"):
            return [TMO]
        lo, hi = self.bound()
        await self.raw_answer(port, txnid, what, m.cycle + lo, m.cycle + hi,
                              settle=hi - lo + 16)
        await self.expect_fault(m.cycle + lo - MSG_WINDOW, m.cycle + hi, "ing_flt_tmo_o",
                                port, what)
        return [TMO]

    # -- a corrupted credit bit ----------------------------------------------------------------
    async def credit_bit(self, port):
        cache = self.env.ccp[port].cache
        drv = self.env.ccp[port].driver
        n = self.cfg.n_ccp
        per = min(MAX_BURST, -(-self.req_entries // n) + BURST_MARGIN)
        bursts = {q: self.fresh(per) for q in range(n)}
        lines = bursts[port]
        # the burst's reads are answered BURST_LATENCY cycles after AR (under HN_TMO_MEM and
        # under the ingress's 511-cycle stall timer), so their entries stay taken until
        # every port's burst is in: one admission per cycle against the memory agent's
        # 100-cycle default frees entries before a pool of more than about 100 (soc-cluster:
        # 124) is full, and the port would meet no RETRY
        every = [ln for lns in bursts.values() for ln in lns]
        for m in self.env.mem:
            m.slow_reads(min(every), max(every) + LINE, BURST_LATENCY)
        batch = set(lines)
        cache.expect_err = lambda ln: ln in batch
        drv.corrupt_resend("req_crd")
        r0, n_err, t0 = cache.retry.retries, len(cache.err_answers), self.now()
        tasks = [cocotb.start_soon(self.env.ccp[q].cache.read(ln))
                 for q, lns in bursts.items() for ln in lns]
        for t in tasks:
            await t
        cache.expect_err = lambda ln: False
        what = "credited resend with its crd bit flipped"
        drv.resend_flip = None
        if not self.check(cache.retry.retries > r0, f"port {port} {what}: {len(lines)} reads "
                                                    f"at once met no RETRY: nothing to test"):
            return [PAR, TMO]
        failed = [e[1] for e in cache.err_answers[n_err:]]
        bad = self.env.msg_log.find(port=port, link="req", since=t0, bad_par=True)
        self.check(len(failed) == 1 and len(bad) == 1,
                   f"port {port} {what}: expected one resend with bad parity answered "
                   f"RSPH_ERR, got {len(bad)} bad resends and RSPH_ERR for {failed}")
        if bad:
            await self.expect_fault(bad[0].cycle, bad[0].cycle + MSG_WINDOW,
                                    "flt_req_parity_o", port, what)
        for q, lns in bursts.items():
            for ln in lns:
                if q != port or ln not in failed:
                    await self.check_read(q, ln)
        used = [m.cycle for m in self.env.msg_log.find(port=port, link="req", since=t0, crd=1)
                if not m.bad_par]
        lo, hi = self.bound()
        c_last = self.reclaim_base(port, bad[0].cycle if bad else t0, sorted(used), lo, hi)
        hits = await self.expect_fault(c_last + lo - MSG_WINDOW, c_last + hi, "ing_flt_tmo_o",
                                       port, f"{what}: the unused credit reclaimed")
        self.logger.info(f"port {port} {what}: last credit use at {c_last}, reclaim at {hits}")
        if await self.crd_clear(port, 3 * self.period + CRD_SLACK, what) is not None:
            self.env.scoreboard.model.ingress.credits_cleared(port)
        for ln in failed:
            await self.load(port, ln)
        for q, lns in bursts.items():
            for ln in lns:
                await self.give_up(q, ln)
        return [PAR, TMO]

    def reclaim_base(self, port, start, used, lo, hi):
        """The credit use the unused credit's reclaim counts from. The credit age is cleared
        by every credit use (doc/units/ingress.rst, Recovery), so the reclaim comes 2P to 3P
        after the last use before it: the first use (from the flipped resend on) not followed
        by another within 2P. Credits the port is granted after the reclaim are used after
        it (the port is no credit candidate while it reclaims); a next use 2P to 3P after one
        may come before or after the reclaim, and the reclaim seen decides."""
        points = [start] + [c for c in used if c > start]
        for i, c in enumerate(points):
            if i == len(points) - 1 or points[i + 1] - c > hi:
                return c
            if points[i + 1] - c > lo and any(
                    nm == "ing_flt_tmo_o" and v == 1 << port and c + lo - MSG_WINDOW <= t <= c + hi
                    for t, nm, v in self.faults):
                return c
        return points[-1]

    async def check_read(self, port, line):
        """The batch read's line against the shadow (the client holds it now)."""
        data = self.env.ccp[port].cache.line_data(line)
        if self.env.ccp[port].cache.rc and data is None:
            return                      # an RC client may have dropped it (acquire)
        exp = bytes(self.value(line))
        self.check(data == exp, f"port {port} read of {line:#x}: "
                                f"{None if data is None else data.hex()} expected {exp.hex()}")
