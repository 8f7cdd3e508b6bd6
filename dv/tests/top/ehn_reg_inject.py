"""Injection at every detector through the registers: the kinds of the register-injection
tests (test_inj_<kind>.py), on the fault campaign's frame (dv/tests/top/ehn_fault_campaign.py:
background traffic on every port, MESI, MOESI and MESIF, the detection, log, containment and
hang checks per injection).

Written from doc/units/safety.rst (Fault sources and classes, Error injection, Timeouts, Port
isolation), doc/registers.rst (HN_ERRINJ; HN_ERRINJ1, agreed for this revision of the map at
0x054: the way, word, entry or link the injection selects), doc/units/snoop_filter.rst
(directory errors: a lost state word makes its way recoverable, a lost tag word fences its
set until software clears the way), doc/units/ingress.rst (Parity and illegal messages) and
doc/coherent_port.rst (Error response); never from the RTL. The selections and their fields
are taken from the register description by name (SEL values of ehn_errinj_sel_e; HN_ERRINJ1
fields and their encodings): a name the description lacks fails the test before any traffic
(a check that cannot run fails) with the names it looked for.

Each injection: the background is paused on the ports the kind uses, the kind sets up its
operation (lines taken, an entry made visible by its AR or its snoop's hid), writes
HN_ERRINJ1 and then HN_ERRINJ, starts the faulted operation and returns its expectation to
the campaign; after the checks HN_ERRINJ.SEL must read NONE (the injection is one-shot) and
the log's locating fields are checked where the kind knows them. Per mode PER_MODE
injections in edge-pair (PER_MODE_LARGE in a configuration with more tracker entries), the
second mode (MOESI) with the source in HN_FLT_FATAL, as the campaign does.
"""

import cocotb

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SEL, SRC
from dv.env.ehn_regmodel import MAP, reg_has
from dv.tests.top.ehn_fault_campaign import (ANSWER_WAIT, LINE, LOOKUP_BOUND, MODES,
                                             MSG_BOUND, SLOW_READ, FaultCampaignTest)
from dv.tests.top.ehn_fault_kinds import (CcpParity, MemTmo, SnpTmo, _err_answer,
                                          _normal_answer, _start_probe, _wait_ar)

ERRINJ1 = "HN_ERRINJ1"
# the register map's names for what an injection selects: (candidate field names)
F_WAY = ("WAY",)
F_WORD = ("WORD",)
F_ENTRY = ("ENTRY", "TRK")
F_LINK = ("LINK",)
F_KIND = ("KIND", "TMO_KIND")
SET_REGION = 0x6_A000_0000


def _field(reg, names):
    if not reg_has(reg):
        return None
    for n in names:
        for f in MAP.reg(reg).fields:
            if f.name == n:
                return f
    return None


def _chain(*afters):
    """One after-check that runs the given ones in turn."""
    async def after(res):
        for a in afters:
            await a(res)
    return after


def _encode(f, value):
    """A field's value given as a number or as a name of the field's encoding."""
    if isinstance(value, int):
        return value
    if not f.encode:
        return None
    return MAP.enum(f.encode).get(value)


