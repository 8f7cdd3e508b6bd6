"""The fault kinds of the campaign (dv/tests/top/ehn_fault_campaign.py), one class each; a
test file test_fault_<kind>.py runs one of them.

Expected behaviour, per kind, from the pages named:

- ccp_parity (CCP_PARITY; doc/units/ingress.rst, "Parity and illegal messages"): in turn a
  raw REQ with one field flipped (each of opcode, txnid, addr, aop, asize, crd, par in turn)
  answered one RSPH_ERR with the received txnid; a raw COMP_ACK with its opcode, hid or
  parity flipped (hid TRK_DEPTH - 1, a victim entry no requester holds), dropped; a
  write-back whose WR_DATA has dpar (beat 1), cpar or poison (beat 0) flipped, written
  poisoned. Log: PORT the port, TRK and ADDR zero.
- ccp_illegal (CCP_ILLEGAL; same page): a raw REQ with opcode 9 to 14, answered RSPH_ERR; a
  raw crsp with opcode 5 to 7, dropped; a raw cdat line with opcode 3, dropped; a raw GetS
  with crd = 1 while the port has no credit, answered RSPH_ERR. Log: PORT, TRK and ADDR zero.
- mem_resp (MEM_RESP; doc/units/safety.rst, doc/coherent_port.rst DAT poison): a read of a
  line that the memory answers SLVERR or DECERR (in turn): DATA poisoned; log TRK = the
  read's ARID (the tracker entry), ADDR the line, PORT zero. Counted from the R last beat.
- mem_tmo (MEM_TMO; safety.rst, Timeouts): a read of a line the memory answers SLOW_READ
  cycles after AR, with HN_TMO_MEM = 400: the requester answered RSPH_ERR; log PORT the
  requester, TRK the ARID, ADDR the line; counted from the AR handshake. The late R is
  dropped and reported: afterwards HN_FLT_STATUS.MEM_RESP and HN_FLT_OVF.OVF are set.
- snp_tmo (SNP_TMO; safety.rst, Timeouts): the first MESI-class port takes a fresh line and
  is made silent for it (its snoops for that line never reach the client cache, so it never
  answers them); another port asks for the line: a read (GetS, GetV: Fwd-GetS to the
  owner), a GetM or, from an RC port holding the line V, a PutV (Fwd-GetM). HN_TMO_SNP = 64.
  The requester is answered RSPH_ERR; the silent owner's line is written to memory
  poisoned; log PORT the silent port, TRK the snoop's hid, ADDR the line; counted from the
  snoop's handshake. The line is lost afterwards (the model's expect_fault_line).
- req_tmo (REQ_TMO; safety.rst, Timeouts and Error injection): in turn HN_ERRINJ.SEL = TMO
  with the background paused, then a read (the next pick takes the lowest armed entry,
  which is that read's; counted from its REQ handshake, LOOKUP_BOUND), and a read that the
  memory answers 1500 cycles after AR with HN_TMO_REQ = 1000 and HN_TMO_MEM = 0 (counted
  from the REQ handshake). Report only: the read completes with its DATA; HN_ERRINJ.SEL
  reads NONE after the injection. Log: PORT the requester, TRK the read's ARID, ADDR.
- sf_corr (SF_CORR; safety.rst, Error injection): HN_ERRINJ.SEL = SF_SGL with the
  background paused, then a read: it completes normally (the error is corrected); class
  CORR; SEL reads NONE afterwards. PORT, TRK and ADDR are not checked: the page's table
  marks them "--" (logged as zero) while its "As connected" list gives the lookup's
  requester, entry and line for an event with a lookup result.
- sf_uncorr (SF_UNCORR; safety.rst, Error injection; doc/units/snoop_filter.rst, Error
  injection): HN_ERRINJ.SEL = SF_DBL with the background paused, then a read of a fresh
  line: the filter flips two bits of the PLRU code word of that lookup's row read (no way is
  poisoned), so the read is served normally; class FATAL by HN_FLT_FATAL's reset value,
  fault_n low; log PORT the requester, TRK the read's ARID (its entry), ADDR the line; SEL
  reads NONE afterwards.
- inj_ccp_par (CCP_PARITY by HN_ERRINJ.SEL = CCP_PAR, PORT = p; safety.rst, Error
  injection): with the background paused, a raw GetS with good parity on port p is taken
  as a parity error: answered RSPH_ERR (the model's expect_drop_next), log PORT p; SEL
  reads NONE afterwards.
"""

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SEL, SRC
from dv.env.ehn_regmodel import MAP
from dv.model import ehn_rules as R
from dv.tests.top.ehn_fault_campaign import (ANSWER_WAIT, LINE, LOOKUP_BOUND, MODES,
                                             MSG_BOUND, RAW_TXNIDS, REQ_FLIPS, RESET_TMO,
                                             SHORT_TMO, SLOW_READ, FaultCampaignTest,
                                             tmo_bound)

