"""Bench of the atomic unit (ehn_atomic), from doc/units/atomic.rst (Ports, Operations,
Poison, Pipelining and Latency, Ordering and Stalls) and the port declarations; expected
values from the reference model's ALU (dv/model/ehn_atomic.py), never from the RTL.

The bench plays the tracker (operand captures ``op_*`` of free entries), the ingress (the
write-data slot's line and poison in the cycle of ``op_valid_i``, on ``op_wd_port_o`` /
``op_wd_slot_o``), direct transfer (lines on ``ln_*``, valid held until ``ln_ready_o``, in a
random order of the captured entries, two cycles or more after their capture), the memory
interface (``wb_ready_i``) and the requester's DAT slot (``rt_ready_i``), with random ready
backpressure per side.

Checked every cycle (values read at a rising edge are those the design sampled there):
- ``op_wd_port_o`` / ``op_wd_slot_o`` equal ``op_port_i`` / ``op_slot_i`` while op_valid;
- ``op_rel_*`` pulses exactly one cycle after each capture with its port and slot;
- ``wb_*`` and ``rt_*`` in line-arrival order: entry, line address, data and poison of the
  result line, requester port, txnid, old line and its poison, as the model gives them;
  valid held and payload stable until ready;
- one ``done_*`` per write-back, exactly one cycle after its handshake, with its entry;
- nothing comes out that was not expected, and everything expected comes out.
"""

import random
from collections import deque

from cocotb.triggers import RisingEdge, Timer

from dv.env.ehn_defs import D
from dv.model.ehn_atomic import ALL_AOPS, LEGAL_AOPS, atomic_op, word_bytes, word_offset

LINE = 64
M512 = (1 << 512) - 1


def corner(bits):
    top = 1 << (bits - 1)
    return [0, 1, (1 << bits) - 1, top, top - 1]


