"""After a snoop or memory timeout the requester that was answered RSPH_ERR is no holder, and
the line serves every healthy port again (doc/coherent_port.rst, Error response: RSPH_ERR
closes the request, a Get so answered leaves the line as the client held it; doc/units/
tracker.rst, Error completion; doc/units/safety.rst, Timeouts; doc/integration.rst,
Interrupt and fault handling: after SNP_TMO the silent port is isolated and reset, after
MEM_TMO nothing more is asked of software). Requirements: a silent client or a slow memory is
detected, contained and reported, and never becomes a hang.

SnpTmoHolderTest (per directory mode, VARIANTS the requests: "GetM" and "GetM-iso", in
MESIF also "GetS"; needs two MESI-class ports):
per variant, on a fresh line L with HN_TMO_SNP = 256:

1. the owner O (the first MESI-class port) stores to L (M) and then never answers snoops of
   L (its client does not see them);
2. the requester Q (the second MESI-class port) sends one GetM of L (variant "GetM") or one
   GetS (variant "GetS", MESIF: Q would become the forwarder): a forward (Fwd-GetM or
   Fwd-GetS) to O; checked: Q answered RSPH_ERR once, Q's client still holds L in I, SNP_TMO
   logged with O and L, L written to memory poisoned;
3. from here on the memory agents answer reads of L SLVERR (a memory that stores poison,
   doc/integration.rst, Memory ports), so a read served from memory is poisoned too;
   software isolates O (HN_ISO), resets its client, waits for HN_ISO_SWEEP.BUSY 0 and
   HN_STATUS.IDLE 1 and writes HN_ISO_CLR (ehn_iso_release.py);
   variant "GetM-iso": as "GetM", but software isolates O as soon as the forward to it is
   seen, before the timeout (the snoop unit then makes the entry's snoop timer due at
   once); the SNP_TMO log is not checked there;
4. Q reads L, then a third port T (the third MESI-class port, or an RC port where there are
   only two), then O: each read answered DATA, poisoned (the silent owner's data was lost),
   within ANSWER_CYCLES; an RSPH_ERR or no answer fails the test.

MemTmoHolderTest (any mode, any configuration): per variant ("GetS", "GetM") on a fresh
line L with HN_TMO_MEM = 100 and a memory read latency of 20 for other lines: memory
answers the read of L 600 cycles after AR; checked: the requester A (the first MESI-class
port) answered RSPH_ERR once, MEM_TMO logged with A and L, the late R reported (MEM_RESP);
then (L's reads at the normal latency again) A reads L, then B (another port: a MESI-class
one, or in edge-pair the RC port 1, GetV): each answered DATA with memory's line unpoisoned.

The scoreboard's model takes L as a lost line from the fault on (expect_fault_line: its data
and directory checks are notes there, a request never answered is still an error); the test
checks the answers itself as above. Fault status is cleared at the end.
"""

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC
from dv.tests.top.ehn_err_close import ANSWER_CYCLES, LINE, ErrCloseTest, skip_fewer_mesi

REGION = 0x6_5000_0000
TMO_SNP = 256
TMO_MEM = 100
MEM_LATENCY = 20
SLOW_READ = 600
TMO_ANSWER = 2000       # bound on an answer that waits for a timeout of 256 or 100 cycles
OWNER_BYTES = bytes(range(0x40, 0x48))
REQ_BYTES = bytes(range(0x90, 0x98))

OPS = {"GetS": D.REQ_GETS, "GetM": D.REQ_GETM}
FWD = {"GetS": D.SNP_FWD_GETS, "GetM": D.SNP_FWD_GETM}


def snp_skip(test_name):
    """Skip a snoop-timeout case where the configuration has one MESI-class port."""
    return skip_fewer_mesi(test_name, 2, "the only one is the silent owner, and the "
                           "requester must be a MESI-class port for a rule to record it as "
                           "owner or forwarder (an RC or I/O requester is never a holder)")


