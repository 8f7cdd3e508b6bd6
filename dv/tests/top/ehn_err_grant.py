"""The O owner's GetM (row GM6) keeps its GRANT M at a timeout that its answer does not need
(doc/protocol.rst, Rule table: GM6 MOESI, the O owner's GetM: EM, owner r, =r; Inv others;
data none; GRANT M; doc/units/tracker.rst, Error completion: a MEM or SNP timeout turns the
answer into RSPH_ERR only where the line it needs was to come from what timed out;
doc/units/safety.rst, Timeouts: a missing Inv-Ack is counted as given and relayed;
doc/coherent_port.rst, ordering rule 3: a client may stall hrsp for a bounded time;
doc/integration.rst, Interrupt and fault handling: after SNP_TMO the silent port is isolated
and reset). Requirements: a slow memory or a silent client is detected and reported, and the
directory and the clients agree afterwards.

ErrGrantTest (MOESI; needs two MESI-class ports, P the first and S the second), KIND "mem",
"mem-early", "snp" or "snp-late", on a fresh line L, memory answering reads in 10 to 30
cycles:

1. P stores to L (GM1: M); S reads L (GS7: P holds L in O with its dirty line, S in S); P
   reads four other fresh lines (GS1: E each).
2. KIND "mem": HN_TMO_MEM = 200 and memory now answers reads 400 to 450 cycles after AR.
   KIND "mem-early": the same with HN_TMO_MEM = 1, so the speculative read is due 3 to 10
   cycles after its AR, which may be before the GetM's lookup has its action (doc/units/
   tracker.rst, Error completion: the MEM kind before the action); the ports do not show
   which came first, and the expected answer is the same either way.
   KIND "snp" and "snp-late": HN_TMO_SNP = 256 and S's client no longer sees snoops of L (it
   does not answer them); the scoreboard's model is told (expect_snp_tmo: the timeout
   answers S's Inv).
3. P's client holds its hrsp ready low for STALL cycles (then takes hrsp again) and sends
   PutE of the four lines, whose PUT_ACKs wait on the link; 20 cycles later P sends one GetM
   of L with a store (GM6: Inv to S, GRANT M with ack count 1, no line).
4. Construction: the timeout (MEM_TMO naming P and L; SNP_TMO naming S and L) reaches
   HN_FLT_STATUS while P's hrsp is still held, so the GRANT was not yet sent; checked: the
   first-fault log names that source, port and line.
   KIND "snp-late": then (the log taken, CLR_LOG) S sends its INV_ACK for the Inv, the late
   answer, still within the stall: checked, CCP_ILLEGAL reported with S within 200 cycles
   (doc/units/snoop.rst, Faults: an INV_ACK for an entry that expects none from the port).
5. Checked: P's GetM is answered GRANT M with ack count 1 (no RSPH_ERR), one Inv-Ack is
   relayed to P (for S's answer, or in its place at the snoop timeout; a late answer is not
   relayed again), P sends COMP_ACK and holds L in M; the four PutE are answered PUT_ACK.
   "mem", "mem-early": the late R is reported (MEM_RESP); HN_TMO_MEM is 200 from here on.
   "snp", "snp-late": S is isolated, its client reset and the port released (IsoRelease).
6. Memory answers in 10 to 30 cycles again. P gives L up: PutM, answered PUT_ACK (not
   RSPH_ERR), and memory's copy of L becomes P's line; S then reads L and gets P's line.
7. HN_FLT_STATUS holds exactly MEM_TMO and MEM_RESP (the mem kinds), SNP_TMO ("snp") or SNP_TMO
   and CCP_ILLEGAL ("snp-late"): no CCP_ILLEGAL for P's Put; then the faults are cleared.

L is not a lost line: the scoreboard's model checks every answer, snoop, directory state and
memory write of it as usual (GM6's GRANT, its ack count and the relayed Inv-Ack included;
S's client view of L is left out while S is silent). The model does not see the timeout, so
it takes S's late INV_ACK as S's answer; the count of Inv-Acks relayed to P is checked by
the test and by the model.
"""

import cocotb

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC
from dv.tests.top.ehn_base_test import src_names
from dv.tests.top.ehn_err_close import ANSWER_CYCLES, LINE, ErrCloseTest, skip_fewer_mesi

