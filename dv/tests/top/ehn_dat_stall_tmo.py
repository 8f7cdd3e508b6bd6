"""Memory timeouts of requests whose memory has answered while their line waits for a client's
bounded stall (dat_stall_mem_tmo, dat_stall_mem_tmo_getv, atomic_dat_stall_mem_tmo,
atomic_snp_stall_mem_tmo).

Specification: doc/registers.rst, HN_TMO_MEM: core cycles from AR or AW to the last R beat or
B; doc/integration.rst, fault sources: MEM_TMO, memory did not answer in HN_TMO_MEM, the
requester got RSPH_ERR; doc/units/safety.rst, Timeouts (the memory timer starts at the
entry's AR or write intake and stops at the read or write done; detection bound); doc/
coherent_port.rst, ordering rule 3 (a client may stall hdat for a bounded time) and rule 9
(every request is answered exactly once). So a read that memory answered within HN_TMO_MEM is
no memory timeout, however long its line then waits for the requester's DAT link: it is
answered with its DATA and raises no fault source.

DatStallTmoTest, for the test files that subclass it (KIND), in MESI, on port P (the first
MESI-class port; for "getv" the first release-consistency port, the last port programmed RC
where the configuration has none): every memory agent answers reads in MEM_LAT to MEM_LAT +
MEM_SPREAD cycles (10 to 30) and B in its default time; HN_TMO_MEM = TMO_MEM (300: due 302 to
346 cycles after the AR). P's client holds its DAT link not ready for HOLD cycles (1,500,
bounded) and, at the start of the hold, sends N_REQ requests of fresh lines (each line in its
own snoop-filter set, held by no one) one every ISSUE_GAP cycles:

- "gets": 8 GetS. Expected: 8 DATA (grant E, ack count 0) with memory's values
  (ehn_mem_pattern.line_pattern, the memory agents' initial contents), no RSPH_ERR;
- "getv": 8 GetV of an RC client. Expected: 8 DATA (grant V) with memory's values, no
  RSPH_ERR;
- "atomic": CCP_WD_SLOTS (4, the client's limit of requests with data) ATOMIC ADD (64 bit)
  of lines held by no one: the home reads each line from memory, the atomic unit computes and
  writes the result back and returns the old line. Expected: 4 DATA (GRANT_NONE) with
  memory's old values, no RSPH_ERR, and memory holding the reference model's result
  (dv/model/ehn_atomic.py) at the end.
- "atomic_snp": as "atomic", but each line is held in S by S_PORT (the second MESI-class
  port) alone, and it is S_PORT's client that holds its SNP link not ready for HOLD cycles
  (P takes DAT): each ATOMIC's line comes from memory (row AT2) and waits for S_PORT's
  Inv-Ack, which HN_TMO_SNP (4096 at reset) does not time out. Expected as "atomic". Needs two
  MESI-class ports (skipped in edge-pair).

Checked besides (construction): memory answered every request's read before the hold ends
(the memory agents have no R pending and have drawn every latency within 10 to 30 cycles),
no DATA reached P during the hold, and every request was outstanding longer than the memory
timeout's detection bound (so a timer that was not stopped by memory's answer has fired).
After the hold every request is answered within ANSWER cycles, exactly once (DATA or
RSPH_ERR, counted by txnid from P's links). HN_FLT_STATUS is read after the answers and must
be 0 (no MEM_TMO, no MEM_RESP), and the end-of-test fault check declares nothing. The
scoreboard's reference model checks each answer too (a GetS or ATOMIC its row serves is not
answered RSPH_ERR).
"""

import cocotb

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import tmo_window
from dv.env.ehn_mem_pattern import line_pattern
from dv.model.ehn_atomic import atomic_op, operand_line
from dv.tests.top.ehn_base_test import src_names
from dv.tests.top.ehn_err_close import ErrCloseTest, skip_fewer_mesi

LINE = 64
TMO_MEM = 300
HOLD = 1500             # cycles P's DAT link is held not ready
ISSUE_GAP = 8           # cycles between P's requests
MEM_LAT = 10            # memory read latency: 10 to 30 cycles
MEM_SPREAD = 20
ANSWER = 3000           # cycles after the hold within which every request is answered
OPD = 0x0000_0003_0000_0011
OPD_OFF = 8


def skip_atomic_snp(name):
    return skip_fewer_mesi(name, 2, "an ATOMIC requester and the line's sharer")