class AtBench:
    def __init__(self, dut, seed, trk_depth, pa_w):
        self.dut = dut
        self.rng = random.Random(seed)
        self.trk_depth = trk_depth
        self.pa_w = pa_w
        self.errors = []
        self.cycle = 0
        self.free = deque(range(trk_depth))
        self.captured = {}        # entry -> op record, capture cycle
        self.ready_lines = []     # entries whose line may be sent
        self.exp_wb = deque()
        self.exp_rt = deque()
        self.exp_done = deque()   # (cycle, entry)
        self.rel_due = None
        self.ln_cur = None        # (entry, data, poison) held on ln_*
        self.wb_hold = None       # payload seen while stalled
        self.rt_hold = None
        self.ln_cycles = {}       # entry -> cycle of its ln handshake
        self.wb_lat = []          # cycles from ln handshake to first wb_valid
        self.ln_taken = 0
        self.rt_owed = {}         # entry -> True while its rt is not yet taken
        self.wb_owed = {}

    def err(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    # -- stimulus -------------------------------------------------------------------------
    def make_op(self, legal_only=False, poison_pct=5):
        rng = self.rng
        aop = rng.choice(LEGAL_AOPS if legal_only or rng.random() > 0.08 else ALL_AOPS)
        asize = rng.choice((D.ASIZE_32, D.ASIZE_64))
        n = word_bytes(asize)
        line_addr = rng.getrandbits(self.pa_w - 6) << 6
        addr = line_addr + rng.randrange(64)       # bits below the size are ignored
        off = word_offset(addr, asize)
        old = bytearray(rng.getrandbits(8) for _ in range(LINE))
        wd = bytearray(rng.getrandbits(8) for _ in range(LINE))   # junk off the lanes
        bits = 8 * n
        opd = rng.choice(corner(bits)) if rng.random() < 0.4 else rng.getrandbits(bits)
        if rng.random() < 0.3:
            opd = int.from_bytes(old[off:off + n], "little")       # CAS match, equal compare
        wd[off:off + n] = opd.to_bytes(n, "little")
        return {"aop": aop, "asize": asize, "addr": addr, "line": bytes(old),
                "wd": bytes(wd), "port": rng.randrange(1 << D.CCP_PORT_W),
                "txnid": rng.randrange(1 << D.CCP_TXN_W),
                "slot": rng.randrange(1 << D.CCP_WD_SLOT_W),
                "lp": rng.randrange(100) < poison_pct, "op": rng.randrange(100) < poison_pct}

    def drive_idle(self):
        d = self.dut
        d.op_valid_i.value = 0
        d.ln_valid_i.value = 0
        d.wb_ready_i.value = 0
        d.rt_ready_i.value = 0
        for name in ("op_trk_i", "op_port_i", "op_txnid_i", "op_addr_i", "op_aop_i",
                     "op_asize_i", "op_slot_i", "op_wd_data_i", "op_wd_poison_i", "ln_trk_i",
                     "ln_data_i", "ln_poison_i"):
            getattr(d, name).value = 0

    async def reset(self):
        d = self.dut
        from cocotb.clock import Clock
        import cocotb
        d.rst_n.value = 1
        self.drive_idle()
        await Timer(100, "ps")
        d.rst_n.value = 0
        cocotb.start_soon(Clock(d.clk, 2000, unit="ps").start(start_high=False))
        for _ in range(5):
            await RisingEdge(d.clk)
        d.rst_n.value = 1
        for _ in range(2):
            await RisingEdge(d.clk)

    # -- one cycle ----------------------------------------------------------------------
    def sample(self, cap, ln, wb_ready, rt_ready):
        """Check what the design did at this edge, given what was driven before it."""
        d = self.dut
        c = self.cycle
        if cap is not None:
            if int(d.op_wd_port_o.value) != cap["port"] or \
                    int(d.op_wd_slot_o.value) != cap["slot"]:
                self.err("op_wd_port_o / op_wd_slot_o differ from op_port_i / op_slot_i")
        rel = int(d.op_rel_valid_o.value)
        if self.rel_due is not None:
            port, slot = self.rel_due
            if not rel or int(d.op_rel_port_o.value) != port or \
                    int(d.op_rel_slot_o.value) != slot:
                self.err(f"op_rel expected one cycle after the capture (port {port} slot "
                         f"{slot}), got valid {rel}")
        elif rel:
            self.err("op_rel_valid_o with no capture in the cycle before")
        self.rel_due = (cap["port"], cap["slot"]) if cap is not None else None
        # done
        dv = int(d.done_valid_o.value)
        if self.exp_done and self.exp_done[0][0] == c:
            _, trk = self.exp_done.popleft()
            if not dv or int(d.done_trk_o.value) != trk:
                self.err(f"done expected for entry {trk} one cycle after its write-back, got "
                         f"valid {dv}")
            else:
                self.release(trk, "wb")
        elif dv:
            self.err(f"done_valid_o for entry {int(d.done_trk_o.value)} with no write-back "
                     f"handshake in the cycle before")
        # line input
        taken = None
        if ln is not None and int(d.ln_ready_o.value):
            taken = ln[0]
            self.ln_cycles[taken] = c
            self.ln_taken += 1
        # outputs
        self.side(d, "wb", wb_ready, self.exp_wb)
        self.side(d, "rt", rt_ready, self.exp_rt)
        return taken

    def side(self, d, name, ready, exp):
        valid = int(getattr(d, f"{name}_valid_o").value)
        hold = getattr(self, f"{name}_hold")
        if not valid:
            if hold is not None:
                self.err(f"{name}_valid_o fell before ready")
            setattr(self, f"{name}_hold", None)
            return
        if name == "wb":
            got = (int(d.wb_trk_o.value), int(d.wb_line_o.value), int(d.wb_data_o.value),
                   int(d.wb_poison_o.value))
        else:
            got = (int(d.rt_trk_o.value), int(d.rt_port_o.value), int(d.rt_txnid_o.value),
                   int(d.rt_data_o.value), int(d.rt_poison_o.value))
        if hold is not None and hold != got:
            self.err(f"{name} payload changed while stalled")
        if not exp:
            self.err(f"{name}_valid_o with nothing expected: {got[:2]}")
            setattr(self, f"{name}_hold", None)
            return
        if hold is None and name == "wb":
            trk = got[0]
            if trk in self.ln_cycles:
                self.wb_lat.append(self.cycle - self.ln_cycles.pop(trk))
        if not ready:
            setattr(self, f"{name}_hold", got)
            return
        want = exp.popleft()
        setattr(self, f"{name}_hold", None)
        if got != want:
            labels = ("entry", "line", "data", "poison") if name == "wb" else \
                ("entry", "port", "txnid", "data", "poison")
            diff = [f"{lab} {g:#x} expected {w:#x}" for lab, g, w in zip(labels, got, want)
                    if g != w]
            self.err(f"{name} of entry {want[0]}: " + "; ".join(diff))
        if name == "wb":
            self.exp_done.append((self.cycle + 1, want[0]))
        else:
            self.release(want[0], "rt")

    def release(self, trk, side):
        owed = self.wb_owed if side == "wb" else self.rt_owed
        owed.pop(trk, None)
        if trk not in self.wb_owed and trk not in self.rt_owed and trk in self.captured:
            del self.captured[trk]
            self.free.append(trk)

    def expect(self, trk, op):
        res = atomic_op(op["line"], op["wd"], op["addr"], op["aop"], op["asize"],
                        line_poison=op["lp"], opd_poison=op["op"])
        line = (op["addr"] >> 6) & ((1 << (self.pa_w - 6)) - 1)
        self.exp_wb.append((trk, line, int.from_bytes(res.new_line, "little"),
                            int(res.write_poison)))
        self.exp_rt.append((trk, op["port"], op["txnid"],
                            int.from_bytes(res.old_line, "little"), int(res.ret_poison)))
        self.wb_owed[trk] = True
        self.rt_owed[trk] = True

    # -- runs -------------------------------------------------------------------------------
    async def run(self, n_ops, cap_prob=0.5, ln_prob=0.7, wb_prob=1.0, rt_prob=1.0,
                  legal_only=False, poison_pct=5, max_cycles=200000, lines_after_all=False):
        """n_ops operations; with lines_after_all every capture comes first, then the
        lines (for the rate test)."""
        d = self.dut
        rng = self.rng
        issued = 0
        cap = ln = None
        wb_ready = rt_ready = 0
        while issued < n_ops or self.captured or self.ln_cur is not None:
            await RisingEdge(d.clk)
            self.cycle += 1
            if self.cycle > max_cycles:
                self.err(f"cycle watchdog: {len(self.captured)} operations unfinished")
                return
            taken = self.sample(cap, ln, wb_ready, rt_ready)
            if taken is not None:
                self.expect(taken, self.captured[taken][0])
                self.ln_cur = None
            # next cycle's inputs
            cap = None
            if issued < n_ops and self.free and rng.random() < cap_prob:
                trk = self.free.popleft()
                cap = self.make_op(legal_only, poison_pct)
                self.captured[trk] = (cap, self.cycle)
                self.ready_lines.append(trk)
                issued += 1
                d.op_valid_i.value = 1
                d.op_trk_i.value = trk
                d.op_port_i.value = cap["port"]
                d.op_txnid_i.value = cap["txnid"]
                d.op_addr_i.value = cap["addr"]
                d.op_aop_i.value = cap["aop"]
                d.op_asize_i.value = cap["asize"]
                d.op_slot_i.value = cap["slot"]
                d.op_wd_data_i.value = int.from_bytes(cap["wd"], "little")
                d.op_wd_poison_i.value = int(cap["op"])
            else:
                d.op_valid_i.value = 0
            if self.ln_cur is None and not (lines_after_all and issued < n_ops):
                due = [t for t in self.ready_lines if self.captured[t][1] + 1 < self.cycle]
                if due and rng.random() < ln_prob:
                    trk = rng.choice(due)
                    self.ready_lines.remove(trk)
                    op = self.captured[trk][0]
                    self.ln_cur = (trk, int.from_bytes(op["line"], "little"), int(op["lp"]))
            ln = self.ln_cur
            d.ln_valid_i.value = int(ln is not None)
            if ln is not None:
                d.ln_trk_i.value = ln[0]
                d.ln_data_i.value = ln[1]
                d.ln_poison_i.value = ln[2]
            wb_ready = int(rng.random() < wb_prob)
            rt_ready = int(rng.random() < rt_prob)
            d.wb_ready_i.value = wb_ready
            d.rt_ready_i.value = rt_ready
        for _ in range(4):
            await RisingEdge(d.clk)
            self.cycle += 1
            self.sample(None, None, 1, 1)
        if self.exp_wb or self.exp_rt or self.exp_done:
            self.err(f"never seen: {len(self.exp_wb)} write-backs, {len(self.exp_rt)} "
                     f"returns, {len(self.exp_done)} done events")