class RegInjectTest(FaultCampaignTest):
    PER_MODE = 4
    PER_MODE_LARGE = 1
    SELS = ()               # candidate SEL names, the first the description has is used
    FIELDS = {}             # HN_ERRINJ1 field candidates -> value (int or encoding name)
    ENCODINGS = {}          # HN_ERRINJ1 field candidates -> every encoding name the kind uses

    def plan_problems(self):
        """What the register description lacks for this kind (empty: the kind can run)."""
        out = []
        if not any(s in SEL for s in self.SELS):
            out.append(f"HN_ERRINJ.SEL has none of {', '.join(self.SELS)} in the register "
                       f"description (values: {', '.join(sorted(SEL))})")
        for names, value in self.fields_used().items():
            if not reg_has(ERRINJ1):
                out.append(f"{ERRINJ1} is not in the register description")
                break
            f = _field(ERRINJ1, names)
            if f is None:
                out.append(f"{ERRINJ1} has no field {' or '.join(names)}")
            elif _encode(f, value) is None:
                out.append(f"{ERRINJ1}.{f.name} has no encoding {value}")
        for names, values in self.ENCODINGS.items():
            f = _field(ERRINJ1, names)
            for v in values:
                if f is not None and _encode(f, v) is None:
                    out.append(f"{ERRINJ1}.{f.name} has no encoding {v}")
        return out

    def fields_used(self):
        return dict(self.FIELDS)

    async def body(self):
        gaps = self.plan_problems()
        if gaps:
            for g in gaps:
                self.check(False, f"{self.KIND}: the injection cannot be made: {g}")
            return
        await super().body()

    async def arm(self, port=0, fields=None):
        """HN_ERRINJ1 with the kind's fields (and those given: {field candidates: value}),
        then HN_ERRINJ.SEL and PORT; returns the cycle before the HN_ERRINJ write."""
        want = self.fields_used()
        want.update(fields or {})
        if want:
            val = 0
            for names, value in want.items():
                f = _field(ERRINJ1, names)
                val = f.put(val, _encode(f, value))
            await self.regs.write(ERRINJ1, val)
        sel = next(s for s in self.SELS if s in SEL)
        t = self.now()
        await self.regs.inject(sel, port)
        return t

    def sel_none(self, then=None):
        async def after(res):
            sel = await self.regs.inject_sel()
            if sel != SEL["NONE"]:
                res.problems.append(f"HN_ERRINJ.SEL reads {sel} after the injection (it is "
                                    f"one-shot)")
            if then is not None:
                await then(res)
        return after

    async def start_read(self, port, line, res):
        """A read of the line on the port: (its task, its REQ message), or None."""
        t = self.now()
        task = cocotb.start_soon(self.env.ccp[port].cache.read(line))
        req = await self.handshake(port, "req", t, addr=line)
        if req is None:
            res.problems.append("no REQ for the read")
            return None
        return task, req

    def drop(self, ports, lines):
        """After-check: the ports give the lines up (RC: acquire drops their V copies)."""
        async def after(res):
            for p in ports:
                cache = self.env.ccp[p].cache
                if cache.rc:
                    await cache.acquire()
                    continue
                for ln in lines:
                    if cache.line_state(ln) != "I":
                        await cache.evict(ln)
        return after

    async def log_field(self, name):
        return MAP.field("HN_FLT_LOG0", name).get(await self.regs.read("HN_FLT_LOG0"))

    def set_lines(self, k):
        """SF_WAYS lines of one snoop-filter set that no other injection uses (the set index
        is the line address's low log2(SF_SETS) bits, doc/units/snoop_filter.rst)."""
        sets, ways = self.cfg.sf_sets, self.cfg.sf_ways
        n = self.mode_idx * self.per_mode() + k
        s = 8 + n % (sets - 8)
        base = SET_REGION + (self.mode_idx * 64 + k) * ways * sets * LINE
        return s, [base + (j * sets + s) * LINE for j in range(ways)]


