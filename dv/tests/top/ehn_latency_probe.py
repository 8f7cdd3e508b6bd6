"""Idle-latency probe of the latency tests: the cycles between two events sampled at the
rising edges of the core clock.

edge_latency(clk, start, stop, out) waits for the first rising edge at which start() holds,
then for the first later edge at which stop() holds, and appends the number of edges between
them to out (nothing when it is cancelled first). start and stop read signals only; they are
called once per edge, so the probe adds no Python work between edges.
"""

from cocotb.triggers import RisingEdge


async def edge_latency(clk, start, stop, out):
    cyc = 0
    t_start = None
    while True:
        await RisingEdge(clk)
        cyc += 1
        if t_start is None:
            if start():
                t_start = cyc
        elif stop():
            out.append(cyc - t_start)
            return
