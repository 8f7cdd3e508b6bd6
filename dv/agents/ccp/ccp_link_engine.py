"""The one per-clock coroutine of the coherent-port agents.

Python work per clock dominates simulation speed, so the coherent ports share one loop
instead of one coroutine per link. At each rising edge it:

1. counts the cycle (``cycle``: rising edges since the loop started);
2. reads the wrapper's ccp_fire vector (valid & ready of every link of every port) once,
   and calls the monitor of each port that has a transfer;
3. runs callbacks scheduled for this cycle with ``at()`` (ready runs, client timers);
4. steps the drivers that have work (``activate()``); a driver that reports no work left is
   dropped from the active set until it is activated again.

Values read at a rising edge are those the design sampled at that edge; values written
are seen at the next edge.
"""

import heapq
import itertools

from cocotb.triggers import RisingEdge

from dv.agents.ccp import ccp_codec as codec


class CcpLinkEngine:
    def __init__(self, clk, fire_sig, n_ports):
        self.clk = clk
        self.fire_sig = fire_sig
        self.n_ports = n_ports
        self.cycle = 0
        self.monitors = [None] * n_ports
        self.drivers = [None] * n_ports
        self.active = set()
        self._timers = []
        self._seq = itertools.count()
        self.enabled = True
        self.width = len(codec.FIRE_BIT)
        self.mask = (1 << self.width) - 1

    def add_port(self, port, monitor, driver):
        self.monitors[port] = monitor
        self.drivers[port] = driver

    def activate(self, driver):
        self.active.add(driver.port)

    def at(self, cycle, fn, *args):
        heapq.heappush(self._timers, (cycle, next(self._seq), fn, args))

    def clear(self):
        """Forget scheduled work (at reset)."""
        self._timers = []
        self.active = set()

    async def run(self):
        edge = RisingEdge(self.clk)
        width = self.width
        mask = self.mask
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            fire = int(self.fire_sig.value) if self.enabled else 0
            if fire:
                f = fire
                port = 0
                while f:
                    bits = f & mask
                    if bits:
                        self.monitors[port].sample(cycle, bits)
                    f >>= width
                    port += 1
            timers = self._timers
            while timers and timers[0][0] <= cycle:
                _, _, fn, args = heapq.heappop(timers)
                fn(*args)
            if self.active:
                for port in sorted(self.active):
                    bits = (fire >> (width * port)) & mask
                    if not self.drivers[port].step(cycle, bits):
                        self.active.discard(port)
