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

Cycle count: per injection about 1,000 to 3,000 cycles (set-up, detection, the answer, the
background's progress window of at most 4,000; the memory timeout kind waits for its late R,
900 cycles), PER_MODE = 3 per mode in edge-pair (9 in all, about 15,000 to 30,000 cycles) and
PER_MODE_LARGE = 1 per mode in soc-cluster (3 in all, about 6,000 to 12,000 cycles with the
three clearing sweeps and bring-ups: 10 to 40 s there).
"""

import cocotb

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SEL, SRC
from dv.env.ehn_regmodel import MAP, reg_has
from dv.tests.top.ehn_fault_campaign import (ANSWER_WAIT, LINE, LOOKUP_BOUND, MODES,
                                             MSG_BOUND, SLOW_READ, FaultCampaignTest)
from dv.tests.top.ehn_fault_kinds import (MemTmo, SnpTmo, _err_answer, _normal_answer,
                                          _start_probe, _wait_ar)

ERRINJ1 = "HN_ERRINJ1"
# the register map's names for what an injection selects: (candidate field names)
F_WAY = ("WAY",)
F_WORD = ("WORD",)
F_ENTRY = ("ENTRY",)
F_ENTRY_SEL = ("ENTRY_SEL",)
F_LINK = ("LINK",)
F_KIND = ("KIND",)          # a field of HN_ERRINJ: the timer kind of TMO
# The codes of the selection fields, typed in from the register page (HN_ERRINJ.KIND,
# HN_ERRINJ1.WORD and LINK), used where the description gives a field no enumeration.
PAGE_CODES = {
    "KIND": {"REQ": 0, "SNP": 1, "MEM": 2},
    "WORD": {"STATE": 0, "SHARERS": 1, "TAG": 2},
    "LINK": {"REQ": 0, "RSP": 1, "DAT": 2, "SNP": 3},
}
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
    """A field's value given as a number or as a name of the field's encoding (the
    description's enumeration, else the page's codes)."""
    if isinstance(value, int):
        return value
    if not f.encode:
        return PAGE_CODES.get(f.name, {}).get(value)
    return MAP.enum(f.encode).get(value)


class RegInjectTest(FaultCampaignTest):
    PER_MODE = 3
    PER_MODE_LARGE = 1
    SELS = ()               # candidate SEL names, the first the description has is used
    FIELDS = {}             # HN_ERRINJ1 field candidates -> value (int or encoding name)
    ERRINJ_FIELDS = {}      # HN_ERRINJ fields beside SEL and PORT (KIND)
    ENCODINGS = {}          # HN_ERRINJ1 field candidates -> every encoding name the kind uses

    def plan_problems(self):
        """What the register description lacks for this kind (empty: the kind can run)."""
        out = []
        if not any(s in SEL for s in self.SELS):
            out.append(f"HN_ERRINJ.SEL has none of {', '.join(self.SELS)} in the register "
                       f"description (values: {', '.join(sorted(SEL))})")
        for reg, used in ((ERRINJ1, self.fields_used()), ("HN_ERRINJ", self.ERRINJ_FIELDS)):
            for names, value in used.items():
                if not reg_has(reg):
                    out.append(f"{reg} is not in the register description")
                    break
                f = _field(reg, names)
                if f is None:
                    out.append(f"{reg} has no field {' or '.join(names)}")
                elif _encode(f, value) is None:
                    out.append(f"{reg}.{f.name} has no encoding {value}")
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
        val = MAP.field("HN_ERRINJ", "SEL").put(0, SEL[sel])
        val = MAP.field("HN_ERRINJ", "PORT").put(val, port)
        for names, value in self.ERRINJ_FIELDS.items():
            f = _field("HN_ERRINJ", names)
            val = f.put(val, _encode(f, value))
        t = self.now()
        await self.regs.write("HN_ERRINJ", val)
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
    """Two data bits of a way's state word (WORD = STATE: the two low bits of its state
    field; WORD = SHARERS: sharer bits 0 and 1): the first MESI-class port takes SF_WAYS
    lines of a fresh set in M (every way of the set holds one of them); HN_ERRINJ1 WAY = w
    and WORD (ways and words in turn over the modes); HN_ERRINJ.SEL = SF_DBL; another port (or
    the owner, with a single port) reads one of the set's lines, whose lookup reads way w.
    Expected (doc/units/safety.rst, Error injection and Fault sources): SF_UNCORR (FATAL by
    HN_FLT_FATAL's reset value), PORT the reader, ADDR the read's line (the lookup's), TRK not
    checked (seen only through an AR or a snoop); and WAY = w, ASET 0: the way is what
    locates a directory error (the safety work's requirement that every fault record
    carries what locates it, a directory error its set and way), although the safety
    page's source table gives SF_UNCORR no WAY (logged 0), so this check fails for w > 0
    until the record carries the way. Way w is recovered (its line recalled from every
    MESI-class port), so the read is answered once, with its data or RSPH_ERR (when it is
    the way's line); every line of the set is lost to the model afterwards."""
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
        oc = self.env.ccp[self.owner()].cache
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
        line = lines[k % len(lines)]
        got = await self.start_read(port, line, res)
        if got is None:
            return None
        task, req = got
        return {"start": req.cycle, "bound": (1, LOOKUP_BOUND), "port": port, "addr": line,
                "unchecked": ("trk",), "task": task,
                "after": self.sel_none(self.located(way, lines, s, port))}

    def located(self, way, lines, s, port):
        async def after(res):
            log = await self.regs.read_log()
            got_way = await self.log_field("WAY")
            aset = await self.log_field("ASET")
            if got_way != way or aset != 0:
                res.problems.append(f"record {log.text()} WAY {got_way} ASET {aset}: expected "
                                    f"WAY {way} (the injected way of set {s}), ASET 0")
            await self.drop({self.owner(), port}, lines)(res)
        return after


class InjSfTag(InjSfWay):
    """Two data bits of a way's tag word: as InjSfWay with WORD = TAG. Expected
    (doc/units/safety.rst, Error injection: SF_DBL raises SF_UNCORR and makes a tag-lost way,
    DIR_TAG, its set fenced until software clears the way): SF_UNCORR and DIR_TAG in
    HN_FLT_STATUS; the log holds whichever came first (SF_UNCORR when both come in one cycle:
    the lowest source is logged): a DIR_TAG record with WAY = w and, the line not being known,
    ASET = 1 and the set index in ADDR's line-address bits (PORT and TRK zero); or an
    SF_UNCORR record as in InjSfWay (PORT the reader, ADDR the read's line). The read is
    answered once (a hit served, a miss RSPH_ERR). Then HN_SF_CLR (SET s, WAY w) clears the
    way, BUSY is read until 0; the set's lines are lost to the model."""
    KIND = "inj_sf_tag"
    SOURCE = "DIR_TAG"
    WORDS = ("TAG",)

    async def inject(self, port, k, res):
        exp = await super().inject(port, k, res)
        if exp is not None:
            exp["also"] = 1 << SRC["SF_UNCORR"]
            exp["reader"] = port
        return exp

    async def check_log(self, exp, expect_ovf, res):
        log = await self.regs.read_log()
        status = await self.regs.status()
        both = (1 << SRC["SF_UNCORR"]) | (1 << SRC["DIR_TAG"])
        if status & both != both:
            res.problems.append(f"HN_FLT_STATUS {status:#x}: SF_UNCORR and DIR_TAG expected")
        if expect_ovf or log.src != SRC["SF_UNCORR"]:
            exp.update(port=None, addr=None, unchecked=("port", "trk", "addr"))
            return await super().check_log(exp, expect_ovf, res)
        # SF_UNCORR logged first: its record is checked as that source's
        self.SOURCE = "SF_UNCORR"
        exp.update(port=exp["reader"], also=1 << SRC["DIR_TAG"])
        try:
            return await super().check_log(exp, expect_ovf, res)
        finally:
            self.SOURCE = "DIR_TAG"

    def located(self, way, lines, s, port):
        async def after(res):
            log = await self.regs.read_log()
            got_way = await self.log_field("WAY")
            aset = await self.log_field("ASET")
            if log.src == SRC["DIR_TAG"] and (got_way != way or aset != 1 or
                                              (log.addr >> 6) != s):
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
    """CCP_PAR with HN_ERRINJ1 LINK and PORT p (doc/units/safety.rst, Error injection: the
    parity bit of the port's next message on that link inverted; the intake drops it,
    CCP_PARITY with PORT p), the links in turn per port:
    - REQ: a raw GetS: one RSPH_ERR with its txnid (the model's expect_drop_next);
    - DAT: the WR_DATA of a write-back of a fresh dirty line (on an RC port its PutV at
      release) with its control parity inverted: the write-back is answered once (PUT_ACK or
      RSPH_ERR) and the line is lost to the model; the ingress's pairing bound may end the
      request (CCP_TMO allowed, doc/units/ingress.rst, Recovery: 2 to 3 periods of
      HN_TMO_ING);
    - SNP (two MESI-class ports p and q; not in edge-pair, which has one): p and q read a
      fresh line (p E, then both S), HN_TMO_SNP 64, then q writes it: p's INV_ACK is dropped,
      the snoop timeout ends q's write (SNP_TMO allowed beside CCP_PARITY), answered once.
    RSP (a COMP_ACK dropped) is the test inj_link_rsp (InjLinkRsp), apart: the safety page
    lists it as a known weakness (the entry waits until reset). Every case: TRK and ADDR
    zero; every port's background completes afterwards."""
    KIND = "inj_link_parity"
    SOURCE = "CCP_PARITY"
    SELS = ("CCP_PAR",)
    LINKS = ("REQ", "DAT", "SNP")
    LINKS_RC = ("REQ", "DAT")   # an RC client answers no Inv
    TMO = dict(FaultCampaignTest.TMO, snp=64)
    FIELDS = {F_LINK: "REQ"}

    @property
    def ENCODINGS(self):
        return {F_LINK: self.LINKS}

    def ports(self):
        return self.mesi_ports() + [p for p in range(self.cfg.n_ccp)
                                    if p not in self.mesi_ports()]

    def links(self, port):
        if self.env.ccp[port].cache.rc or len(self.mesi_ports()) < 2:
            return tuple(x for x in self.LINKS if x in self.LINKS_RC)
        return self.LINKS

    async def inject(self, port, k, res):
        cache = self.env.ccp[port].cache
        links = self.links(port)
        turn = (self.mode_idx * self.per_mode() + k) // len(self.ports())
        link = links[turn % len(links)]
        res.what = f"CCP_PAR on {link}, port {port}"
        also = (1 << SRC["SNP_TMO"]) | (1 << SRC["CCP_TMO"])
        await self.bg.pause()
        line = self.fresh_line()
        if link == "REQ":
            return await self.on_req(port, line, res)
        self.err_lines.add(line)
        self.env.scoreboard.expect_fault_line(line)
        if link == "DAT":
            if cache.rc:
                # An RC release writes back every dirty line: release the background's first,
                # so that the next DAT message of the port is the fresh line's PutV.
                await cache.release()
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
                    "task": task, "also": also, "after": self.sel_none()}
        # SNP: p's INV_ACK for q's write
        q = next(x for x in self.mesi_ports() if x != port)
        qc = self.env.ccp[q].cache
        await cache.read(line)
        await qc.read(line)
        await self.arm(port, fields={F_LINK: link})
        t = self.now()
        task = cocotb.start_soon(qc.write(line, bytes([0x96] * 8)))
        snp = await self.handshake(port, "snp", t, addr=line)
        if snp is None:
            res.problems.append(f"no snoop to port {port} for the line")
            return None
        ans = None
        for _ in range(ANSWER_WAIT // 5):
            ans = self.env.msg_log.first(port=port, link="crsp", since=snp.cycle)
            if ans is not None:
                break
            await self.cycles(5)
        if ans is None:
            res.problems.append(f"port {port} gave no snoop answer on RSP")
            return None
        return {"start": ans.cycle, "bound": (1, MSG_BOUND), "port": port, "task": task,
                "also": also, "after": self.sel_none(self.drop([port, q], [line]))}

    async def on_req(self, port, line, res):
        drv = self.env.ccp[port].driver
        await self.arm(port, fields={F_LINK: "REQ"})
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


class InjLinkRsp(InjLinkParity):
    """CCP_PAR with LINK = RSP on a MESI-class port p: the COMP_ACK of p's read of a fresh
    line has its parity inverted and is dropped (CCP_PARITY, PORT p); the read has its DATA.
    What the issue of this round asks: the erroneous transaction answered or reported and the
    port's later traffic complete, the home idle at the end. The safety page lists the
    dropped COMP_ACK as a known weakness (its entry waits until reset; the request timer
    reports REQ_TMO, allowed here, but does not end it), so this test fails until that
    recovery exists: the port's next request of the line, its replacement, waits behind the
    entry (the campaign's hang bound) and the end-of-test idle check finds the entry."""
    KIND = "inj_link_rsp"
    LINKS = ("RSP",)
    LINKS_RC = ()

    def ports(self):
        return self.mesi_ports()

    def links(self, port):
        return self.LINKS

    async def inject(self, port, k, res):
        cache = self.env.ccp[port].cache
        res.what = f"CCP_PAR on RSP (a COMP_ACK), port {port}"
        await self.bg.pause()
        line = self.fresh_line()
        self.err_lines.add(line)
        self.env.scoreboard.expect_fault_line(line)
        await self.arm(port, fields={F_LINK: "RSP"})
        t = self.now()
        task = cocotb.start_soon(cache.read(line))
        m = await self.handshake(port, "crsp", t)
        if m is None:
            res.problems.append("no COMP_ACK after the read")
            return None
        return {"start": m.cycle, "bound": (1, MSG_BOUND), "port": port, "task": task,
                "also": 1 << SRC["REQ_TMO"],
                "after": self.sel_none(self.drop([port], [line]))}


# -- timeouts on a chosen entry -------------------------------------------------------------
class InjTmo(RegInjectTest):
    """A timeout of one kind on a chosen tracker entry: a read of a fresh line whose entry is
    seen first (the ARID of its AR for the request and memory kinds, the memory answering
    SLOW_READ['mem'] = 900 cycles after AR, below HN_TMO_MEM's reset value; the snoop's hid
    for the snoop kind, whose owner is made silent for the line), then HN_ERRINJ1 ENTRY =
    that entry with ENTRY_SEL = 1, and HN_ERRINJ.SEL = TMO with KIND the timer kind (REQ, SNP,
    MEM; doc/units/safety.rst, Error injection): the entry's timer of that kind fires at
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

    SELS = ("TMO",)
    FIELDS = {F_ENTRY_SEL: 1, F_ENTRY: 0}

    @property
    def ERRINJ_FIELDS(self):
        return {F_KIND: self.TKIND}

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
    """HN_ERRINJ.SEL = MEM_RESP, PORT = the memory port of a read's AR (armed once the AR is
    seen, within the memory's 100-cycle latency; the background is paused, so the read's R
    is the port's next): its RRESP is forced to SLVERR in front of the memory interface
    (doc/units/safety.rst, Error injection), so the read's DATA is poisoned; log MEM_RESP, TRK
    the read's ARID (its entry), ADDR the line, PORT zero; counted from the AR (the R comes
    after the memory's latency: bound 100 + LOOKUP_BOUND + 40)."""
    KIND = "inj_mem_resp"
    SOURCE = "MEM_RESP"
    SELS = ("MEM_RESP",)

    async def inject(self, port, k, res):
        cache = self.env.ccp[port].cache
        line = self.fresh_line()
        self.err_lines.add(line)
        self.env.scoreboard.expect_fault_line(line)
        res.what = "HN_ERRINJ MEM_RESP on the memory port of a read"
        await self.bg.pause()
        t = self.now()
        task = cocotb.start_soon(cache.read(line))
        ar = None
        for _ in range(80):
            ar = next(((m.port, cyc, arid) for m in self.env.mem
                       for cyc, arid, addr in m.ar_cycles if addr == line and cyc >= t), None)
            if ar is not None:
                break
            await self.cycles(5)
        if ar is None:
            res.problems.append("no AR for the read")
            return None
        mport, cyc, arid = ar
        await self.arm(mport)

        def poisoned(result):
            return None if result[1] else "DATA of the read with the injected error not poisoned"

        return {"start": cyc, "bound": (1, 100 + LOOKUP_BOUND + 40), "trk": arid, "addr": line,
                "task": task, "answer": poisoned,
                "after": self.sel_none(self.give_up(port, line))}


class InjIopProto(RegInjectTest):
    """HN_ERRINJ.SEL = IOP_PROTO, PORT = the I/O port: the ARLOCK of its next AR (a legal
    full-line INCR read) is forced to 1, so the bridge takes it as an exclusive access
    (doc/units/safety.rst, Error injection; doc/units/iobridge.rst: answered as a normal
    access, OKAY with the memory's data): log IOP_PROTO, PORT {1, port} (SRC_IO_B set), TRK
    and ADDR zero; counted from the AR handshake."""
    KIND = "inj_iop_proto"
    SOURCE = "IOP_PROTO"
    SELS = ("IOP_PROTO",)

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
        exp_data = bytes(self.env.store.line(line))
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
            bad = [r for _, r in result if r != D.AXI_RESP_OKAY]
            if bad:
                return f"RRESP {bad[0]}, expected OKAY (an exclusive read answered normally)"
            got = b"".join(d.to_bytes(db, "little") for d, _ in result)
            return None if got == exp_data else "read data differs from memory"

        return {"start": start, "bound": (1, MSG_BOUND), "port": (1 << D.SRC_IO_B) | port,
                "task": task, "answer": answer, "after": self.sel_none()}


class InjDirState(RegInjectTest):
    """HN_ERRINJ.SEL = DIR_STATE: the next snoop-filter hit in DIR_EM, DIR_O or DIR_F is seen
    by the DIR_STATE check with its owner's sharer bit clear (doc/units/safety.rst, Error
    injection: the directory itself is not changed): the first MESI-class port takes a
    fresh line in M, another port reads it. Expected: DIR_STATE (FATAL by HN_FLT_FATAL's
    reset value), ADDR the line, TRK not checked (seen only through an AR or a snoop), PORT
    zero, no other source; the read served normally (its data checked by the scoreboard)."""
    KIND = "inj_dir_state"
    SOURCE = "DIR_STATE"
    SELS = ("DIR_STATE",)

    def owner(self):
        return self.mesi_ports()[0]

    def ports(self):
        return [p for p in range(self.cfg.n_ccp) if p != self.owner()] or [self.owner()]

    async def inject(self, port, k, res):
        own = self.owner()
        res.what = "HN_ERRINJ DIR_STATE, then a read of a held line"
        await self.bg.pause()
        line = self.fresh_line()
        await self.env.ccp[own].cache.write(line, bytes([0x96] * 8))
        await self.arm()
        got = await self.start_read(port, line, res)
        if got is None:
            return None
        task, req = got
        return {"start": req.cycle, "bound": (1, LOOKUP_BOUND), "addr": line,
                "unchecked": ("trk",), "task": task,
                "answer": _normal_answer(self.env.ccp[port].cache, line, req.cycle),
                "after": self.sel_none(self.drop({own, port}, [line]))}


__all__ = ["RegInjectTest", "InjSfWay", "InjSfTag", "InjLinkParity", "InjLinkRsp", "InjTmoReq",
           "InjTmoSnp", "InjTmoMem", "InjMemResp", "InjIopProto", "InjDirState", "MODES"]
