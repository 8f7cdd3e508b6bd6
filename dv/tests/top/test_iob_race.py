"""iob_race: I/O reads and writes racing coherent GetM, PutM, GetS and the RC client's GetV
and PutV on the same lines (doc/units/iobridge.rst: read-once and write-unique flows, the
tracker serializing requests to one line; doc/protocol.rst rows GV1 to GV4, PV1 to PV3).

A pool of LINES lines. Every writer (each coherent port, then each I/O port) owns a 4-byte
slice of every line (writer w: bytes 4w to 4w+3) and writes it with its own increasing
sequence numbers, value (w << 24) | seq. Per agent, random operations on random lines of
the pool, concurrently, with random backpressure on the coherent links:
- coherent MESI-class port: load, store of its slice, replacement;
- RC port: acquire then load; store of its slice then release (PutV of its bytes);
- I/O port (AxiMaster): write of its slice (4 bytes), read of the whole line.
Checks, from the slices alone (the test's own arithmetic): every read shows, for every
writer's slice, the initial pattern until that writer's first write is seen and after that
a value of that writer whose sequence never goes back (per-location coherence in each
reader's program order); a writer's own reads show at least its last write. At the end every
slice holds its writer's last value (read through the I/O port and by a coherent port). The
scoreboard checks every answer, snoop, memory write and SWMR at the home, the I/O requests
included.
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_iob import IobTest

SEED = 5101
REGION = 0x7_4000_0000
LINES = 6
OPS = {"edge-pair": 60, "soc-cluster": 15}


@pyuvm.test()
class IobRace(IobTest):
    SEED = SEED

    PROTO = None            # directory mode (None: MESI, the bring-up's default)

    def configure(self, cfg):
        super().configure(cfg)
        cfg.backpressure = True
        if self.PROTO is not None:
            cfg.proto = self.PROTO

    async def body(self):
        rng = random.Random(self.cfg.seed)
        self.lines = [REGION + i * 64 for i in range(LINES)]
        self.n_writers = self.cfg.n_ccp + self.cfg.n_iop
        self.check(self.n_writers * 4 <= 64, "too many writers for one line")
        self.last_written = {}      # (writer, line) -> seq
        self.seen = {}              # (reader, line, writer) -> seq
        n = OPS.get(self.cfg.name, 15)
        tasks = [cocotb.start_soon(self.ccp_agent(p, n, random.Random(rng.getrandbits(32))))
                 for p in range(self.cfg.n_ccp)]
        tasks += [cocotb.start_soon(self.io_agent(i, n, random.Random(rng.getrandbits(32))))
                  for i in range(self.cfg.n_iop)]
        await Combine(*tasks)
        for p in range(self.cfg.n_ccp):
            cache = self.env.ccp[p].cache
            if cache.rc:
                await cache.release()
            for line in self.lines:
                await cache.evict(line)
        for line in self.lines:
            res = await self.env.iop[0].read(line, 64)
            self.final_check(f"I/O port 0 final read of {line:#x}", line, bytes(res.data))
            cache = self.env.ccp[0].cache
            if cache.rc:
                await cache.acquire()
            data, _ = await cache.read(line)
            self.final_check(f"port 0 final read of {line:#x}", line, data)
            await cache.evict(line)

    def slice_value(self, w, seq):
        return ((w << 24) | seq).to_bytes(4, "little")

    def observe(self, reader, line, data, where):
        init = line_pattern(self.cfg.seed, line)
        for w in range(self.n_writers):
            got = data[4 * w:4 * w + 4]
            key = (reader, line, w)
            prev = self.seen.get(key, 0)
            if got == init[4 * w:4 * w + 4] and prev == 0:
                seq = 0
            else:
                v = int.from_bytes(got, "little")
                seq = v & 0xFF_FFFF
                if v >> 24 != w or seq == 0:
                    self.check(False, f"{where}: slice of writer {w} holds {got.hex()}, "
                                      f"neither the initial pattern nor a value of it")
                    continue
            if seq < prev:
                self.check(False, f"{where}: writer {w}'s slice went back from sequence "
                                  f"{prev} to {seq}")
            if reader == w and seq < self.last_written.get((w, line), 0):
                self.check(False, f"{where}: writer {w} does not see its own last write "
                                  f"{self.last_written[(w, line)]} (sees {seq})")
            self.seen[key] = max(prev, seq)

    def final_check(self, where, line, data):
        init = line_pattern(self.cfg.seed, line)
        exp = bytearray(init)
        for w in range(self.n_writers):
            seq = self.last_written.get((w, line), 0)
            if seq:
                exp[4 * w:4 * w + 4] = self.slice_value(w, seq)
        self.check(data == bytes(exp), f"{where}: {data.hex()}, expected {bytes(exp).hex()}")

    def next_seq(self, w, line):
        seq = self.last_written.get((w, line), 0) + 1
        return seq

    async def ccp_agent(self, p, n, rng):
        cache = self.env.ccp[p].cache
        for k in range(n):
            line = rng.choice(self.lines)
            r = rng.random()
            where = f"port {p} op {k} line {line:#x}"
            if r < 0.4:
                if cache.rc:
                    await cache.acquire()
                data, _ = await cache.read(line)
                self.observe(p, line, data, where)
            elif r < 0.8:
                seq = self.next_seq(p, line)
                await cache.write(line + 4 * p, self.slice_value(p, seq))
                if cache.rc:
                    await cache.release()
                self.last_written[(p, line)] = seq
            else:
                await cache.evict(line)

    async def io_agent(self, i, n, rng):
        master = self.env.iop[i]
        w = self.cfg.n_ccp + i
        for k in range(n):
            line = rng.choice(self.lines)
            where = f"I/O port {i} op {k} line {line:#x}"
            if rng.random() < 0.5:
                seq = self.next_seq(w, line)
                res = await master.write(line + 4 * w, self.slice_value(w, seq), awid=k % 4)
                self.check(res.resp == 0, f"{where}: BRESP {res.resp}")
                self.last_written[(w, line)] = seq
            else:
                res = await master.read(line, 64, arid=k % 4)
                self.check(res.resp == 0, f"{where}: RRESP {res.resp}")
                self.observe(w, line, bytes(res.data), where)
