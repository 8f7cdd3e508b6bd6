"""rc_getv_putv: a release-consistency client's acquire refill and release write-back.

Port: edge-pair's RC port 1; in soc-cluster, port 5 is programmed RC (HN_PORTCFG5.CLASS, as
in the requirements' example) and its agent is an RC client. Flow: GetV of a line (DATA with
GRANT_V and the initial pattern, rule GV1), stores to bytes 4..11 and 40..47, release: PutV
with exactly those byte enables, answered COMP (rule PV1); memory then holds the merged
line; acquire self-invalidates; a second GetV returns the merged line. A store to a line not
held refills it with GetV first.
"""

import pyuvm

from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 1707


@pyuvm.test()
class RcGetvPutv(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        if not any(cfg.port_rc(p) for p in range(cfg.n_ccp)):
            cfg.rc_extra = 1 << min(5, cfg.n_ccp - 1)

    async def body(self):
        port = [p for p in range(self.cfg.n_ccp) if self.cfg.port_rc(p)][0]
        cache = self.env.ccp[port].cache
        self.check(cache.rc, f"port {port} agent is not an RC client")
        line = 0x1_0005_0000
        data, _ = await cache.read(line)
        exp = bytearray(line_pattern(self.cfg.seed, line))
        self.check(data == bytes(exp), f"GetV data {data.hex()} expected {bytes(exp).hex()}")
        self.check(cache.line_state(line) == "V", f"state {cache.line_state(line)} after GetV")
        a = bytes(range(0xA0, 0xA8))
        b = bytes(range(0xB0, 0xB8))
        await cache.write(line + 4, a)
        await cache.write(line + 40, b)
        exp[4:12] = a
        exp[40:48] = b
        be = self.env.ccp[port].cache.lines[line].dirty_be
        self.check(be == (0xFF << 4) | (0xFF << 40), f"dirty byte mask {be:#x}")
        await cache.release()
        await self.cycles(self.env.mem[0].write_latency + 20)
        got = self.env.store.line(line)
        self.check(got == bytes(exp), f"memory after PutV {got.hex()} expected "
                                      f"{bytes(exp).hex()}")
        await cache.acquire()
        self.check(cache.line_state(line) == "I", "acquire left the line valid")
        data, _ = await cache.read(line)
        self.check(data == bytes(exp), f"GetV after release {data.hex()}")
        # store to a line not held: GetV refill, then PutV on replacement
        line2 = line + 0x40
        await cache.write(line2 + 60, b"\x5a\x5b\x5c\x5d")
        await cache.evict(line2)
        await self.cycles(self.env.mem[0].write_latency + 20)
        exp2 = bytearray(line_pattern(self.cfg.seed, line2))
        exp2[60:64] = b"\x5a\x5b\x5c\x5d"
        got2 = self.env.store.line(line2)
        self.check(got2 == bytes(exp2), f"memory after PutV of {line2:#x}: {got2.hex()}")
