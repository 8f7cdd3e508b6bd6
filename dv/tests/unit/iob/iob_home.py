"""The home side of the I/O bridge's unit bench, from doc/units/iobridge.rst (Ports, Read flow,
Write flow, Stalls), never from rtl/iob.

Per cycle (values read at a rising edge are those the design sampled there):
- ``iob_req_*``: ready at random (``req_ready``); each request taken is matched, in order per
  port and side, with the next line piece the bench expects (``expect_piece``): its line,
  opcode, ``src = {1, port}``, txnid bit 5 (PutV) and, for a PutV, the full-line flag;
- GetV: after 3 to ``lat_max`` cycles its line goes out on the port's ``dat_*`` stream, two
  beats in a row, with a home ID from a pool of TRK_DEPTH; ``poison_pct`` of them poisoned on
  one beat, ``err_pct`` answered RSPH_ERR on ``hrsp_*`` instead; one ``cack_*`` pulse must
  follow beat 1 of every line, naming its home ID, before the ID is used again;
- PutV: after 2 to ``lat_max`` cycles its slot is read on ``wd_rd_*`` (port from src, txnid)
  and the data and byte enables of the next cycle must be the piece's (bytes of its beats
  under their strobes); they are merged into the home image and RSPH_COMP follows; or, for
  ``err_pct``, RSPH_ERR without a read;
- the line data of a GetV is the home image's at the time it is sent.
"""

import random
from collections import deque

from dv.env.ehn_defs import D

LINE = 64


def _set_field(vec, idx, width, value):
    mask = ((1 << width) - 1) << (idx * width)
    return (vec & ~mask) | ((value & ((1 << width) - 1)) << (idx * width))


