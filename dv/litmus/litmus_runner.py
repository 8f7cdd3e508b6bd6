"""Runs a litmus test on coherent client agents and checks every final state against SC.

Agent interface (one object per coherent port; the caller maps port numbers to agents):
    async load(addr) -> int       64-bit value at addr
    async store(addr, value)      64-bit value at addr
    async fence()                 returns once this agent's earlier stores are visible to all
Each call returns when the operation is performed; a thread awaits each in program order.

Simulation interface (``sim``): async delay(n) waits n time units (cycles) and async
run_all(coroutines) runs them concurrently and returns when all have finished
(litmus_asyncio_sim.AsyncioSim for pure-Python agents, litmus_cocotb_sim.CocotbSim in a
simulation).

Addresses: each location is its own cache line, line_stride bytes apart (a multiple of 64)
from the first 64-byte-aligned address at or above addr_base, all below addr_limit; the
value sits at offset 0 of its line.

One repetition: (1) each location's initial value is stored by a randomly chosen agent
(memory need not start at zero), then every agent that wrote fences; (2) the threads run
concurrently on the ports of the placement, each after a random start delay and a random
delay before each instruction, registers starting at their initial values; (3) every
agent of the placement fences, then each location is loaded by a randomly chosen agent.
The final state over ``keys`` (default: every register and location) must be one of the
SC outcomes the enumerator finds for the same keys; the expected verdict comes from the
test itself (its condition under SC), never from the design.

With ``kinds`` (port -> "SC" or "RC", litmus_rc): the allowed final states of a repetition
are those of its placement's thread kinds (SC threads on MESI-class and I/O agents, RC
threads on release-consistency agents, threads of one RC port sharing its cache), and
every agent fences (ports in increasing order) before the initial stores, before the
threads and before the final loads, so that no RC copy of an earlier phase is read.
"""

import random

from dv.litmus.litmus_failure import LitmusFailure
from dv.litmus.litmus_instr import FENCE, LOAD, MOVI, STORE
from dv.litmus.litmus_rc import kind_outcomes
from dv.litmus.litmus_result import LitmusResult
from dv.litmus.litmus_sc import sc_verdict
from dv.litmus.litmus_schedule import LitmusSchedule
from dv.litmus.litmus_test_def import cond_eval, key_order, reg_key

LINE_BYTES = 64
VALUE_MASK = (1 << 64) - 1


def line_addresses(locations, addr_base, addr_limit, line_stride=LINE_BYTES):
    """Location -> byte address of its own line, in location order."""
    if line_stride <= 0 or line_stride % LINE_BYTES:
        raise ValueError(f"line_stride {line_stride} is not a positive multiple of "
                         f"{LINE_BYTES}")
    first = (addr_base + LINE_BYTES - 1) & ~(LINE_BYTES - 1)
    addrs = {loc: first + i * line_stride for i, loc in enumerate(sorted(locations))}
    if addrs and max(addrs.values()) + LINE_BYTES > addr_limit:
        raise ValueError(f"{len(addrs)} lines at stride {line_stride} from {first:#x} do "
                         f"not fit below {addr_limit:#x}")
    return addrs


async def _run_thread(test, tid, schedule, agent, addrs, regs, sim):
    if schedule.start_delays[tid]:
        await sim.delay(schedule.start_delays[tid])
    for ins, delay in zip(test.threads[tid], schedule.op_delays[tid]):
        if delay:
            await sim.delay(delay)
        if ins.op == STORE:
            value = ins.value if ins.src is None else regs[ins.src]
            await agent.store(addrs[ins.loc], value & VALUE_MASK)
        elif ins.op == LOAD:
            regs[ins.reg] = int(await agent.load(addrs[ins.loc])) & VALUE_MASK
        elif ins.op == MOVI:
            regs[ins.reg] = ins.value
        else:
            assert ins.op == FENCE
            await agent.fence()


async def run_repetition(test, schedule, agents, sim, addrs, fence_all=False):
    """Run one repetition; returns the final state as a dict from key to value."""
    if fence_all:
        for port in sorted(agents):
            await agents[port].fence()
    for loc in test.locations:
        await agents[schedule.init_writers[loc]].store(addrs[loc], test.initial(loc))
    fence_ports = agents if fence_all else set(schedule.init_writers.values())
    for port in sorted(fence_ports):
        await agents[port].fence()
    regs = [{reg: test.initial(reg_key(tid, reg)) for reg in test.thread_regs(tid)}
            for tid in range(len(test.threads))]
    await sim.run_all([_run_thread(test, tid, schedule, agents[schedule.placement[tid]],
                                   addrs, regs[tid], sim)
                       for tid in range(len(test.threads))])
    fence_ports = agents if fence_all else set(schedule.placement.values())
    for port in sorted(fence_ports):
        await agents[port].fence()
    final = {}
    for loc in test.locations:
        final[loc] = int(await agents[schedule.final_readers[loc]].load(addrs[loc]))
    for tid, tregs in enumerate(regs):
        for reg, value in tregs.items():
            final[reg_key(tid, reg)] = value
    return final


async def run_litmus(test, agents, sim, repetitions, seed, addr_base, addr_limit, *,
                     placement=None, line_stride=LINE_BYTES, max_start_delay=32,
                     max_op_delay=8, keys=None, raise_on_forbidden=True, log=None,
                     kinds=None):
    """Run the test ``repetitions`` times; returns a LitmusResult.

    agents: mapping port -> agent. placement: None (a random placement per repetition),
    a dict thread -> port, or a callable(rng) -> dict. Raises LitmusFailure after the last
    repetition when any final state is one SC forbids (unless raise_on_forbidden is False).
    log: optional callable(str) for the summary. kinds: see the module text.
    """
    if repetitions < 1:
        raise ValueError("repetitions must be at least 1")
    keys = test.all_keys() if keys is None else tuple(sorted(keys, key=key_order))
    verdict = sc_verdict(test, keys)
    result = LitmusResult(test.name, test.cond_str(), verdict.holds, keys, verdict.outcomes)
    addrs = line_addresses(test.locations, addr_base, addr_limit, line_stride)
    master = random.Random(seed)
    kind_cache = {}
    for rep in range(repetitions):
        schedule = LitmusSchedule.draw(test, rep, master.getrandbits(32), agents.keys(),
                                       placement, max_start_delay, max_op_delay)
        final = await run_repetition(test, schedule, agents, sim, addrs,
                                     fence_all=kinds is not None)
        # A register no instruction writes keeps its initial value.
        outcome = tuple((key, final.get(key, test.initial(key))) for key in keys)
        allowed = text = None
        if kinds is not None:
            tk = tuple(kinds[schedule.placement[t]] for t in range(len(test.threads)))
            tp = tuple(schedule.placement[t] for t in range(len(test.threads)))
            sig = (tk, tuple(sorted(set(tp)).index(p) for p in tp))   # port ranks
            if sig not in kind_cache:
                kind_cache[sig] = kind_outcomes(test, tk, tp, keys)
            allowed = kind_cache[sig]
            text = ", ".join(f"P{t}:{k}@{p}" for t, (k, p) in enumerate(zip(tk, tp)))
        result.record(schedule, outcome, cond_eval(test.cond, dict(outcome)), allowed, text)
    if log is not None:
        log(result.summary())
    if result.forbidden and raise_on_forbidden:
        raise LitmusFailure(result)
    return result