MEM_FAST = (10, 20)         # read latency 10 + 0..20 cycles
MEM_SLOW = (400, 50)        # 400 + 0..50 cycles
TMO_MEM = 200
TMO_MEM_EARLY = 1           # due 3 to 10 cycles after AR (doc/units/safety.rst, Timeouts)
TMO_SNP = 256
STALL = 900                 # P's hrsp ready low (a bounded stall, ordering rule 3)
GETM_GAP = 20               # cycles between the PutE and the GetM
N_E = 4                     # lines P holds in E and gives up during the stall
GETM_ANSWER = STALL + 2000  # bound on the GetM's completion from its start
POLL_STATUS = 20            # cycles between HN_FLT_STATUS reads during the stall
LATE_REPORT = 200           # bound on the report of a late answer (a few cycles and APB reads)
P_BYTES = bytes(range(0x11, 0x19))
P_OFF = 0
G_BYTES = bytes(range(0xC1, 0xC9))
G_OFF = 40


def grant_skip(test_name):
    """Skip where the configuration has one MESI-class port (P and S are both needed)."""
    return skip_fewer_mesi(test_name, 2, "the O owner that sends the GetM and the sharer "
                           "its Inv goes to (an RC port is never a holder)")


class ErrGrantTest(ErrCloseTest):
    PROTO = D.PROTO_MOESI
    WATCHDOG = 20000
    KIND = "mem"
    REGION = 0x6_5A00_0000

    async def late_inv_ack(self, s, line, since, what):
        """S's client answers its Inv after the snoop timeout (the late answer): the home
        drops it and reports CCP_ILLEGAL with S (doc/units/safety.rst, Timeouts; doc/units/
        snoop.rst, Faults). The first-fault log is taken first, so the report is logged."""
        inv = self.env.msg_log.first(port=s, link="snp", since=since, addr=line)
        if not self.check(inv is not None and inv.opcode == D.SNP_INV,
                          f"{what}: no Inv to port {s} before its snoop timeout"):
            return
        await self.regs.clear_log()
        self.env.ccp[s].driver.send_crsp(D.RSPC_INV_ACK, inv.hid)
        seen = False
        for _ in range(LATE_REPORT // POLL_STATUS):
            if (await self.regs.status() >> SRC["CCP_ILLEGAL"]) & 1:
                seen = True
                break
            await self.cycles(POLL_STATUS)
        log = await self.regs.read_log()
        self.check(seen and log.valid and log.src == SRC["CCP_ILLEGAL"] and log.port == s,
                   f"{what}: port {s}'s late INV_ACK (hid {inv.hid}): CCP_ILLEGAL in "
                   f"HN_FLT_STATUS {seen}, log {log.text()}: expected CCP_ILLEGAL with port "
                   f"{s}")

    def put_answers(self, port, line, since):
        """(request opcode, answer opcode) of each Put of the line the port sent since."""
        log = self.env.msg_log
        out = []
        for m in log.find(port=port, link="req", since=since, addr=line):
            if m.opcode not in (D.REQ_PUTS, D.REQ_PUTE, D.REQ_PUTM, D.REQ_PUTO):
                continue
            ans = [a.opcode for a in log.find(port=port, link="hrsp", since=m.cycle,
                                              txnid=m.txnid)
                   if a.opcode in (D.RSPH_PUT_ACK, D.RSPH_ERR)]
            out.append((m.opcode, ans[0] if ans else None))
        return out

    def set_mem(self, timing):
        for m in self.env.mem:
            m.set_read_timing(latency=timing[0], spread=timing[1])

    async def body(self):
        env, sb = self.env, self.env.scoreboard
        await self.wait_sweep()
        mesi = self.need_mesi(2)
        if mesi is None:
            return
        p, s = mesi[0], mesi[1]
        pc, sc = env.ccp[p].cache, env.ccp[s].cache
        drv = env.ccp[p].driver
        line = self.REGION
        others = [self.REGION + (2 + 2 * k) * LINE for k in range(N_E)]
        self.set_mem(MEM_FAST)
        mem = self.KIND.startswith("mem")
        what = f"GM6 at a {'memory' if mem else 'snoop'} timeout" + {
            "snp-late": ", a late Inv-Ack", "mem-early": " of HN_TMO_MEM 1"}.get(self.KIND, "")

        # 1. P in O, S in S; P holds four lines in E
        await pc.write(line + P_OFF, P_BYTES)
        await sc.read(line)
        got = (pc.line_state(line), sc.line_state(line))
        if not self.check(got == ("O", "S"), f"{what}: ports {p}, {s} hold {got} after the "
                                             f"read, expected ('O', 'S') (construction, GS7)"):
            return
        for x in others:
            await pc.read(x)
        states = [pc.line_state(x) for x in others]
        if not self.check(states == ["E"] * N_E, f"{what}: port {p} holds the other lines "
                                                 f"in {states}, expected E (construction)"):
            return

        # 2. the timeout
        if mem:
            tmo = TMO_MEM_EARLY if self.KIND == "mem-early" else TMO_MEM
            await self.cycles(await self.regs.set_tmo(mem=tmo))
            self.set_mem(MEM_SLOW)
        else:
            await self.cycles(await self.regs.set_tmo(snp=TMO_SNP))
            self.silence(s, line)
            sb.expect_snp_tmo(s, line)

        # 3. the stall, the PutEs and the GetM
        t0 = self.now()
        drv.hold_ready("hrsp", True)
        puts = [cocotb.start_soon(pc.evict(x)) for x in others]
        await self.cycles(GETM_GAP)
        t = self.now()
        task = self.single(pc, D.REQ_GETM, line, store=(G_OFF, G_BYTES))

        # 4. the timeout is reported while the GRANT waits behind the stall
        src = "MEM_TMO" if mem else "SNP_TMO"
        who = p if mem else s
        t_tmo = None
        while self.now() < t0 + STALL - POLL_STATUS:
            if (await self.regs.status() >> SRC[src]) & 1:
                t_tmo = self.now()
                break
            await self.cycles(POLL_STATUS)
        self.check(t_tmo is not None, f"{what}: {src} not in HN_FLT_STATUS within the "
                                      f"{STALL}-cycle hrsp stall (construction: the timeout "
                                      f"must come while the GRANT waits)")
        log = await self.regs.read_log()
        self.check(log.valid and log.src == SRC[src] and log.port == who
                   and log.addr == line,
                   f"{what}: first-fault log {log.text()}, expected {src} with port {who}, "
                   f"addr {line:#x}")
        if self.KIND == "snp-late" and t_tmo is not None:
            await self.late_inv_ack(s, line, t, what)
        if not self.check(self.now() < t0 + STALL,
                          f"{what}: the checks during the stall ended at cycle {self.now()}, "
                          f"after the stall's end {t0 + STALL} (construction)"):
            return
        await self.cycles(t0 + STALL - self.now())
        drv.hold_ready("hrsp", False)
        t_free = self.now()

        # 5. the GetM keeps its GRANT
        if not await self.answer(task, GETM_ANSWER - (self.now() - t),
                                 f"{what}: port {p}'s GetM of {line:#x}"):
            return
        txn = task.result()
        req = env.msg_log.first(port=p, link="req", since=t, addr=line)
        txnid = req.txnid if req is not None else txn.txnid
        hrsp = env.msg_log.find(port=p, link="hrsp", since=t, txnid=txnid)
        answers = [(m.opcode, m.grant, m.ack_cnt, m.cycle) for m in hrsp
                   if m.opcode in (D.RSPH_GRANT, D.RSPH_ERR)]
        self.check(not txn.failed and len(answers) == 1 and answers[0][:3] ==
                   (D.RSPH_GRANT, D.GRANT_M, 1),
                   f"{what}: port {p}'s GetM txnid {txnid} answered {answers} (opcode, "
                   f"grant, ack count, cycle), expected one GRANT M with ack count 1 "
                   f"(opcode {D.RSPH_GRANT}, grant {D.GRANT_M}): its answer needs no line")
        if answers and t_tmo is not None:
            self.check(answers[0][3] >= t_tmo,
                       f"{what}: the GetM's answer at cycle {answers[0][3]} came before the "
                       f"timeout was seen (cycle {t_tmo}) (construction)")
        inv = env.msg_log.first(port=s, link="snp", since=t, addr=line)
        self.check(inv is not None and inv.opcode == D.SNP_INV,
                   f"{what}: snoop to port {s}: {None if inv is None else inv.opcode}, "
                   f"expected Inv (GM6)")
        acks = [m for m in hrsp if m.opcode == D.RSPH_INV_ACK]
        self.check(len(acks) == 1, f"{what}: {len(acks)} Inv-Acks relayed to port {p}, "
                                   f"expected 1")
        grant = next((m for m in hrsp if m.opcode == D.RSPH_GRANT), None)
        comp = [m for m in env.msg_log.find(port=p, link="crsp", opcode=D.RSPC_COMP_ACK,
                                            since=t) if grant is not None and m.hid == grant.hid]
        self.check(bool(comp), f"{what}: no COMP_ACK from port {p} for its GetM")
        self.check(pc.line_state(line) == "M", f"{what}: port {p} holds {line:#x} in "
                                               f"{pc.line_state(line)}, expected M")
        for x, put in zip(others, puts):
            if not await self.answer(put, ANSWER_CYCLES, f"{what}: port {p}'s PutE of "
                                                         f"{x:#x}"):
                return
            got = self.put_answers(p, x, t0)
            self.check(got == [(D.REQ_PUTE, D.RSPH_PUT_ACK)],
                       f"{what}: port {p}'s Put of {x:#x}: {got} (request, answer opcodes), "
                       f"expected PutE answered PUT_ACK")
        self.logger.info(f"{what}: {src} seen at cycle {t_tmo}, hrsp taken again at "
                         f"{t_free}, GetM answered {answers}")

        if mem:
            late = False
            for _ in range(ANSWER_CYCLES // 50):
                if (await self.regs.status() >> SRC["MEM_RESP"]) & 1:
                    late = True
                    break
                await self.cycles(50)
            self.check(late, f"{what}: the late R of {line:#x} not reported (no MEM_RESP)")
            self.set_mem(MEM_FAST)
            # the PutM's write is timed too: back to a bound its B meets
            await self.cycles(await self.regs.set_tmo(mem=TMO_MEM))
        else:
            # doc/integration.rst, Interrupt and fault handling: SNP_TMO names a silent
            # port, which software isolates, resets and releases
            if not await self.leave_isolation(s):
                return
            sb.release_port(s, [line])
            self.set_mem(MEM_FAST)

        # 6. the owner's write-back and a read of its line
        exp = pc.line_data(line)
        marks = self.write_marks()
        t_put = self.now()
        put = cocotb.start_soon(pc.evict(line))
        if not await self.answer(put, ANSWER_CYCLES, f"{what}: port {p}'s PutM of {line:#x}"):
            return
        got = self.put_answers(p, line, t_put)
        self.check(got == [(D.REQ_PUTM, D.RSPH_PUT_ACK)],
                   f"{what}: port {p}'s Put of {line:#x}: {got} (request, answer opcodes), "
                   f"expected PutM (opcode {D.REQ_PUTM}) answered PUT_ACK (opcode "
                   f"{D.RSPH_PUT_ACK}): the directory names port {p} the EM owner")
        written = await self.until(
            lambda: any(a == line for m, n in zip(env.mem, marks) for a, _ in m.write_log[n:])
            and env.store.line(line) == exp, ANSWER_CYCLES)
        self.check(written, f"{what}: memory's {line:#x} is "
                            f"{env.store.line(line).hex()} after the PutM, expected port "
                            f"{p}'s line {exp.hex() if exp else None}")
        await self.read_served(sc, line, f"{what}: port {s} after the PutM", data=exp,
                               poison=False)
        await self.give_up(line, [s])

        # 7. exactly the timeout's faults
        names = {"mem": ("MEM_TMO", "MEM_RESP"), "mem-early": ("MEM_TMO", "MEM_RESP"),
                 "snp": ("SNP_TMO",),
                 "snp-late": ("SNP_TMO", "CCP_ILLEGAL")}[self.KIND]
        want = sum(1 << SRC[n] for n in names)
        status = await self.regs.status()
        self.check(status == want, f"{what}: HN_FLT_STATUS {status:#x} ({src_names(status)}), "
                                   f"expected {want:#x} ({src_names(want)})")
        await self.regs.clear_all()