SRC_MEM_RESP = SRC["MEM_RESP"]


def _err_answer(cache, line, since):
    def check(_result):
        hits = [x for x in cache.err_answers if x[1] == line and x[2] >= since]
        return None if len(hits) == 1 else (f"expected one RSPH_ERR for line {line:#x}, "
                                            f"got {len(hits)}")
    return check


def _normal_answer(cache, line, since):
    def check(_result):
        hits = [x for x in cache.err_answers if x[1] == line and x[2] >= since]
        return None if not hits else f"RSPH_ERR for line {line:#x}: expected its normal answer"
    return check


def _ar_of(test, line, since):
    for m in test.env.mem:
        for cyc, arid, addr in m.ar_cycles:
            if addr == line and cyc >= since:
                return cyc, arid
    return None


async def _wait_ar(test, line, since, cycles=400):
    for _ in range(cycles // 5):
        got = _ar_of(test, line, since)
        if got is not None:
            return got
        await test.cycles(5)
    return None


class CcpParity(FaultCampaignTest):
    KIND = "ccp_parity"
    SOURCE = "CCP_PARITY"

    async def inject(self, port, k, res):
        drv = self.env.ccp[port].driver
        cache = self.env.ccp[port].cache
        n = len(self.ports())
        turn = k // n
        v = turn % 3
        t = self.now()
        if v == 0:
            flip = REQ_FLIPS[(turn // 3) % len(REQ_FLIPS)]
            res.what = f"REQ with {flip} flipped"
            txnid = self.take_txnid()
            drv.send_raw_req(D.REQ_GETS, txnid, self.fresh_line(), flip=flip)
            m = await self.handshake(port, "req", t, bad_par=True)
            if m is None:
                res.problems.append("the corrupt REQ was not taken")
                return None
            await self.raw_answer(port, m.txnid, res.what, res)
            return {"start": m.cycle, "bound": (1, MSG_BOUND), "port": port}
        if v == 1:
            flip = ("crsp_opcode", "crsp_hid", "crsp_par")[(turn // 3) % 3]
            res.what = f"COMP_ACK with {flip} flipped"
            drv.send_raw_crsp(D.RSPC_COMP_ACK, self.cfg.trk_depth - 1, flip=flip)
            m = await self.handshake(port, "crsp", t, bad_par=True)
            if m is None:
                res.problems.append("the corrupt crsp was not taken")
                return None
            return {"start": m.cycle, "bound": (1, MSG_BOUND), "port": port}
        beat, field = ((1, "cdat_dpar"), (0, "cdat_cpar"), (0, "cdat_poison"))[(turn // 3) % 3]
        res.what = f"WR_DATA with {field} flipped in beat {beat}"
        await self.bg.pause([port])
        if cache.rc:
            await cache.release()      # the background's dirty lines first: only the
        line = self.fresh_line()       # fault line's PutV may carry the corrupt line
        await cache.write(line, bytes(range(8)))
        drv.corrupt("cdat", D.DATC_WR_DATA, field, beat=beat)
        t = self.now()
        if cache.rc:
            await cache.release()
            await cache.acquire()
        else:
            await cache.evict(line)
        m = await self.handshake(port, "cdat", t, bad_par=True)
        if m is None:
            res.problems.append("the corrupt WR_DATA was not taken")
            return None
        # the event may come from beat 0, one cycle before the line's last beat
        return {"start": m.cycle - 1, "bound": (1, MSG_BOUND + 1), "port": port,
                "after": self.written_poisoned(line, t)}

    def written_poisoned(self, line, since):
        async def after(res):
            for _ in range(100):
                if any(a == line and p for m in self.env.mem for a, p in m.write_log):
                    return
                await self.cycles(10)
            res.problems.append(f"the write-back of {line:#x} with bad WR_DATA parity did "
                                f"not reach memory poisoned")
        return after


class CcpIllegal(FaultCampaignTest):
    KIND = "ccp_illegal"
    SOURCE = "CCP_ILLEGAL"

    async def inject(self, port, k, res):
        drv = self.env.ccp[port].driver
        n = len(self.ports())
        turn = k // n
        v = turn % 4
        t = self.now()
        sb = self.env.scoreboard
        if v == 3 and sb is not None and any(sb.model.ingress.credits_left(port).values()):
            v = 0                       # a credit is outstanding: crd = 1 would be legal
        if v == 0:
            opcode = 9 + (turn // 4) % 6
            res.what = f"REQ opcode {opcode}"
            txnid = self.take_txnid()
            drv.send_raw_req(opcode, txnid, self.fresh_line())
            m = await self.handshake(port, "req", t, txnid=txnid)
            if m is None:
                res.problems.append("the REQ was not taken")
                return None
            await self.raw_answer(port, txnid, res.what, res)
            return {"start": m.cycle, "bound": (1, MSG_BOUND), "port": port}
        if v == 1:
            opcode = 5 + (turn // 4) % 3
            res.what = f"crsp opcode {opcode}"
            drv.send_raw_crsp(opcode, 0)
            m = await self.handshake(port, "crsp", t, opcode=opcode)
            if m is None:
                res.problems.append("the crsp was not taken")
                return None
            return {"start": m.cycle, "bound": (1, MSG_BOUND), "port": port}
        if v == 2:
            res.what = "cdat opcode 3"
            drv.send_raw_line(3, 0, bytes(LINE))
            m = await self.handshake(port, "cdat", t, opcode=3)
            if m is None:
                res.problems.append("the cdat line was not taken")
                return None
            return {"start": m.cycle - 1, "bound": (1, MSG_BOUND + 1), "port": port}
        res.what = "GetS with crd = 1 and no credit"
        txnid = self.take_txnid()
        drv.send_raw_req(D.REQ_GETS, txnid, self.fresh_line(), crd=1)
        m = await self.handshake(port, "req", t, txnid=txnid)
        if m is None:
            res.problems.append("the REQ was not taken")
            return None
        await self.raw_answer(port, txnid, res.what, res)
        return {"start": m.cycle, "bound": (1, MSG_BOUND), "port": port}


class MemResp(FaultCampaignTest):
    KIND = "mem_resp"
    SOURCE = "MEM_RESP"

    async def inject(self, port, k, res):
        cache = self.env.ccp[port].cache
        resp = D.AXI_RESP_SLVERR if (k // len(self.ports())) % 2 == 0 else D.AXI_RESP_DECERR
        res.what = f"read answered RRESP {resp}"
        line = self.fresh_line()
        for m in self.env.mem:
            m.inject_error(line, line + LINE, resp)
        t = self.now()
        n_err = len(self.rprobe.err_beats)
        task = cocotb.start_soon(cache.read(line))
        ar = await _wait_ar(self, line, t)
        if ar is None:
            res.problems.append("no AR for the line")
            return None
        for _ in range(200):
            if len(self.rprobe.err_beats) > n_err:
                break
            await self.cycles(5)
        beats = [b for b in self.rprobe.err_beats[n_err:] if b[1] == ar[1]]
        if not beats:
            res.problems.append("no R last beat with the error response seen")
            return None

        def poisoned(result):
            return None if result[1] else "DATA of the failed read not poisoned"

        return {"start": beats[0][0], "bound": (1, MSG_BOUND), "trk": ar[1], "addr": line,
                "task": task, "answer": poisoned, "after": self.give_up(port, line)}



class MemTmo(FaultCampaignTest):
    KIND = "mem_tmo"
    SOURCE = "MEM_TMO"
    TMO = dict(RESET_TMO, mem=SHORT_TMO["mem"])

    async def inject(self, port, k, res):
        cache = self.env.ccp[port].cache
        res.what = f"read answered {SLOW_READ['mem']} cycles after AR"
        line = self.fresh_line()
        for m in self.env.mem:
            m.slow_reads(line, line + LINE, SLOW_READ["mem"])
        self.err_lines.add(line)
        self.env.scoreboard.expect_fault_line(line)
        t = self.now()
        task = cocotb.start_soon(cache.read(line))
        ar = await _wait_ar(self, line, t)
        if ar is None:
            res.problems.append("no AR for the line")
            return None
        return {"start": ar[0], "bound": tmo_bound(self.TMO["mem"]), "port": port,
                "trk": ar[1], "addr": line, "also": 1 << SRC_MEM_RESP, "task": task,
                "answer": _err_answer(cache, line, t), "after": self.late_r(ar[0])}

    def late_r(self, ar_cycle):
        async def after(res):
            wait = ar_cycle + SLOW_READ["mem"] + 60 - self.now()
            if wait > 0:
                await self.cycles(wait)
            status = await self.regs.status()
            if not (status >> SRC_MEM_RESP) & 1:
                res.problems.append(f"the late R after the memory timeout was not reported "
                                    f"(HN_FLT_STATUS {status:#x} without MEM_RESP)")
            if not await self.regs.overflow():
                res.problems.append("HN_FLT_OVF.OVF not set by the late R's MEM_RESP")
        return after


class SnpTmo(FaultCampaignTest):
    KIND = "snp_tmo"
    SOURCE = "SNP_TMO"
    TMO = dict(RESET_TMO, snp=SHORT_TMO["snp"])

    def target(self):
        return self.mesi_ports()[0]

    def ports(self):
        return [p for p in range(self.cfg.n_ccp) if p != self.target()]

    async def inject(self, port, k, res):
        tgt = self.target()
        tc = self.env.ccp[tgt].cache
        rc = self.env.ccp[port].cache
        line = self.fresh_line()
        v = (k // len(self.ports())) % 2
        self.err_lines.add(line)
        await self.bg.pause([port])       # no background release of the fault line
        if v == 1 and rc.rc:
            await rc.read(line)              # V copy first (GetV of an I line: GV1)
        await tc.write(line, bytes([0xA5] * 8))    # the owner: M
        self.drop_snoops.setdefault(tgt, set()).add(line)
        self.env.scoreboard.expect_fault_line(line)
        t = self.now()
        if v == 0:
            res.what = "read of a line whose owner is silent (Fwd-GetS)"
            task = cocotb.start_soon(rc.read(line))
        elif rc.rc:
            res.what = "PutV of a line whose owner is silent (Fwd-GetM)"
            await rc.write(line, bytes([0x5A] * 8))
            task = cocotb.start_soon(rc.release())
        else:
            res.what = "GetM of a line whose owner is silent (Fwd-GetM)"
            task = cocotb.start_soon(rc.write(line, bytes([0x5A] * 8)))
        snp = await self.handshake(tgt, "snp", t, addr=line)
        if snp is None:
            res.problems.append(f"no snoop to port {tgt} for the line")
            return None
        return {"start": snp.cycle, "bound": tmo_bound(self.TMO["snp"]), "port": tgt,
                "trk": snp.hid, "addr": line, "task": task,
                "answer": _err_answer(rc, line, t), "after": self.lost(tgt, port, line)}

    def lost(self, tgt, port, line):
        async def after(res):
            for _ in range(60):
                if any(a == line and p for m in self.env.mem for a, p in m.write_log):
                    break
                await self.cycles(10)
            else:
                res.problems.append(f"the silent owner's line {line:#x} was not written to "
                                    f"memory poisoned")
            self.drop_snoops[tgt].discard(line)
            await self.env.ccp[tgt].cache.evict(line)
            # an RC requester whose PutV failed keeps the line dirty (the error closes the
            # request only); the test's client drops it, so that no later release sends it
            ln = self.env.ccp[port].cache.lines.get(line)
            if ln is not None and self.env.ccp[port].cache.rc:
                ln.dirty_be = 0
                ln.state = "I"
        return after


class ReqTmo(FaultCampaignTest):
    KIND = "req_tmo"
    SOURCE = "REQ_TMO"
    TMO = dict(RESET_TMO, req=SHORT_TMO["req"], mem=0)

    async def inject(self, port, k, res):
        cache = self.env.ccp[port].cache
        line = self.fresh_line()
        v = (k // len(self.ports())) % 2
        if v == 0:
            res.what = "HN_ERRINJ TMO, then a read"
            await self.bg.pause()
            await self.regs.inject("TMO")
            for m in self.env.mem:
                m.slow_reads(line, line + LINE, 300)
            bound = (1, LOOKUP_BOUND)
        else:
            res.what = f"read answered {SLOW_READ['req']} cycles after AR"
            for m in self.env.mem:
                m.slow_reads(line, line + LINE, SLOW_READ["req"])
            bound = tmo_bound(self.TMO["req"])
        t = self.now()
        task = cocotb.start_soon(cache.read(line))
        req = await self.handshake(port, "req", t, addr=line)
        ar = await _wait_ar(self, line, t)
        if req is None or ar is None:
            res.problems.append("no REQ or AR for the read")
            return None
        return {"start": req.cycle, "bound": bound, "port": port, "trk": ar[1], "addr": line,
                "task": task, "answer": _normal_answer(cache, line, t),
                "after": self.give_up(port, line, sel_none=v == 0)}


class SfCorr(FaultCampaignTest):
    KIND = "sf_corr"
    SOURCE = "SF_CORR"
    INJECT = "SF_SGL"
    UNCHECKED = ("port", "trk", "addr")

    async def inject(self, port, k, res):
        cache = self.env.ccp[port].cache
        line = self.fresh_line()
        res.what = f"HN_ERRINJ {self.INJECT}, then a read"
        await self.bg.pause()
        if self.INJECT == "SF_DBL":
            # way 0 of the read's set is recovered (doc/units/snoop_filter.rst, Error
            # injection): the line it holds, if any, is recalled from every MESI-class port
            self.env.scoreboard.expect_sf_dbl(self.cfg.sf_sets,
                                              (line >> 6) & (self.cfg.sf_sets - 1))
        await self.regs.inject(self.INJECT)
        t = self.now()
        task = cocotb.start_soon(cache.read(line))
        req = await self.handshake(port, "req", t, addr=line)
        ar = await _wait_ar(self, line, t)
        if req is None or ar is None:
            res.problems.append("no REQ or AR for the read")
            return None
        return {"start": req.cycle, "bound": (1, LOOKUP_BOUND), "port": port, "trk": ar[1],
                "addr": line, "unchecked": self.UNCHECKED, "task": task,
                "answer": _normal_answer(cache, line, t),
                "after": self.give_up(port, line, sel_none=True)}


class SfUncorr(SfCorr):
    KIND = "sf_uncorr"
    SOURCE = "SF_UNCORR"
    INJECT = "SF_DBL"
    UNCHECKED = ()


class InjCcpPar(FaultCampaignTest):
    KIND = "inj_ccp_par"
    SOURCE = "CCP_PARITY"

    async def inject(self, port, k, res):
        drv = self.env.ccp[port].driver
        res.what = "HN_ERRINJ CCP_PAR, then a raw GetS"
        await self.bg.pause()
        await self.regs.inject("CCP_PAR", port)
        self.env.scoreboard.expect_drop_next(port)
        txnid = self.take_txnid()
        t = self.now()
        drv.send_raw_req(D.REQ_GETS, txnid, self.fresh_line())
        m = await self.handshake(port, "req", t, txnid=txnid)
        if m is None:
            res.problems.append("the REQ was not taken")
            return None
        await self.raw_answer(port, txnid, res.what, res)
        return {"start": m.cycle, "bound": (1, MSG_BOUND), "port": port,
                "after": self.sel_none()}

    def sel_none(self):
        async def after(res):
            sel = await self.regs.inject_sel()
            if sel != SEL["NONE"]:
                res.problems.append(f"HN_ERRINJ.SEL reads {sel} after the injection")
        return after



class AxiProbe:
    """Handshake cycles of the I/O ports' AR and AW channels and of the memory ports' B
    channel with an error response (the start events of IOP_PROTO and MEM_RESP on B)."""

    def __init__(self, dut, n_iop, n_mem, cycle):
        self.iop = [dut.g_iop[i] for i in range(n_iop)]
        self.mem = [dut.g_mem[m] for m in range(n_mem)]
        self.cycle = cycle
        self.addr = []               # (cycle, I/O port, "ar" / "aw", address)
        self.b_err = []              # (cycle, memory port, BID)

    async def run(self, clk):
        while True:
            await RisingEdge(clk)
            for i, g in enumerate(self.iop):
                for ch in ("ar", "aw"):
                    if int(getattr(g, f"iop_{ch}valid").value) and \
                            int(getattr(g, f"iop_{ch}ready").value):
                        self.addr.append((self.cycle(), i, ch,
                                          int(getattr(g, f"iop_{ch}addr").value)))
            for m, g in enumerate(self.mem):
                if int(g.mem_bvalid.value) and int(g.mem_bready.value) and \
                        int(g.mem_bresp.value):
                    self.b_err.append((self.cycle(), m, int(g.mem_bid.value)))

    def first(self, iop, ch, addr, since):
        for cyc, i, c, a in self.addr:
            if i == iop and c == ch and a == addr and cyc >= since:
                return cyc
        return None


def _start_probe(test):
    if getattr(test, "axi_probe", None) is None:
        test.axi_probe = AxiProbe(test.env.dut, test.cfg.n_iop, test.cfg.n_mem, test.now)
        cocotb.start_soon(test.axi_probe.run(test.env.dut.clk))
    return test.axi_probe


class IopProto(FaultCampaignTest):
    """IOP_PROTO from an I/O port (doc/units/iobridge.rst, Burst handling and Errors and
    faults; doc/units/safety.rst, Fault sources): bursts the bridge answers with SLVERR for
    a protocol violation (reserved AxBURST 3, AxSIZE above the data width, FIXED with
    AxLEN > 0, WRAP with an illegal AxLEN, INCR crossing 4 KiB) on AR and on AW, and an
    exclusive read and write (AxLOCK = 1: answered OKAY as a normal access). Log: PORT the
    I/O port as a requester ({1, port}: SRC_IO_B set); TRK and ADDR zero (the bridge gives
    no address with its event: the page's record list). Counted from the AR or AW
    handshake."""
    KIND = "iop_proto"
    SOURCE = "IOP_PROTO"
    VARIANTS = ("ar_burst3", "aw_burst3", "ar_size", "aw_size", "ar_fixed_len", "ar_wrap_len",
                "aw_incr_4k", "ar_excl", "aw_excl")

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
        max_size = db.bit_length() - 1
        v = self.VARIANTS[(k // len(self.ports())) % len(self.VARIANTS)]
        res.what = f"I/O burst {v}"
        line = self.fresh_line()
        ch = v[:2]
        addr, length, size, burst, lock, want = line, 1, max_size, 1, 0, D.AXI_RESP_SLVERR
        if v.endswith("burst3"):
            burst = 3
        elif v.endswith("size"):
            size = max_size + 1
        elif v == "ar_fixed_len":
            burst, length = 0, 4
        elif v == "ar_wrap_len":
            burst, length = 2, 5
        elif v == "aw_incr_4k":
            addr = (line | 0xFC0) & ~0x3F   # the last line of its 4 KiB page
            line = addr
            length = 2 * LINE // db         # two lines: into the next page
        else:
            lock, length, want = 1, LINE // db, D.AXI_RESP_OKAY
        t = self.now()
        if ch == "ar":
            task = cocotb.start_soon(io.read(k % 4, addr, length, size, burst, lock=lock))
        else:
            beats = [int.from_bytes(bytes([k & 0xFF] * db), "little")] * length
            strbs = [(1 << db) - 1] * length
            task = cocotb.start_soon(io.write(k % 4, addr, length, size, burst, beats, strbs,
                                              lock=lock))
        start = None
        for _ in range(ANSWER_WAIT // 5):
            start = probe.first(port, ch, addr, t)
            if start is not None:
                break
            await self.cycles(5)
        if start is None:
            res.problems.append(f"no {ch.upper()} handshake on I/O port {port}")
            return None
        exp_data = bytes(self.env.store.line(line)) if v == "ar_excl" else None

        def answer(result):
            if ch == "aw":
                return None if result == want else f"BRESP {result}, expected {want}"
            if len(result) != length:
                return f"{len(result)} R beats, expected {length}"
            bad = [r for _, r in result if r != want]
            if bad:
                return f"RRESP {bad[0]}, expected {want}"
            if exp_data is not None:
                got = b"".join(d.to_bytes(db, "little") for d, _ in result)
                if got != exp_data:
                    return "exclusive read data differs from memory"
            return None

        return {"start": start, "bound": (1, MSG_BOUND),
                "port": (1 << D.SRC_IO_B) | port, "task": task, "answer": answer}


class MemBresp(FaultCampaignTest):
    """MEM_RESP on B (doc/units/memory_interface.rst, B responses, errors and freeing;
    doc/units/safety.rst, Fault sources): a write-back (PutM, or the RC port's PutV at
    release) whose first B is SLVERR or DECERR: reported with ADDR the write's line and
    TRK zero, the write issued once more and then finished (two writes of the line reach
    memory, the line not poisoned); in every fourth injection both attempts fail (the write
    abandoned: reported again, memory's copy unknown, the line lost to the model). Counted
    from the first B with the error."""
    KIND = "mem_bresp"
    SOURCE = "MEM_RESP"

    async def inject(self, port, k, res):
        probe = _start_probe(self)
        cache = self.env.ccp[port].cache
        turn = k // len(self.ports())
        resp = D.AXI_RESP_SLVERR if turn % 2 == 0 else D.AXI_RESP_DECERR
        lost = turn % 4 == 3
        res.what = f"write-back answered BRESP {resp}" + (" twice" if lost else " once")
        await self.bg.pause([port])
        if cache.rc:
            await cache.release()
        line = self.fresh_line()
        await cache.write(line, bytes([0xC3 ^ (k & 0xFF)] * 8))
        if lost:
            self.err_lines.add(line)
            self.env.scoreboard.expect_fault_line(line)
        for m in self.env.mem:
            m.inject_error(line, line + LINE, resp, kinds=("write",), count=2 if lost else 1)
        n_b = len(probe.b_err)
        n_w = sum(1 for m in self.env.mem for a, _ in m.write_log if a == line)
        t = self.now()
        if cache.rc:
            task = cocotb.start_soon(cache.release())
        else:
            task = cocotb.start_soon(cache.evict(line))
        start = None
        for _ in range(ANSWER_WAIT // 5):
            if len(probe.b_err) > n_b:
                start = probe.b_err[n_b][0]
                break
            await self.cycles(5)
        if start is None:
            res.problems.append("no B with the error response seen")
            return None
        return {"start": start, "bound": (1, MSG_BOUND), "trk": 0, "addr": line,
                "task": task, "after": self.retried(line, n_w, n_b, lost, t)}

    def retried(self, line, n_w, n_b, lost, since):
        async def after(res):
            for _ in range(200):
                w = sum(1 for m in self.env.mem for a, _ in m.write_log if a == line)
                if w - n_w >= 2:
                    break
                await self.cycles(10)
            writes = [p for m in self.env.mem for a, p in m.write_log if a == line][n_w:]
            if len(writes) != 2:
                res.problems.append(f"{len(writes)} writes of {line:#x} reached memory after "
                                    f"the B error, expected 2 (the write and its retry)")
            elif not lost and any(writes):
                res.problems.append(f"the retried write of {line:#x} was poisoned")
            if lost:
                await self.cycles(MSG_BOUND + 4)
                if len(self.axi_probe.b_err) - n_b != 2:
                    res.problems.append("the retry's B error was not seen")
                if not await self.regs.overflow():
                    res.problems.append("HN_FLT_OVF.OVF not set by the retry's MEM_RESP")
        return after


IDLE_POLLS = 200


class IsoAuto(FaultCampaignTest):
    """HN_CTRL.ISO_AUTO (doc/units/safety.rst, Fault collector and Port isolation;
    doc/registers.rst): with ISO_AUTO = 1 and CCP_PARITY in HN_FLT_FATAL, a raw GetS with
    bad parity on port p is answered RSPH_ERR (its received txnid) and logged CCP_PARITY,
    class FATAL, PORT p, and sets HN_ISO bit p; then p's next request is fenced (RSPH_ERR,
    no new fault source), p's client is reset (its lines lost to the model), the background
    paused until HN_ISO_SWEEP.BUSY reads 0 and HN_STATUS.IDLE 1, HN_ISO_CLR written with bit
    p and HN_ISO read back 0 (the page's way of leaving isolation), and p reads a fresh line
    with its normal answer."""
    KIND = "iso_auto"
    SOURCE = "CCP_PARITY"

    async def program(self):
        await super().program()
        fatal = self.regs.fatal | (1 << SRC["CCP_PARITY"])
        await self.regs.set_fatal(fatal)
        ctrl = MAP.field("HN_CTRL", "EN").put(0, 1)
        ctrl = MAP.field("HN_CTRL", "ISO_AUTO").put(ctrl, 1)
        await self.regs.write("HN_CTRL", ctrl)

    async def inject(self, port, k, res):
        drv = self.env.ccp[port].driver
        res.what = "REQ with bad parity, ISO_AUTO"
        await self.bg.pause([port])
        txnid = self.take_txnid()
        t = self.now()
        drv.send_raw_req(D.REQ_GETS, txnid, self.fresh_line(), flip="req_par")
        m = await self.handshake(port, "req", t, bad_par=True)
        if m is None:
            res.problems.append("the corrupt REQ was not taken")
            return None
        await self.raw_answer(port, m.txnid, res.what, res)
        return {"start": m.cycle, "bound": (1, MSG_BOUND), "port": port,
                "after": self.isolated(port)}

    def isolated(self, port):
        async def after(res):
            regs = self.regs
            iso = await regs.iso()
            if iso != 1 << port:
                res.problems.append(f"HN_ISO reads {iso:#x} after a fatal CCP_PARITY of port "
                                    f"{port} with ISO_AUTO, expected {1 << port:#x}")
            cache = self.env.ccp[port].cache
            fresh = self.fresh_line()
            self.err_lines.add(fresh)
            self.env.scoreboard.expect_fault_line(fresh)
            t = self.now()
            task = cocotb.start_soon(cache.read(fresh))
            for _ in range(ANSWER_WAIT // 10):
                if task.done():
                    break
                await self.cycles(10)
            hits = [x for x in cache.err_answers if x[1] == fresh and x[2] >= t]
            if not task.done() or len(hits) != 1:
                res.problems.append(f"the isolated port's read: {len(hits)} RSPH_ERR "
                                    f"(expected one, fenced at the ingress)")
                if not task.done():
                    res.hang = True
                    return
            status = await regs.status()
            if status & ~(1 << SRC["CCP_PARITY"]):
                res.problems.append(f"HN_FLT_STATUS {status:#x} after the fenced request: a "
                                    f"source other than CCP_PARITY")
            # leave isolation: the client is reset, then software clears the bit
            # the directory still names the reset client for the lines it held (no isolation
            # sweep): a later recall of one reaches the client in I, which answers without
            # data (the page's reset client; the agent's lost_lines)
            for ln in self.bg.lines(port):
                self.err_lines.add(ln)
                self.env.scoreboard.expect_fault_line(ln)
                self.shadow.pop(ln, None)
                cache.lost_lines.add(ln)
            self.bg.gen[port] += 1
            agent = self.env.ccp[port]
            agent.reset()
            agent.cache.free_ids = type(agent.cache.free_ids)(
                t for t in agent.cache.free_ids if t not in RAW_TXNIDS)
            agent.driver.start_ready()
            # the page: after the client's reset, wait for the isolation sweep and
            # HN_STATUS.IDLE, then release the port (HN_ISO_CLR, refused while the sweep runs)
            await self.bg.pause()
            left, done = await regs.wait_sweep_done()
            if not done:
                res.problems.append(f"HN_ISO_SWEEP.BUSY still 1 after {len(left)} reads")
            idle = MAP.field("HN_STATUS", "IDLE")
            for _ in range(IDLE_POLLS):
                if idle.get(await regs.read("HN_STATUS")) == 1:
                    break
            else:
                res.problems.append(f"HN_STATUS.IDLE not 1 in {IDLE_POLLS} reads after the "
                                    f"isolated client's reset (background paused)")
            await regs.iso_clr(1 << port)
            iso = await regs.iso()
            if iso:
                res.problems.append(f"HN_ISO reads {iso:#x} after HN_ISO_CLR of port {port}")
            again = self.fresh_line()
            data, poison = await cache.read(again)
            if data != bytes(self.env.store.line(again)) or poison:
                res.problems.append(f"port {port} after leaving isolation: read of "
                                    f"{again:#x} returned other data or poison")
            if cache.rc:
                await cache.acquire()
            else:
                await cache.evict(again)
        return after


class DirState(FaultCampaignTest):
    """DIR_STATE (doc/units/safety.rst, Fault sources: "illegal directory state read"):
    the first MESI-class port takes a fresh line (DIR_EM, owner itself); a test-only force of
    the snoop filter's RAM model (ehn_sf_inject.py, never a switch in the product) rewrites
    that way's code word with good ECC and a state code the directory mode has no state for
    (all eight codes are used, so the mode decides what is illegal: O in MESI and MESIF, F in
    MOESI); another port then reads the line. Expected: DIR_STATE with TRK and ADDR the
    lookup's line (TRK not checked: the lookup's entry is seen only through an AR or a
    snoop, which the page does not say the request makes), class FATAL by HN_FLT_FATAL's
    reset value; the read answered once (any answer: the line is lost to the model);
    counted from the read's REQ handshake (LOOKUP_BOUND). The owner keeps its copy (its
    directory way is not trusted)."""
    KIND = "dir_state"
    SOURCE = "DIR_STATE"
    BAD = {D.PROTO_MESI: "O", D.PROTO_MOESI: "F", D.PROTO_MESIF: "O"}

    def owner(self):
        return self.mesi_ports()[0]

    def ports(self):
        return [p for p in range(self.cfg.n_ccp) if p != self.owner()]

    async def inject(self, port, k, res):
        from dv.tests.top.ehn_sf_inject import SfInject
        if getattr(self, "sf_inject", None) is None:
            self.sf_inject = SfInject(self.env.dut, self.cfg)
        own = self.owner()
        oc = self.env.ccp[own].cache
        rc = self.env.ccp[port].cache
        bad = self.BAD[MODES[self.mode_idx]]
        res.what = f"directory way of the line forced to state {bad}"
        await self.bg.pause([own, port])
        line = self.fresh_line()
        await oc.write(line, bytes([0x96] * 8))
        await self.cycles(20)
        st, owner, sharers = self.env.scoreboard.model.lines[line >> 6].dir()
        self.err_lines.add(line)
        self.env.scoreboard.expect_fault_line(line)
        try:
            self.sf_inject.force_state(line >> 6, st, owner, sharers, R.DIR_CODES[bad])
        except AssertionError as exc:
            res.problems.append(f"the directory way could not be forced: {exc}")
            return None
        t = self.now()
        task = cocotb.start_soon(rc.read(line))
        req = await self.handshake(port, "req", t, addr=line)
        if req is None:
            res.problems.append("no REQ for the read")
            return None

        async def after(_res):
            if rc.rc:
                await rc.acquire()

        return {"start": req.cycle, "bound": (1, LOOKUP_BOUND), "addr": line,
                "unchecked": ("trk",), "also": 1 << SRC["CCP_ILLEGAL"], "task": task,
                "after": after}