class DatStallTmoTest(ErrCloseTest):
    KIND = None
    REGION = 0
    WATCHDOG = 20000

    def configure(self, cfg):
        super().configure(cfg)
        if self.KIND == "getv" and not any(cfg.port_rc(p) for p in range(cfg.n_ccp)):
            cfg.rc_extra = 1 << (cfg.n_ccp - 1)

    async def body(self):
        env = self.env
        await self.wait_sweep()
        p = (self.rc_ports() if self.KIND == "getv" else self.mesi_ports())[0]
        agent = env.ccp[p]
        cache = agent.cache
        for m in env.mem:
            m.set_read_timing(latency=MEM_LAT, spread=MEM_SPREAD)
        await self.cycles(await self.regs.set_tmo(mem=TMO_MEM))
        atomic = self.KIND in ("atomic", "atomic_snp")
        n_req = D.CCP_WD_SLOTS if atomic else 8
        lines = [self.REGION + k * LINE for k in range(n_req)]
        old = {ln: bytes(line_pattern(self.cfg.seed, ln)) for ln in lines}
        held, link = p, "hdat"
        if self.KIND == "atomic_snp":
            held, link = self.mesi_ports()[1], "snp"
            if not await self.sole_sharer(held, p, lines):
                return
        hold_drv = env.ccp[held].driver
        got_err = []
        cache.expect_err = lambda ln: got_err.append(ln) or True
        reads0 = sum(m.reads for m in env.mem)
        lat0 = [len(m.read_lat) for m in env.mem]
        hold_drv.hold_ready(link, True)
        t0 = self.now()
        tasks = []
        for ln in lines:
            if not atomic:
                tasks.append(cocotb.start_soon(cache.read(ln)))
            else:
                tasks.append(cocotb.start_soon(cache.atomic(ln + OPD_OFF, D.AOP_ADD,
                                                            D.ASIZE_64, OPD)))
            await self.cycles(ISSUE_GAP)
        await self.cycles(HOLD - ISSUE_GAP * n_req)
        t_rel = self.now()
        reads = sum(m.reads for m in env.mem) - reads0
        lats = [x for m, n in zip(env.mem, lat0) for x in m.read_lat[n:]]
        pending = [m.port for m in env.mem if m.r_pending]
        during = env.msg_log.find(port=p, link="hdat", since=t0)
        _, bound = tmo_window(TMO_MEM)
        self.logger.info(f"{self.KIND}: port {held} {link} held cycles {t0}..{t_rel}; {reads} "
                         f"memory reads, latencies {lats}, R pending at ports {pending}; "
                         f"{len(got_err)} RSPH_ERR during the hold")
        self.check(reads >= n_req and not pending and all(
            MEM_LAT <= x <= MEM_LAT + MEM_SPREAD for x in lats),
            f"{self.KIND}: memory did not answer every read during the hold ({reads} reads "
            f"for {n_req} requests, latencies {lats}, R pending at ports {pending}) "
            f"(construction)")
        self.check(not during, f"{self.KIND}: {len(during)} DATA reached port {p} while port "
                               f"{held}'s {link} link was held (construction)")
        self.check(t_rel - t0 - ISSUE_GAP * n_req > bound,
                   f"{self.KIND}: hold of {t_rel - t0} cycles not past the memory timeout's "
                   f"bound {bound} (construction)")
        hold_drv.hold_ready(link, False)
        late = []
        for ln, task in zip(lines, tasks):
            if not await self.answer(task, ANSWER, f"{self.KIND} of {ln:#x} at port {p}"):
                late.append(ln)
        if late:
            return
        txnid = {}
        for m in env.msg_log.find(port=p, link="req", since=t0):
            txnid.setdefault(m.addr & ~(LINE - 1), m.txnid)
        bad = []
        n_dat = n_err = 0
        for ln, task in zip(lines, tasks):
            t = txnid.get(ln)
            err = env.msg_log.find(port=p, link="hrsp", opcode=D.RSPH_ERR, since=t0, txnid=t)
            dat = env.msg_log.find(port=p, link="hdat", since=t0, txnid=t)
            n_err += len(err)
            n_dat += len(dat)
            if err or len(dat) != 1:
                bad.append(f"{ln:#x} (txnid {t}): {len(dat)} DATA, {len(err)} RSPH_ERR at "
                           f"cycles {[m.cycle for m in err]}")
                continue
            if not atomic:
                data, poison = task.result()
            else:
                data, poison, failed = task.result()
            if poison or data != old[ln]:
                bad.append(f"{ln:#x}: DATA {data.hex()} poisoned {poison}, expected memory's "
                           f"{old[ln].hex()} unpoisoned")
        self.logger.info(f"{self.KIND}: after the hold {n_dat} DATA and {n_err} RSPH_ERR for "
                         f"{n_req} requests")
        self.check(not bad, f"{self.KIND}: port {held}'s {link} link held {HOLD} cycles, memory "
                            f"answering in {MEM_LAT}-{MEM_LAT + MEM_SPREAD} cycles, HN_TMO_MEM "
                            f"{TMO_MEM}: {len(bad)} of {n_req} requests not answered with "
                            f"memory's data: {'; '.join(bad)}")
        st = await self.regs.status()
        self.check(st == 0, f"{self.KIND}: HN_FLT_STATUS {st:#x} ({src_names(st)}) after the "
                            f"answers, expected 0: memory answered every read within "
                            f"{MEM_LAT + MEM_SPREAD} cycles")
        if self.KIND == "gets":
            for ln in lines:
                await cache.evict(ln)
            return
        if self.KIND == "getv":
            await cache.acquire()
            return
        await self.memory_settled(lines, old)

    async def sole_sharer(self, s, p, lines):
        """Each line held by port s alone, in S: s reads it (E), p reads it (both S, the
        forward of row GS on an E owner), p gives it up (PutS)."""
        sc, pc = self.env.ccp[s].cache, self.env.ccp[p].cache
        for ln in lines:
            await sc.read(ln)
            await pc.read(ln)
            await pc.evict(ln)
        got = [sc.line_state(ln) for ln in lines]
        return self.check(got == ["S"] * len(lines), f"{self.KIND}: port {s} holds the lines in "
                                                     f"{got}, expected S (construction)")

    async def memory_settled(self, lines, old):
        """Each ATOMIC's result reaches memory: the model's ALU over the old line."""
        want = {}
        for ln in lines:
            addr = ln + OPD_OFF
            want[ln] = atomic_op(old[ln], operand_line(addr, D.ASIZE_64, OPD), addr,
                                 D.AOP_ADD, D.ASIZE_64).new_line
        ok = await self.until(lambda: all(self.env.store.line(ln) == want[ln]
                                          for ln in lines), ANSWER)
        bad = [f"{ln:#x} holds {self.env.store.line(ln).hex()}, expected "
               f"{want[ln].hex()}" for ln in lines if self.env.store.line(ln) != want[ln]]
        self.check(ok, f"atomic: memory after the ATOMICs: {'; '.join(bad)}")