class SnpTmoHolderTest(ErrCloseTest):
    VARIANTS = ("GetM", "GetM-iso")

    async def body(self):
        await self.wait_sweep()
        mesi = self.need_mesi(2)
        if mesi is None:
            return
        await self.cycles(await self.regs.set_tmo(snp=TMO_SNP))
        for k, op in enumerate(self.VARIANTS):
            if not await self.one(REGION + k * 4 * LINE, op):
                break
        await self.cycles(200)      # a read still in flight at a failed check reports first
        await self.regs.clear_all()

    async def one(self, line, op):
        env, sb = self.env, self.env.scoreboard
        mesi = self.mesi_ports()
        o, q = mesi[0], mesi[1]
        t_port = mesi[2] if len(mesi) > 2 else self.rc_ports()[0]
        oc, qc, tc = (env.ccp[p].cache for p in (o, q, t_port))
        what = f"{op} after a snoop timeout" if not op.endswith("-iso") else \
            f"{op.split('-')[0]} forwarded to an owner isolated while it waits"
        await oc.write(line, OWNER_BYTES)
        if not self.check(oc.line_state(line) == "M", f"{what}: port {o} holds {line:#x} in "
                          f"{oc.line_state(line)}, expected M (construction)"):
            return False
        self.expect_err_on(line)
        sb.expect_fault_line(line)
        self.silence(o, line)
        marks = self.write_marks()
        t = self.now()
        get = op.split("-")[0]
        store = (8, REQ_BYTES) if get == "GetM" else None
        task = self.single(qc, OPS[get], line, store=store)
        snp = await self.snoop_to(o, line, t)
        self.check(snp is not None and snp.opcode == FWD[get],
                   f"{what}: snoop to port {o}: {None if snp is None else snp.opcode}, "
                   f"expected opcode {FWD[get]}")
        if op.endswith("-iso"):
            # the owner isolated while the forward waits for it (doc/units/safety.rst,
            # Timeouts, due at once): the same error completion, without the wait
            await self.regs.set_iso(1 << o)
        if not await self.answer(task, TMO_ANSWER, f"{what}: port {q}'s {get} of {line:#x}"):
            return False
        errs = self.errs(qc, line, t)
        self.check(task.result().failed and len(errs) == 1,
                   f"{what}: port {q}'s {get} got {len(errs)} RSPH_ERR (expected 1: the "
                   f"silent owner's line is lost)")
        self.check(qc.line_state(line) == "I", f"{what}: port {q} holds {line:#x} in "
                                               f"{qc.line_state(line)} after RSPH_ERR, "
                                               f"expected I (as it held it)")
        if not op.endswith("-iso"):
            await self.snp_tmo_logged(o, line, what)
        self.check(await self.written_poisoned(line, marks),
                   f"{what}: the silent owner's line {line:#x} not written to memory poisoned")
        self.poison_store(line)
        if not await self.leave_isolation(o, lost_lines=[line]):
            return False
        await self.regs.clear_all()
        for c, who in ((qc, "the requester that got RSPH_ERR"), (tc, "a third port"),
                       (oc, "the released owner")):
            if not await self.read_served(c, line, f"{what}: {who}", poison=True):
                return False
        await self.give_up(line)
        await self.regs.clear_all()
        return True


class MemTmoHolderTest(ErrCloseTest):
    VARIANTS = ("GetS", "GetM")

    async def body(self):
        await self.wait_sweep()
        for m in self.env.mem:
            m.set_read_timing(latency=MEM_LATENCY)
        await self.cycles(await self.regs.set_tmo(mem=TMO_MEM))
        for k, op in enumerate(self.VARIANTS):
            if not await self.one(REGION + (64 + k * 4) * LINE, op):
                break
        await self.cycles(200)      # a read still in flight at a failed check reports first
        await self.regs.clear_all()

    async def one(self, line, op):
        env, sb = self.env, self.env.scoreboard
        mesi = self.mesi_ports()
        a = mesi[0]
        b = next(p for p in range(self.cfg.n_ccp) if p != a)
        ac, bc = env.ccp[a].cache, env.ccp[b].cache
        what = f"{op} after a memory timeout"
        mem_line = env.store.line(line)
        self.expect_err_on(line)
        sb.expect_fault_line(line)
        slow = (line, line + LINE, SLOW_READ)
        for m in env.mem:
            m.slow_reads(*slow)
        t = self.now()
        store = (8, REQ_BYTES) if op == "GetM" else None
        task = self.single(ac, OPS[op], line, store=store)
        if not await self.answer(task, TMO_ANSWER, f"{what}: port {a}'s {op} of {line:#x}"):
            return False
        errs = self.errs(ac, line, t)
        self.check(task.result().failed and len(errs) == 1,
                   f"{what}: port {a}'s {op} got {len(errs)} RSPH_ERR (expected 1)")
        status = await self.regs.status()
        log = await self.regs.read_log()
        self.check((status >> SRC["MEM_TMO"]) & 1 and log.src == SRC["MEM_TMO"]
                   and log.port == a and log.addr == line,
                   f"{what}: HN_FLT_STATUS {status:#x}, log {log.text()}: expected MEM_TMO "
                   f"with port {a}, addr {line:#x}")
        late = False
        for _ in range((SLOW_READ + 200) // 50):
            status = await self.regs.status()
            if (status >> SRC["MEM_RESP"]) & 1:
                late = True
                break
            await self.cycles(50)
        self.check(late, f"{what}: the late R of {line:#x} not reported (no MEM_RESP)")
        for m in env.mem:
            m.slow_ranges.remove(slow)
        await self.regs.clear_all()
        for c, who in ((ac, "the requester that got RSPH_ERR"), (bc, "another port")):
            if not await self.read_served(c, line, f"{what}: {who}", data=mem_line,
                                          poison=False, cycles=ANSWER_CYCLES):
                return False
        await self.give_up(line)
        await self.regs.clear_all()
        return True