# -- snoop-filter ways ----------------------------------------------------------------------
class InjSfWay(RegInjectTest):
    """A way's state word or sharer field, two bits: the first MESI-class port takes SF_WAYS
    lines of a fresh set in M (every way of the set holds one of them); HN_ERRINJ1 WAY = w
    (w runs over the ways) and WORD; HN_ERRINJ.SEL = SF_DBL; another port (or the owner, with
    a single port) reads one of the set's lines, whose lookup reads way w. Expected: SF_UNCORR
    (FATAL by HN_FLT_FATAL's reset value), HN_FLT_LOG0.WAY = w, ASET 0, ADDR one of the set's
    lines (the way's own line: its tag word is intact), PORT the reader; the way is
    recovered (its line recalled from every MESI-class port), so the read is answered once,
    with its data or RSPH_ERR (it is the way's line); every line of the set is lost to the
    model afterwards."""
    KIND = "inj_sf_way"
    SOURCE = "SF_UNCORR"
    SELS = ("SF_DBL",)
    WORDS = ("STATE", "SHARERS")

    def fields_used(self):
        return {F_WAY: 0, F_WORD: self.WORDS[0]}

    @property
    def ENCODINGS(self):
        return {F_WORD: self.WORDS}

    def owner(self):
        return self.mesi_ports()[0]

    def ports(self):
        others = [p for p in range(self.cfg.n_ccp) if p != self.owner()]
        return others or [self.owner()]

    async def take_set(self, k, res):
        own = self.owner()
        oc = self.env.ccp[own].cache
        s, lines = self.set_lines(k)
        for ln in lines:
            self.err_lines.add(ln)
            self.env.scoreboard.expect_fault_line(ln)
        for ln in lines:
            await oc.write(ln, bytes([0xC3] * 8))
        return s, lines

    async def inject(self, port, k, res):
        n = self.mode_idx * self.per_mode() + k     # over the modes: every way and word
        way = n % self.cfg.sf_ways
        word = self.WORDS[(n + n // self.cfg.sf_ways) % len(self.WORDS)]
        res.what = f"SF_DBL into way {way}, word {word}"
        await self.bg.pause()
        s, lines = await self.take_set(k, res)
        await self.arm(fields={F_WAY: way, F_WORD: word})
        got = await self.start_read(port, lines[k % len(lines)], res)
        if got is None:
            return None
        task, req = got
        return {"start": req.cycle, "bound": (1, LOOKUP_BOUND), "port": port,
                "unchecked": ("trk", "addr"), "task": task,
                "after": self.sel_none(self.located(way, lines, s, port))}

    def located(self, way, lines, s, port):
        async def after(res):
            log = await self.regs.read_log()
            got_way = await self.log_field("WAY")
            aset = await self.log_field("ASET")
            if got_way != way or aset != 0 or log.addr not in lines:
                res.problems.append(f"record {log.text()} WAY {got_way} ASET {aset}: expected "
                                    f"WAY {way}, ASET 0 and ADDR one of set {s}'s lines")
            await self.drop({self.owner(), port}, lines)(res)
        return after


class InjSfTag(InjSfWay):
    """A way's tag word, two bits: as InjSfWay with WORD = TAG. Expected: DIR_TAG
    (FATAL by HN_FLT_FATAL's reset value), HN_FLT_LOG0.WAY = w and, the line not being known,
    ASET = 1 with the set index in ADDR's line-address bits (PORT and TRK zero: the source
    supplies neither); the set is fenced, so the read is answered once (data when it hits,
    RSPH_ERR when it misses); SF_UNCORR may be raised beside DIR_TAG (the pages do not say
    whether the lost tag word is also counted as an uncorrectable lookup). Then HN_SF_CLR
    (SET s, WAY w) clears the way and BUSY is read until 0; the set's lines are lost to the
    model."""
    KIND = "inj_sf_tag"
    SOURCE = "DIR_TAG"
    WORDS = ("TAG",)

    async def inject(self, port, k, res):
        exp = await super().inject(port, k, res)
        if exp is not None:
            exp["also"] = 1 << SRC["SF_UNCORR"]
            exp["port"] = None
        return exp

    def located(self, way, lines, s, port):
        async def after(res):
            log = await self.regs.read_log()
            got_way = await self.log_field("WAY")
            aset = await self.log_field("ASET")
            if got_way != way or aset != 1 or (log.addr >> 6) != s:
                res.problems.append(f"record {log.text()} WAY {got_way} ASET {aset}: expected "
                                    f"WAY {way}, ASET 1, ADDR set index {s}")
            clr = MAP.reg("HN_SF_CLR")
            val = MAP.field("HN_SF_CLR", "SET").put(0, s)
            val = MAP.field("HN_SF_CLR", "WAY").put(val, way)
            await self.env.apb.write(clr.offset, val)
            for _ in range(100):
                if not MAP.field("HN_SF_CLR", "BUSY").get(await self.regs.read("HN_SF_CLR")):
                    break
            else:
                res.problems.append(f"HN_SF_CLR.BUSY still 1 after clearing set {s} way {way}")
            for ln in lines:
                self.env.ccp[self.owner()].cache.lost_lines.add(ln)
            await self.drop({self.owner(), port}, lines)(res)
        return after


# -- link parity ----------------------------------------------------------------------------
class InjLinkParity(RegInjectTest):
    """CCP_PAR with HN_ERRINJ1 LINK selecting the link and PORT p, the links in turn per port
    (REQ and DAT only on an RC port, which sends no COMP_ACK for a GetV and answers no snoop):
    - REQ: a raw GetS is taken as a parity error: one RSPH_ERR with its txnid (the model's
      expect_drop_next);
    - RSP: the port's next client-to-home response (the COMP_ACK of a read of a fresh line)
      is taken as a parity error and dropped: the read has its DATA;
    - DAT: the port's next DAT line (the WR_DATA of a write-back of a fresh dirty line; on an
      RC port its PutV at release) is kept and marked poisoned: it reaches memory poisoned;
    - SNP: the port's next snoop answer (port p owns a fresh line in M, another port asks
      for it: the forwarded line or its answer) is taken as a parity error: the request is
      answered once (data or RSPH_ERR) and SNP_TMO may follow (HN_TMO_SNP 64).
    Every case: CCP_PARITY, PORT p, TRK and ADDR zero; every port's background completes
    afterwards (the dropped COMP_ACK's entry is the home's to recover; REQ_TMO, SNP_TMO and
    CCP_TMO are allowed beside CCP_PARITY, as the pages do not yet say which recovery reports
    what)."""
    KIND = "inj_link_parity"
    SOURCE = "CCP_PARITY"
    SELS = ("CCP_PAR",)
    LINKS = ("REQ", "RSP", "DAT", "SNP")
    LINKS_RC = ("REQ", "DAT")   # an RC client sends no COMP_ACK for GetV and answers no snoop
    TMO = dict(FaultCampaignTest.TMO, snp=64)

    FIELDS = {F_LINK: "REQ"}
    ENCODINGS = {F_LINK: LINKS}

    def ports(self):
        return self.mesi_ports() + [p for p in range(self.cfg.n_ccp)
                                    if p not in self.mesi_ports()]

    async def inject(self, port, k, res):
        cache = self.env.ccp[port].cache
        links = self.LINKS_RC if cache.rc else self.LINKS
        if self.cfg.n_ccp == 1:
            links = tuple(x for x in links if x != "SNP")
        turn = (self.mode_idx * self.per_mode() + k) // len(self.ports())
        link = links[turn % len(links)]
        res.what = f"CCP_PAR on {link}, port {port}"
        drv = self.env.ccp[port].driver
        also = (1 << SRC["REQ_TMO"]) | (1 << SRC["SNP_TMO"]) | (1 << SRC["CCP_TMO"])
        await self.bg.pause()
        line = self.fresh_line()
        if link == "REQ":
            await self.arm(port, fields={F_LINK: link})
            self.env.scoreboard.expect_drop_next(port)
            txnid = self.take_txnid()
            t = self.now()
            drv.send_raw_req(D.REQ_GETS, txnid, line)
            m = await self.handshake(port, "req", t, txnid=txnid)
            if m is None:
                res.problems.append("the REQ was not taken")
                return None
            await self.raw_answer(port, txnid, res.what, res)
            return {"start": m.cycle, "bound": (1, MSG_BOUND), "port": port,
                    "after": self.sel_none()}
        self.err_lines.add(line)
        self.env.scoreboard.expect_fault_line(line)
        if link == "RSP":
            await self.arm(port, fields={F_LINK: link})
            t = self.now()
            task = cocotb.start_soon(cache.read(line))
            m = await self.handshake(port, "crsp", t)
            if m is None:
                res.problems.append("no client-to-home response after the read")
                return None
            return {"start": m.cycle, "bound": (1, MSG_BOUND), "port": port, "task": task,
                    "also": also, "after": self.sel_none(self.drop(port, line))}
        if link == "DAT":
            await cache.write(line, bytes([0x3C] * 8))
            await self.arm(port, fields={F_LINK: link})
            t = self.now()
            if cache.rc:
                task = cocotb.start_soon(cache.release())
            else:
                task = cocotb.start_soon(cache.evict(line))
            m = await self.handshake(port, "cdat", t)
            if m is None:
                res.problems.append("no DAT line for the write-back")
                return None
            return {"start": m.cycle - 1, "bound": (1, MSG_BOUND + 1), "port": port,
                    "task": task, "also": also,
                    "after": self.sel_none(self.written_poisoned(line, t))}
        # SNP: port p answers a snoop
        req_port = next(q for q in range(self.cfg.n_ccp) if q != port)
        if cache.rc:
            await cache.read(line)              # V copy; the reader's GetM invalidates it
        else:
            await cache.write(line, bytes([0x69] * 8))
        await self.arm(port, fields={F_LINK: link})
        rq = self.env.ccp[req_port].cache
        t = self.now()
        if rq.rc:
            task = cocotb.start_soon(rq.read(line))
        else:
            task = cocotb.start_soon(rq.write(line, bytes([0x96] * 8)))
        snp = await self.handshake(port, "snp", t, addr=line)
        if snp is None:
            res.problems.append(f"no snoop to port {port} for the line")
            return None
        ans = None
        for _ in range(ANSWER_WAIT // 5):
            got = [m for m in (self.env.msg_log.first(port=port, link=ln, since=snp.cycle)
                               for ln in ("crsp", "cdat")) if m is not None]
            if got:
                ans = min(got, key=lambda m: m.cycle)
                break
            await self.cycles(5)
        if ans is None:
            res.problems.append(f"port {port} gave no snoop answer")
            return None
        return {"start": ans.cycle - 1, "bound": (1, MSG_BOUND + 1), "port": port,
                "task": task, "also": also,
                "after": self.sel_none(self.drop([req_port, port], [line]))}

    written_poisoned = CcpParity.written_poisoned


# -- timeouts on a chosen entry -------------------------------------------------------------
class InjTmo(RegInjectTest):
    """A timeout of one kind on a chosen tracker entry: a read of a fresh line whose entry is
    seen first (the ARID of its AR for the request and memory kinds, the memory answering
    SLOW_READ['mem'] = 900 cycles after AR, below HN_TMO_MEM's reset value; the snoop's hid
    for the snoop kind, whose owner is made silent for the line), then HN_ERRINJ1 ENTRY =
    that entry and HN_ERRINJ.SEL for the kind (TMO_REQ, TMO_SNP, TMO_MEM; or TMO with
    HN_ERRINJ1 KIND): the entry's timer of that kind fires at
    once. Timers themselves are left at their reset values (far beyond the test's wait).
    Counted from the start of the HN_ERRINJ write: irq_fault within INJ_BOUND cycles (the
    APB write and its crossing, about 35 core cycles, then the pick, the report and the
    collector: doc/units/safety.rst, Latency).
    REQ_TMO: reported only, the read completes with its DATA; log PORT the requester, TRK the
    entry, ADDR the line. MEM_TMO: the read answered RSPH_ERR, log as for REQ_TMO, the late R
    then reported MEM_RESP. SNP_TMO: the read answered RSPH_ERR, log PORT the silent owner,
    TRK the entry, ADDR the line, the owner's line written to memory poisoned."""
    SLOW = SLOW_READ["mem"]     # below HN_TMO_MEM's reset value: no timeout of its own
    INJ_BOUND = 64
    TKIND = None            # "REQ", "SNP" or "MEM"

    @property
    def SELS(self):
        return (f"TMO_{self.TKIND}",) + (("TMO",) if self.TKIND == "REQ" else ())

    def fields_used(self):
        out = {F_ENTRY: 0}
        if f"TMO_{self.TKIND}" not in SEL and _field(ERRINJ1, F_KIND) is not None:
            out[F_KIND] = self.TKIND
        return out

    def target(self):
        return self.mesi_ports()[0]

    def ports(self):
        if self.TKIND != "SNP":
            return list(range(self.cfg.n_ccp))
        return [p for p in range(self.cfg.n_ccp) if p != self.target()] or [self.target()]

    async def inject(self, port, k, res):
        cache = self.env.ccp[port].cache
        line = self.fresh_line()
        res.what = f"HN_ERRINJ {self.TKIND} timeout on the entry of a read"
        await self.bg.pause()
        exp = {"addr": line, "port": port}
        if self.TKIND == "SNP":
            tgt = self.target()
            if tgt == port:
                res.problems.append("the snoop kind needs a second port")
                return None
            await self.env.ccp[tgt].cache.write(line, bytes([0xA5] * 8))
            self.drop_snoops.setdefault(tgt, set()).add(line)
            self.err_lines.add(line)
            self.env.scoreboard.expect_fault_line(line)
            t = self.now()
            task = cocotb.start_soon(cache.read(line))
            snp = await self.handshake(tgt, "snp", t, addr=line)
            if snp is None:
                res.problems.append(f"no snoop to port {tgt}")
                return None
            entry = snp.hid
            exp.update(port=tgt, answer=_err_answer(cache, line, t),
                       after=self.sel_none(self.owner_lost(tgt, port, line)))
        else:
            for m in self.env.mem:
                m.slow_reads(line, line + LINE, self.SLOW)
            if self.TKIND == "MEM":
                self.err_lines.add(line)
                self.env.scoreboard.expect_fault_line(line)
            t = self.now()
            task = cocotb.start_soon(cache.read(line))
            ar = await _wait_ar(self, line, t)
            if ar is None:
                res.problems.append("no AR for the read")
                return None
            entry = ar[1]
            if self.TKIND == "REQ":
                exp.update(answer=_normal_answer(cache, line, t),
                           after=self.sel_none(self.give_up(port, line)))
            else:
                exp.update(answer=_err_answer(cache, line, t), also=1 << SRC["MEM_RESP"],
                           after=self.sel_none(_chain(self.late_r(ar[0]),
                                                      self.give_up(port, line))))
        t_arm = await self.arm(fields={F_ENTRY: entry})
        exp.update(start=t_arm, bound=(1, self.INJ_BOUND), trk=entry, task=task)
        return exp

    owner_lost = SnpTmo.lost

    late_r = MemTmo.late_r


class InjTmoReq(InjTmo):
    KIND = "inj_tmo_req"
    SOURCE = "REQ_TMO"
    TKIND = "REQ"


class InjTmoSnp(InjTmo):
    KIND = "inj_tmo_snp"
    SOURCE = "SNP_TMO"
    TKIND = "SNP"


class InjTmoMem(InjTmo):
    KIND = "inj_tmo_mem"
    SOURCE = "MEM_TMO"
    TKIND = "MEM"


# -- memory error response, I/O protocol error, directory state ------------------------------
class InjMemResp(RegInjectTest):
    """HN_ERRINJ.SEL = MEM_RESP: the next memory read response is taken as an error
    response (SLVERR): a read of a fresh line gets its DATA poisoned; log MEM_RESP, TRK the
    read's ARID (its entry), ADDR the line, PORT zero; counted from the read's AR (the R
    comes after the memory's latency: LOOKUP_BOUND + 110)."""
    KIND = "inj_mem_resp"
    SOURCE = "MEM_RESP"
    SELS = ("MEM_RESP", "MEM_ERR")

    async def inject(self, port, k, res):
        cache = self.env.ccp[port].cache
        line = self.fresh_line()
        res.what = "HN_ERRINJ MEM_RESP, then a read"
        await self.bg.pause()
        await self.arm()
        t = self.now()
        task = cocotb.start_soon(cache.read(line))
        ar = await _wait_ar(self, line, t)
        if ar is None:
            res.problems.append("no AR for the read")
            return None

        def poisoned(result):
            return None if result[1] else "DATA of the read with the injected error not poisoned"

        return {"start": ar[0], "bound": (1, LOOKUP_BOUND + 110), "trk": ar[1], "addr": line,
                "task": task, "answer": poisoned,
                "after": self.sel_none(self.give_up(port, line))}


class InjIopProto(RegInjectTest):
    """HN_ERRINJ.SEL = IOP_PROTO, PORT = the I/O port: its next burst (a legal full-line
    INCR read) is answered as a protocol error, RRESP SLVERR on every beat; log IOP_PROTO,
    PORT {1, port} (SRC_IO_B set), TRK and ADDR zero; counted from the AR handshake."""
    KIND = "inj_iop_proto"
    SOURCE = "IOP_PROTO"
    SELS = ("IOP_PROTO", "IOP_ERR")

    def configure(self, cfg):
        super().configure(cfg)
        cfg.iop_raw = True
        cfg.io_model = True

    def ports(self):
        return list(range(self.cfg.n_iop))

    async def inject(self, port, k, res):
        probe = _start_probe(self)
        io = self.env.iop[port]
        db = self.cfg.params["IOP_DATA_W"] // 8
        line = self.fresh_line()
        length = LINE // db
        res.what = "HN_ERRINJ IOP_PROTO, then a full-line read"
        await self.arm(port)
        t = self.now()
        task = cocotb.start_soon(io.read(k % 4, line, length, db.bit_length() - 1, 1))
        start = None
        for _ in range(ANSWER_WAIT // 5):
            start = probe.first(port, "ar", line, t)
            if start is not None:
                break
            await self.cycles(5)
        if start is None:
            res.problems.append(f"no AR handshake on I/O port {port}")
            return None

        def answer(result):
            if len(result) != length:
                return f"{len(result)} R beats, expected {length}"
            bad = [r for _, r in result if r != D.AXI_RESP_SLVERR]
            return f"RRESP {bad[0]}, expected SLVERR" if bad else None

        return {"start": start, "bound": (1, MSG_BOUND), "port": (1 << D.SRC_IO_B) | port,
                "task": task, "answer": answer, "after": self.sel_none()}


class InjDirState(RegInjectTest):
    """HN_ERRINJ.SEL = DIR_STATE: the next lookup that hits is taken as a directory-state
    error: the first MESI-class port takes a fresh line in M, another port reads it.
    Expected: DIR_STATE (FATAL by HN_FLT_FATAL's reset value), ADDR the line, TRK not checked
    (seen only through an AR or a snoop), PORT zero; the read answered once (its line is
    lost to the model); CCP_ILLEGAL allowed beside it (as the campaign's dir_state)."""
    KIND = "inj_dir_state"
    SOURCE = "DIR_STATE"
    SELS = ("DIR_STATE",)

    def owner(self):
        return self.mesi_ports()[0]

    def ports(self):
        return [p for p in range(self.cfg.n_ccp) if p != self.owner()] or [self.owner()]

    async def inject(self, port, k, res):
        own = self.owner()
        oc = self.env.ccp[own].cache
        res.what = "HN_ERRINJ DIR_STATE, then a read of a held line"
        await self.bg.pause()
        line = self.fresh_line()
        self.err_lines.add(line)
        self.env.scoreboard.expect_fault_line(line)
        await oc.write(line, bytes([0x96] * 8))
        await self.arm()
        got = await self.start_read(port, line, res)
        if got is None:
            return None
        task, req = got
        return {"start": req.cycle, "bound": (1, LOOKUP_BOUND), "addr": line,
                "unchecked": ("trk",), "also": 1 << SRC["CCP_ILLEGAL"], "task": task,
                "after": self.sel_none(self.drop({own, port}, [line]))}


__all__ = ["RegInjectTest", "InjSfWay", "InjSfTag", "InjLinkParity", "InjTmoReq", "InjTmoSnp",
           "InjTmoMem", "InjMemResp", "InjIopProto", "InjDirState", "MODES"]
