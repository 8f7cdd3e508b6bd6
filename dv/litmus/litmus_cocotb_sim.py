"""The runner's simulation interface inside a cocotb simulation: a time unit is one rising
edge of the given clock; the threads run as cocotb tasks. cocotb is imported when used, so
that the package imports without a simulator."""


class CocotbSim:
    def __init__(self, clk):
        self.clk = clk

    async def delay(self, cycles):
        if cycles <= 0:
            return
        from cocotb.triggers import ClockCycles
        await ClockCycles(self.clk, cycles)

    async def run_all(self, coros):
        """Starts every coroutine as a task and waits for all; if one raises, the others
        are cancelled and the exception is passed on."""
        import cocotb
        tasks = [cocotb.start_soon(coro) for coro in coros]
        try:
            return [await task for task in tasks]
        except BaseException:
            for task in tasks:
                if not task.done():
                    task.cancel()
            raise
