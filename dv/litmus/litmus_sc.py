"""Sequentially consistent outcomes of a litmus test, by enumeration.

Every interleaving of the threads' instructions is explored, each thread in program order,
over one memory in which a load returns the latest store to its location. MFENCE does
nothing under SC. Paths that reach the same (program counters, registers, memory) state are
explored once, so the cost is the number of distinct states, not of interleavings.

An outcome is a tuple of (key, value) pairs in key order (see litmus_test_def), over the keys
asked for: by default those the final condition (and a locations clause) names.
"""

from dv.litmus.litmus_instr import FENCE, LOAD, MOVI, STORE
from dv.litmus.litmus_test_def import cond_eval, is_reg_key, key_order, reg_key
from dv.litmus.litmus_verdict import LitmusVerdict

VALUE_MASK = (1 << 64) - 1
STATE_LIMIT = 1_000_000


def initial_state(test):
    """(program counters, registers per thread, memory) before the first instruction."""
    regs = tuple(tuple((reg, test.initial(reg_key(tid, reg)))
                       for reg in test.thread_regs(tid))
                 for tid in range(len(test.threads)))
    mem = tuple((loc, test.initial(loc)) for loc in test.locations)
    return (tuple(0 for _ in test.threads), regs, mem)


def step(test, state, tid):
    """The state after thread tid performs its next instruction."""
    pcs, regs, mem = state
    ins = test.threads[tid][pcs[tid]]
    tregs = dict(regs[tid])
    mem_d = dict(mem)
    if ins.op == STORE:
        mem_d[ins.loc] = (ins.value if ins.src is None else tregs[ins.src]) & VALUE_MASK
    elif ins.op == LOAD:
        tregs[ins.reg] = mem_d[ins.loc]
    elif ins.op == MOVI:
        tregs[ins.reg] = ins.value
    else:
        assert ins.op == FENCE
    new_pcs = pcs[:tid] + (pcs[tid] + 1,) + pcs[tid + 1:]
    new_regs = regs[:tid] + (tuple(sorted(tregs.items())),) + regs[tid + 1:]
    return (new_pcs, new_regs, tuple(sorted(mem_d.items())))


def explore(name, start, successors, finished, limit=STATE_LIMIT):
    """Every distinct state reachable from start, each explored once; returns the states
    for which finished(state) is true. successors(state) gives the next states."""
    seen = set()
    finals = []
    todo = [start]
    while todo:
        state = todo.pop()
        if state in seen:
            continue
        seen.add(state)
        if len(seen) > limit:
            raise RuntimeError(f"{name}: more than {limit} states")
        if finished(state):
            finals.append(state)
        todo.extend(successors(state))
    return finals


def live_threads(test, pcs):
    return [tid for tid, pc in enumerate(pcs) if pc < len(test.threads[tid])]


def sc_final_states(test):
    """Every final state reachable under SC, each as a dict from key to value."""
    finals = {state[1:] for state in explore(
        test.name, initial_state(test),
        lambda st: [step(test, st, tid) for tid in live_threads(test, st[0])],
        lambda st: not live_threads(test, st[0]))}
    result = []
    for regs, mem in finals:
        flat = dict(mem)
        for tid, tregs in enumerate(regs):
            for reg, value in tregs:
                flat[reg_key(tid, reg)] = value
        result.append(flat)
    return result


def final_value(test, flat, key):
    """A key's final value; a register no instruction writes keeps its initial value."""
    if key in flat:
        return flat[key]
    assert is_reg_key(key), key
    return test.initial(key)


def project(test, flat, keys):
    return tuple((key, final_value(test, flat, key)) for key in keys)


def sc_outcomes(test, keys=None):
    """The set of SC outcomes over keys (default: the condition's keys)."""
    keys = test.cond_keys() if keys is None else tuple(sorted(keys, key=key_order))
    return frozenset(project(test, flat, keys) for flat in sc_final_states(test))


def sc_verdict(test, keys=None):
    """Outcomes, witnesses of the proposition and the verdict of the condition under SC."""
    keys = test.cond_keys() if keys is None else tuple(sorted(keys, key=key_order))
    if not set(test.cond_keys()) <= set(keys):
        raise ValueError(f"{test.name}: the observed keys must include {test.cond_keys()}")
    outcomes = sc_outcomes(test, keys)
    witnesses = frozenset(o for o in outcomes if cond_eval(test.cond, dict(o)))
    return LitmusVerdict(test.name, test.quantifier, keys, outcomes, witnesses)


def outcome_text(outcome):
    """herd notation: '0:EAX=0; 1:EAX=1;'."""
    return " ".join(f"{key}={value};" for key, value in outcome)
