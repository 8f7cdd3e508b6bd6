"""rsp_hid_zero: hid is 0 in every RSP home-to-client message other than GRANT
(doc/coherent_port.rst, Links, RSP home to client: hid is the "home ID (GRANT: to return in
COMP_ACK); else 0").

Ports: A, the first MESI-class port; R, the first RC port (in a configuration without one,
port 5, or the last port when there are fewer, is programmed RC, as rc_getv_putv does); B, a
second MESI-class port where the configuration has one.
0. A read of another line by A is kept outstanding through steps 1 to 4 (memory answers it
   HOLD cycles after AR, the other reads out of order before it), so that the requests below take tracker entries other than the one
   it holds: a home ID left in their answers is then not 0 by chance.
1. A reads a fresh line (E) and replaces it: PutE, answered PUT_ACK.
2. A stores to a fresh line (M) and replaces it: PutM, answered PUT_ACK.
3. R stores to a fresh line (GetV) and releases: PutV, answered COMP.
4. With B: A reads a fresh line (E), B reads it (both S), B stores to it: GetM from S, Inv to
   A, whose INV_ACK the home relays to B (RSPH_INV_ACK).
Checked from the messages: each expected answer was seen, and every RSP home-to-client
message of the test on every port with an opcode other than GRANT carries hid 0. The bound
port checker's ccp_hrsp_hid_zero property states the same on every link in every test.

Reach: the relay (step 4) needs two MESI-class ports; edge-pair has one (port 1 is RC), so
step 4 is not run there (the test says so in its log) and runs in soc-cluster.
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 3801
LINE = 64
REGION = 0x6_3800_0000
HOLD = 4000        # cycles after AR at which memory answers the held read
AR_WAIT = 200      # cycles for the held read to reach memory
RSPH_NAME = {v: k for k, v in D.names("RSPH_").items()}


@pyuvm.test()
class RspHidZero(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        if not any(cfg.port_rc(p) for p in range(cfg.n_ccp)):
            cfg.rc_extra = 1 << min(5, cfg.n_ccp - 1)

    async def body(self):
        env, cfg = self.env, self.cfg
        mesi = [p for p in range(cfg.n_ccp) if not cfg.port_rc(p)]
        rc = [p for p in range(cfg.n_ccp) if cfg.port_rc(p)]
        pa, pr = mesi[0], rc[0]
        ca, cr = env.ccp[pa].cache, env.ccp[pr].cache
        t0 = env.engine.cycle
        lines = [REGION + k * LINE for k in range(4)]
        held = REGION + 16 * LINE
        for m in env.mem:
            # out of order: the other reads must not wait behind the held one
            m.set_read_timing(latency=m.read_latency, reorder=True)
            m.slow_reads(held, held + LINE, HOLD)
        hold = cocotb.start_soon(ca.read(held))
        for _ in range(AR_WAIT):
            if any(a & ~(LINE - 1) == held for m in env.mem for _, _, a in m.ar_cycles):
                break
            await self.cycles(1)
        else:
            self.check(False, f"the held read of {held:#x} did not reach memory within "
                              f"{AR_WAIT} cycles")

        await ca.read(lines[0])
        self.check(ca.line_state(lines[0]) == "E", f"port {pa} holds {ca.line_state(lines[0])} "
                   f"after reading a fresh line, expected E")
        await ca.evict(lines[0])
        await ca.write(lines[1], bytes([0x38] * 8))
        await ca.evict(lines[1])
        await cr.write(lines[2] + 8, bytes([0x3A] * 8))
        await cr.release()
        expect = [(pa, D.RSPH_PUT_ACK, 2, "PUT_ACK of PutE and PutM"),
                  (pr, D.RSPH_COMP, 1, "COMP of PutV")]

        if len(mesi) >= 2:
            pb = mesi[1]
            cb = env.ccp[pb].cache
            await ca.read(lines[3])
            await cb.read(lines[3])
            await cb.write(lines[3], bytes([0x3B] * 8))
            expect.append((pb, D.RSPH_INV_ACK, 1, f"INV_ACK relayed from port {pa}"))
            await cb.evict(lines[3])
        else:
            text = (f"NOT RUN in {cfg.name}: step 4 (a relayed INV_ACK) needs two MESI-class "
                    f"ports, the configuration has {len(mesi)}")
            print(text, flush=True)
            self.logger.warning(text)

        self.check(not hold.done(), f"the held read of {held:#x} was answered before the "
                                    f"steps ended (memory answers it {HOLD} cycles after AR)")
        await hold
        await ca.evict(held)
        rsp = env.msg_log.find(link="hrsp", since=t0)
        for port, opc, n, what in expect:
            got = [m for m in rsp if m.port == port and m.opcode == opc]
            self.check(len(got) >= n, f"{what}: {len(got)} on port {port}, expected {n}")
        bad = [m for m in rsp if m.opcode != D.RSPH_GRANT and m.hid != 0]
        for m in bad[:8]:
            self.check(False, f"port {m.port} RSP {RSPH_NAME.get(m.opcode, m.opcode)} at cycle "
                              f"{m.cycle} carries hid {m.hid}, expected 0")
        self.check(not bad, f"{len(bad)} of {len(rsp)} RSP home-to-client messages other than "
                            f"GRANT carry a hid other than 0")
        self.logger.info(f"{len(rsp)} RSP messages checked, "
                         f"{len([m for m in rsp if m.opcode != D.RSPH_GRANT])} other than GRANT")
