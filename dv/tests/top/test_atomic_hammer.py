"""atomic_hammer: every coherent port hammers one line with far atomics and ordinary stores
(doc/units/atomic.rst, Ordering: atomics to one line are serialized by the tracker).

Line layout (little-endian): bytes 0..7 a counter that every port increments with ADD
(64-bit, +1); bytes 8..11 a 32-bit counter that every port increments with a CAS loop (the
compare value its last view of the word; a failed CAS returns the current word, which the
next attempt uses); from byte 16, a 32-bit slot per port, written only by that port, with
ordinary stores (GetM and a store; an RC port stores into its V copy and releases it with
PutV of the slot's bytes only) and with SWAP. Operations are drawn at random per port and
run concurrently on every port, with random backpressure on every link.

Serial-order checks, from the operation table of the page (the test's own arithmetic):
- the old values the ADDs return are exactly init, init+1, ..., init+K-1 (K ADDs in all),
  each once: they are serialized, and none is lost; the final counter is init+K;
- the old values of the successful CASes are exactly init2 .. init2+S-1 and the final word
  init2+S;
- each SWAP returns the slot's previous value in its port's program order (its last store
  or SWAP, or the initial pattern), and each slot ends with its port's last value;
- every other byte of the line keeps the initial memory pattern.
The line is read back by the first MESI-class port after every RC port has released. The
scoreboard checks every answer and memory write against the reference model.
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_atomic import hexdiff, read_back
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 4301
LINE_ADDR = 0x6_2000_0040
OPS = {"edge-pair": 40, "soc-cluster": 12}
CAS_TRIES = 64
M64 = (1 << 64) - 1
M32 = (1 << 32) - 1


def slot_off(port):
    return 16 + 4 * port


@pyuvm.test()
class AtomicHammer(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.backpressure = True
        if not any(cfg.port_rc(p) for p in range(cfg.n_ccp)) and cfg.n_ccp > 5:
            cfg.rc_extra = 1 << 5

    async def body(self):
        n_ops = OPS.get(self.cfg.name, 12)
        self.init = line_pattern(self.cfg.seed, LINE_ADDR)
        self.add_olds = []
        self.cas_olds = []
        self.slot_last = {}
        rng = random.Random(self.cfg.seed)
        ports = [p for p in range(self.cfg.n_ccp) if slot_off(p) + 4 <= 64]
        tasks = [cocotb.start_soon(self.port_ops(p, n_ops, random.Random(rng.getrandbits(32))))
                 for p in ports]
        await Combine(*tasks)
        for p in ports:
            cache = self.env.ccp[p].cache
            if cache.rc:
                await cache.release()
        reader = self.env.ccp[next(p for p in range(self.cfg.n_ccp)
                                   if not self.cfg.port_rc(p))].cache
        data, poison = await read_back(reader, LINE_ADDR)
        self.check(not poison, "final line poisoned")
        self.check_final(data, ports)

    async def port_ops(self, port, n_ops, rng):
        cache = self.env.ccp[port].cache
        off = slot_off(port)
        prev = int.from_bytes(self.init[off:off + 4], "little")
        cas_guess = int.from_bytes(self.init[8:12], "little")
        for i in range(n_ops):
            r = rng.random()
            if r < 0.4:
                old, poison, failed = await cache.atomic(LINE_ADDR, D.AOP_ADD, D.ASIZE_64, 1)
                self.check(not failed and not poison, f"port {port} ADD failed or poisoned")
                self.add_olds.append(int.from_bytes(old[0:8], "little"))
            elif r < 0.65:
                for _ in range(CAS_TRIES):
                    old, poison, failed = await cache.atomic(LINE_ADDR + 8, D.AOP_CAS,
                                                             D.ASIZE_32, cas_guess,
                                                             (cas_guess + 1) & M32)
                    self.check(not failed and not poison, f"port {port} CAS failed")
                    cur = int.from_bytes(old[8:12], "little")
                    if cur == cas_guess:
                        self.cas_olds.append(cur)
                        cas_guess = (cur + 1) & M32
                        break
                    cas_guess = cur
                else:
                    self.check(False, f"port {port}: CAS did not succeed in {CAS_TRIES} tries")
            else:
                value = (port << 24) | (i + 1)
                if r < 0.85:
                    await cache.write(LINE_ADDR + off, value.to_bytes(4, "little"))
                    if cache.rc:
                        await cache.release()
                else:
                    old, poison, failed = await cache.atomic(LINE_ADDR + off, D.AOP_SWAP,
                                                             D.ASIZE_32, value)
                    got = int.from_bytes(old[off:off + 4], "little")
                    self.check(not failed and not poison and got == prev,
                               f"port {port} SWAP {i}: old slot {got:#x}, expected the "
                               f"port's previous value {prev:#x}")
                prev = value
        self.slot_last[port] = prev

    def check_final(self, data, ports):
        init0 = int.from_bytes(self.init[0:8], "little")
        k = len(self.add_olds)
        exp = [(init0 + j) & M64 for j in range(k)]
        self.check(sorted(self.add_olds) == sorted(exp),
                   f"ADD old values are not init..init+{k - 1} each once: "
                   f"{sorted(self.add_olds)[:8]}...")
        init1 = int.from_bytes(self.init[8:12], "little")
        s = len(self.cas_olds)
        exp1 = [(init1 + j) & M32 for j in range(s)]
        self.check(sorted(self.cas_olds) == sorted(exp1),
                   f"successful CAS old values are not init..init+{s - 1} each once")
        line = bytearray(self.init)
        line[0:8] = ((init0 + k) & M64).to_bytes(8, "little")
        line[8:12] = ((init1 + s) & M32).to_bytes(4, "little")
        for p in ports:
            off = slot_off(p)
            line[off:off + 4] = self.slot_last[p].to_bytes(4, "little")
        self.check(data == bytes(line), f"final line {hexdiff(bytes(line), data)}")
        self.logger.info(f"{k} ADDs, {s} successful CASes, slots of ports {ports}")
