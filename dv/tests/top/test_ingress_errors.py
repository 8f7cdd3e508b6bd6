"""ingress_errors: bad parity on each field of REQ, client-to-home RSP and DAT, illegal
opcodes and credit misuse, each followed by normal traffic on the same port.

Expected behaviour from doc/coherent_port.rst ("Error response", "Write data") and
doc/units/ingress.rst ("Parity and illegal messages"); the driver corrupts on purpose (a
field's bit 0 flipped after the parity was computed; test-only, never a design switch):

- REQ with one flipped field (opcode, txnid, addr, aop, asize, crd, par), an opcode 9 or 15
  with good parity, or crd = 1 with no credit outstanding: answered RSPH_ERR with the
  received txnid (for the txnid flip: the flipped one), after its data for a PutM, no DATA,
  no memory access to its line; flt_req_parity (flt_req_illegal for the opcodes and the
  credit) with exactly the port's bit. These REQs are raw: txnids 56 to 63 are kept out of
  the client cache, and their lines are used by nothing else.
- crsp: a COMP_ACK with its opcode, hid or parity bit flipped is dropped (flt_crsp_parity):
  the line stays blocked, so the port's next request of that line does not complete within
  BLOCKED cycles; the test then sends the correct COMP_ACK and that request completes. An
  opcode 5 and a COMP_ACK with hid TRK_DEPTH are dropped (flt_crsp_illegal); hid TRK_DEPTH
  does not fit the 7-bit hid when TRK_DEPTH is 128, and that case is skipped there.
- cdat: a write-back whose WR_DATA has a flipped dpar bit (beat 1), cpar bit (beat 0) or
  poison bit (beat 0) is kept and written poisoned (AWUSER[0]) with the data sent
  (flt_dat_parity); two raw beats with cdat opcode 3, and a raw WR_DATA line whose id has
  bit 6 set, are dropped (flt_dat_illegal) and the port's next write-back writes its own
  data.

The REQ cases run on every port; the crsp and cdat cases on the first and last ports and
the first RC port (all ports in edge-pair; fewer in soc-cluster for its simulation speed).
After each case the port runs normal traffic (a load, a store and a write-back on each of
two lines of its own, against a data shadow). At the end every line is given up and
memory is compared with the shadow; the lines of the raw requests must still hold their
initial pattern, and no fault event other than the expected ones may have pulsed. The
fault outputs are read through the hierarchy (u_dut.u_ingress.flt_req_parity_o,
flt_req_illegal_o, flt_dat_parity_o, flt_dat_illegal_o; u_dut.u_ccp_rsp_in.
flt_crsp_parity_o, flt_crsp_illegal_o; bit n = port n): a build without them fails the
test. Not tested here: a flipped cdat id and a WR_DATA line for a request that never comes
(cases of ingress_link_errors), and a flipped cdat beat field.
"""

import cocotb
import pyuvm

from dv.agents.mem.mem_agent import wait_quiet
from dv.env.ehn_defs import D
from dv.tests.top.ehn_ingress_recovery import FAULTS, LINE, EhnIngressRecoveryTest

SEED = 3501
BLOCKED = 300
FAULT_WINDOW = 8
# the fault outputs this test reads (every per-port output but the pairing bound's)
OUTPUTS = {inst: tuple(nm for nm in names if nm != "ing_flt_tmo_o")
           for inst, names in FAULTS.items()}
REQ_FLIPS = ("req_opcode", "req_txnid", "req_addr", "req_aop", "req_asize", "req_crd",
             "req_par")