class IobHome:
    def __init__(self, dut, n_iop, trk_depth, image, rng, errors, lat_max=60,
                 req_ready=0.8, poison_pct=2, err_pct=2):
        self.dut = dut
        self.n_iop = n_iop
        self.trk_w = (trk_depth - 1).bit_length()
        self.image = image
        self.rng = rng
        self.errors = errors
        self.lat_max = lat_max
        self.req_ready = req_ready
        self.poison_pct = poison_pct
        self.err_pct = err_pct
        self.cycle = 0
        self.pieces = {(p, s): deque() for p in range(n_iop) for s in ("rd", "wr")}
        self.hids = deque(range(trk_depth))
        self.due = []                      # (cycle, kind, payload)
        self.dat_q = [deque() for _ in range(n_iop)]
        self.cack_due = [deque() for _ in range(n_iop)]   # home IDs whose cack is due
        self.hrsp_q = deque()
        self.rd_q = deque()
        self.rd_issued = None      # read driven this cycle: the design samples it at the edge
        self.rd_pending = None     # read sampled: its data is read at the next edge
        self.ready = 0
        self.counts = {"getv": 0, "putv": 0, "poison": 0, "err": 0, "cack": 0}
        self.busy_txn = set()

    def err(self, text):
        self.errors(f"home, cycle {self.cycle}: {text}")

    def expect_piece(self, port, side, piece):
        """piece: dict with line, and for writes 'data' (64 bytes) and 'be', and a 'mark'
        callable(kind) the home calls with 'poison' or 'err' when it answers so."""
        self.pieces[(port, side)].append(piece)

    def idle(self):
        d = self.dut
        d.iob_req_ready_i.value = 0
        d.dat_valid_i.value = 0
        d.dat_txnid_i.value = 0
        d.dat_hid_i.value = 0
        d.dat_beat_i.value = 0
        d.dat_data_i.value = 0
        d.dat_poison_i.value = 0
        d.dat_err_i.value = 0
        d.hrsp_valid_i.value = 0
        d.hrsp_port_i.value = 0
        d.hrsp_opcode_i.value = 0
        d.hrsp_txnid_i.value = 0
        d.wd_rd_valid_i.value = 0
        d.wd_rd_port_i.value = 0
        d.wd_rd_txnid_i.value = 0

    def outstanding(self):
        return bool(self.due or any(self.dat_q) or self.hrsp_q or self.rd_q or
                    self.rd_pending or self.rd_issued or any(self.cack_due))

    def step(self):
        """One rising edge: check, then drive the next cycle."""
        d = self.dut
        self.cycle += 1
        self._sample(d)
        self._drive(d)

    def _sample(self, d):
        # a read driven in cycle t is sampled at the edge ending t; its data is read at the
        # next edge (valid in t+1)
        if self.rd_pending is not None:
            self._slot_data(d, *self.rd_pending)
        self.rd_pending, self.rd_issued = self.rd_issued, None
        self._sample_rest(d)

    def _slot_data(self, d, port, txnid, piece):
        data = int(d.wd_rd_data_o.value).to_bytes(LINE, "little")
        be = int(d.wd_rd_be_o.value)
        if be != piece["be"]:
            self.err(f"I/O port {port} PutV txnid {txnid:#x} line {piece['line']:#x}: "
                     f"byte enables {be:#018x}, expected {piece['be']:#018x}")
        bad = [i for i in range(LINE) if (piece["be"] >> i) & 1 and data[i] !=
               piece["data"][i]]
        if bad:
            self.err(f"I/O port {port} PutV line {piece['line']:#x}: data differs at "
                     f"bytes {bad[:8]}")
        for i in range(LINE):
            if (be >> i) & 1:
                self.image.set_byte(piece["line"] + i, data[i])
        self._later(1, 5, "hrsp", (port, D.RSPH_COMP, txnid))

    def _sample_rest(self, d):
        cv = int(d.cack_valid_o.value)
        if cv:
            trk = int(d.cack_trk_o.value)
            for p in range(self.n_iop):
                if (cv >> p) & 1:
                    hid = (trk >> (p * self.trk_w)) & ((1 << self.trk_w) - 1)
                    if not self.cack_due[p] or self.cack_due[p][0] != hid:
                        self.err(f"I/O port {p}: COMP_ACK for entry {hid}, expected "
                                 f"{list(self.cack_due[p])[:1] or 'none'}")
                    else:
                        self.cack_due[p].popleft()
                        self.hids.append(hid)
                        self.counts["cack"] += 1
        if self.ready and int(d.iob_req_valid_o.value):
            self._request(d)

    def _request(self, d):
        src = int(d.iob_req_src_o.value)
        opc = int(d.iob_req_opcode_o.value)
        txnid = int(d.iob_req_txnid_o.value)
        addr = int(d.iob_req_addr_o.value)
        port = src & ((1 << D.SRC_IO_B) - 1)
        if not (src >> D.SRC_IO_B) & 1 or port >= self.n_iop:
            self.err(f"request source {src:#x} is not an I/O port's")
            return
        side = "rd" if opc == D.REQ_GETV else "wr" if opc == D.REQ_PUTV else None
        if side is None:
            self.err(f"request opcode {opc} from I/O port {port}")
            return
        if ((txnid >> 5) & 1) != (side == "wr"):
            self.err(f"I/O port {port} {side} request txnid {txnid:#x}: bit 5 must be "
                     f"{int(side == 'wr')}")
        if (port, txnid) in self.busy_txn:
            self.err(f"I/O port {port} txnid {txnid:#x} reused while outstanding")
        self.busy_txn.add((port, txnid))
        q = self.pieces[(port, side)]
        if not q:
            self.err(f"I/O port {port} {side} request for line {addr:#x} with no piece "
                     f"expected")
            return
        piece = q.popleft()
        if addr != piece["line"]:
            self.err(f"I/O port {port} {side} request line {addr:#x}, expected the next "
                     f"piece's line {piece['line']:#x}")
        if side == "wr" and int(d.iob_req_full_o.value) != int(piece["be"] == (1 << 64) - 1):
            self.err(f"I/O port {port} PutV line {addr:#x}: full-line flag "
                     f"{int(d.iob_req_full_o.value)} with byte enables {piece['be']:#x}")
        if self.rng.randrange(100) < self.err_pct:
            piece["mark"]("err")
            self.counts["err"] += 1
            self._later(2, self.lat_max, "hrsp", (port, D.RSPH_ERR, txnid))
            return
        if side == "rd":
            self.counts["getv"] += 1
            self._later(3, self.lat_max, "dat", (port, txnid, piece))
        else:
            self.counts["putv"] += 1
            self._later(2, self.lat_max, "rd", (port, txnid, piece))

    def _later(self, lo, hi, kind, payload):
        self.due.append((self.cycle + self.rng.randint(lo, hi), kind, payload))

    def _drive(self, d):
        now = [x for x in self.due if x[0] <= self.cycle]
        self.due = [x for x in self.due if x[0] > self.cycle]
        for _, kind, payload in now:
            if kind == "dat":
                self._queue_line(*payload)
            elif kind == "hrsp":
                self.hrsp_q.append(payload)
            else:
                self.rd_q.append(payload)
        self.ready = int(self.rng.random() < self.req_ready)
        d.iob_req_ready_i.value = self.ready
        # data streams: one beat per port per cycle
        valid = txn = hid = beat = data = poison = 0
        for p in range(self.n_iop):
            if not self.dat_q[p]:
                continue
            b = self.dat_q[p].popleft()
            valid |= 1 << p
            txn = _set_field(txn, p, D.CCP_TXN_W, b[0])
            hid = _set_field(hid, p, D.CCP_HID_W, b[1])
            beat |= b[2] << p
            data = _set_field(data, p, 256, b[3])
            poison |= b[4] << p
        d.dat_valid_i.value = valid
        d.dat_txnid_i.value = txn
        d.dat_hid_i.value = hid
        d.dat_beat_i.value = beat
        d.dat_data_i.value = data
        d.dat_poison_i.value = poison
        d.dat_err_i.value = 0
        if self.hrsp_q:
            port, opc, txnid = self.hrsp_q.popleft()
            self.busy_txn.discard((port, txnid))
            d.hrsp_valid_i.value = 1
            d.hrsp_port_i.value = port
            d.hrsp_opcode_i.value = opc
            d.hrsp_txnid_i.value = txnid
        else:
            d.hrsp_valid_i.value = 0
        if self.rd_q:
            port, txnid, piece = self.rd_q.popleft()
            self.rd_issued = (port, txnid, piece)
            d.wd_rd_valid_i.value = 1
            d.wd_rd_port_i.value = port
            d.wd_rd_txnid_i.value = txnid
        else:
            d.wd_rd_valid_i.value = 0

    def _queue_line(self, port, txnid, piece):
        if not self.hids:
            self.due.append((self.cycle + 1, "dat", (port, txnid, piece)))
            return
        hid = self.hids.popleft()
        line = bytes(self.image.line(piece["line"]))
        pois = self.rng.randrange(100) < self.poison_pct
        if pois:
            piece["mark"]("poison")
            self.counts["poison"] += 1
        pb = self.rng.randrange(2) if pois else -1
        val = int.from_bytes(line, "little")
        for beat in (0, 1):
            self.dat_q[port].append((txnid, hid, beat, (val >> (256 * beat)) & ((1 << 256) - 1),
                                     int(pb == beat)))
        self.cack_due[port].append(hid)
        self.busy_txn.discard((port, txnid))
