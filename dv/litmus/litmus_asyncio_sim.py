"""The runner's simulation interface on asyncio, for pure-Python agents: one time unit is
one pass of the event loop (asyncio.sleep(0)), so runs are deterministic for a seed."""

import asyncio


class AsyncioSim:

    async def delay(self, cycles):
        for _ in range(cycles):
            await asyncio.sleep(0)

    async def run_all(self, coros):
        return await asyncio.gather(*coros)