@pyuvm.test()
class IngressErrors(EhnIngressRecoveryTest):
    SEED = SEED
    # the injected parity errors and illegal requests: CCP_PARITY and CCP_ILLEGAL
    END_FAULTS = ("CCP_PARITY", "CCP_ILLEGAL")
    INJ_REGION = 0x5_0000_0000
    NORMAL_REGION = 0x5_8000_0000

    async def body(self):
        self.rsph_err = D.names("RSPH_").get("RSPH_ERR")
        if not self.check(self.rsph_err is not None, "RSPH_ERR is not in ehn_defs.vh"):
            return
        await self.cycles(2 * self.cfg.sf_sets + 200)
        if not self.setup_raw(OUTPUTS):
            return
        n = self.cfg.n_ccp
        rc = [p for p in range(n) if self.cfg.port_rc(p)]
        full = {0, n - 1} | set(rc[:1])
        for p in range(n):
            await self.req_cases(p)
            if p in full:
                await self.crsp_cases(p)
                await self.cdat_cases(p)
        await self.finish()

    async def fault_within(self, t0, name, port, what):
        """name pulsed with exactly the port's bit from t0 to FAULT_WINDOW cycles on."""
        await self.expect_fault(t0, self.now() + FAULT_WINDOW, name, port, what)

    # -- REQ -------------------------------------------------------------------------------
    async def req_cases(self, port):
        drv = self.env.ccp[port].driver
        for flip in REQ_FLIPS:
            txnid = self.take_txnid(port)
            line = self.inj_line(port)
            t0 = self.env.engine.cycle
            drv.send_raw_req(D.REQ_GETS, txnid, line, flip=flip)
            got_id = txnid ^ 1 if flip == "req_txnid" else txnid
            await self.raw_answer(port, got_id, f"GetS with {flip} flipped")
            await self.fault_within(t0, "flt_req_parity_o", port, f"GetS with {flip} flipped")
            await self.normal_traffic(port, f"REQ {flip} flipped")
        for opcode in (9, 15):
            txnid = self.take_txnid(port)
            t0 = self.env.engine.cycle
            drv.send_raw_req(opcode, txnid, self.inj_line(port))
            await self.raw_answer(port, txnid, f"REQ opcode {opcode}")
            await self.fault_within(t0, "flt_req_illegal_o", port, f"REQ opcode {opcode}")
            await self.normal_traffic(port, f"REQ opcode {opcode}")
        txnid = self.take_txnid(port)
        t0 = self.env.engine.cycle
        drv.send_raw_req(D.REQ_GETS, txnid, self.inj_line(port), crd=1)
        await self.raw_answer(port, txnid, "GetS with crd = 1 and no credit")
        await self.fault_within(t0, "flt_req_illegal_o", port, "GetS with crd = 1")
        await self.normal_traffic(port, "crd misuse")
        # a request with data and bad parity: answered after its data, nothing written
        txnid = self.take_txnid(port)
        line = self.inj_line(port)
        opcode = D.REQ_PUTV if self.env.ccp[port].cache.rc else D.REQ_PUTM
        t0 = self.env.engine.cycle
        drv.send_raw_req(opcode, txnid, line, flip="req_addr")
        drv.send_raw_line(D.DATC_WR_DATA, txnid, bytes(range(LINE)))
        await self.raw_answer(port, txnid, f"opcode {opcode} with addr flipped")
        await self.fault_within(t0, "flt_req_parity_o", port, "write-back with bad parity")
        await self.normal_traffic(port, "write-back with bad parity")

    # -- client-to-home RSP ------------------------------------------------------------------
    async def crsp_cases(self, port):
        cache = self.env.ccp[port].cache
        drv = self.env.ccp[port].driver
        for flip in ("crsp_opcode", "crsp_hid", "crsp_par"):
            line = self.normal_lines(port)[0]
            await cache.evict(line)
            if cache.rc:
                await cache.acquire()
            drv.corrupt("crsp", D.RSPC_COMP_ACK, flip)
            t0 = self.env.engine.cycle
            await self.load(port, line)
            dat = self.env.msg_log.find(port=port, link="hdat", since=t0)
            if not self.check(dat, f"port {port}: no DATA for the load of {line:#x}"):
                return
            hid = dat[-1].hid
            await self.fault_within(t0, "flt_crsp_parity_o", port, f"COMP_ACK {flip} flipped")
            # the entry still waits for its COMP_ACK, so the line stays blocked
            if cache.rc:
                await cache.acquire()
                blocked = cocotb.start_soon(self.load(port, line))
            else:
                blocked = cocotb.start_soon(cache.evict(line))
            await self.cycles(BLOCKED)
            self.check(not blocked.done(), f"port {port}: COMP_ACK with {flip} flipped was "
                                           f"taken (the line's next request completed)")
            drv.send_raw_crsp(D.RSPC_COMP_ACK, hid)
            await blocked
            await self.normal_traffic(port, f"COMP_ACK {flip} flipped")
        t0 = self.env.engine.cycle
        drv.send_raw_crsp(5, 0)
        await self.fault_within(t0, "flt_crsp_illegal_o", port, "crsp opcode 5")
        await self.normal_traffic(port, "crsp opcode 5")
        if self.cfg.trk_depth < 1 << D.CCP_HID_W:
            t0 = self.env.engine.cycle
            drv.send_raw_crsp(D.RSPC_COMP_ACK, self.cfg.trk_depth)
            await self.fault_within(t0, "flt_crsp_illegal_o", port, "COMP_ACK hid TRK_DEPTH")
            await self.normal_traffic(port, "COMP_ACK hid TRK_DEPTH")

    # -- client-to-home DAT -------------------------------------------------------------------
    async def cdat_cases(self, port):
        cache = self.env.ccp[port].cache
        drv = self.env.ccp[port].driver
        mem = self.env.mem
        for beat, field in ((1, "cdat_dpar"), (0, "cdat_cpar"), (0, "cdat_poison")):
            line = self.inj_line(port)          # a line only this case uses
            self.inj_lines.remove(line)
            await self.store(port, line)
            n0 = sum(len(m.aw_cycles) for m in mem)
            drv.corrupt("cdat", D.DATC_WR_DATA, field, beat=beat)
            t0 = self.env.engine.cycle
            if cache.rc:
                await cache.release()
            else:
                await cache.evict(line)
            await self.fault_within(t0, "flt_dat_parity_o", port, f"WR_DATA {field} flipped")
            await self.wait_writes(n0 + 1)
            self.check(self.written_poisoned(line), f"port {port}: the write-back with "
                       f"{field} flipped did not reach memory poisoned")
            if cache.rc:
                await cache.acquire()
            await self.normal_traffic(port, f"WR_DATA {field} flipped")
        t0 = self.env.engine.cycle
        drv.send_raw_line(3, 0, bytes(LINE))
        await self.fault_within(t0, "flt_dat_illegal_o", port, "cdat opcode 3")
        await self.normal_traffic(port, "cdat opcode 3")
        t0 = self.env.engine.cycle
        drv.send_raw_line(D.DATC_WR_DATA, 0x40 | self.take_txnid(port), bytes(LINE))
        await self.fault_within(t0, "flt_dat_illegal_o", port, "WR_DATA id bit 6")
        await self.normal_traffic(port, "WR_DATA id bit 6")

    async def wait_writes(self, n):
        for _ in range(200):
            if sum(len(m.aw_cycles) for m in self.env.mem) >= n:
                break
            await self.cycles(5)
        await wait_quiet(self.env.mem, self.env.dut.clk, quiet=40)

    # -- end ----------------------------------------------------------------------------------
    async def finish(self):
        await self.finish_data()
