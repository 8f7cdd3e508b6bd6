"""Outcomes of a litmus test with threads on client kinds of different memory models.

Thread kinds (the runner's placement decides them):

- ``SC``: a MESI-class client or an I/O master. Each access is performed in the memory in
  program order and completes before the next (a load returns the latest store, a store is
  visible to all when it completes: for an I/O master when its B has returned); MFENCE does
  nothing.
- ``RC``: a release-consistency client (doc/protocol.rst: V and I lines, dirty lines
  written back on release, self-invalidation on acquire). Threads on one RC port share
  that port's cache. A plain store writes the port's copy of the location (dirty); a plain
  load returns the port's copy when it has one, or fetches the location's current value
  into a clean copy; MFENCE is a release (every dirty copy of the port written to memory)
  followed by an acquire (every clean copy of the port dropped). At any time a cache may
  also write back a dirty copy or drop a clean one on its own (a replacement), so plain
  stores of one RC thread may become visible in any order and plain loads may return stale
  values: the release-consistency model, weaker than the client agent's own behaviour.

The runner fences every agent (ports in increasing order) before the threads start and
before the final loads, so the enumeration starts from empty caches and ends with every
dirty copy written back in that port order. Paths reaching the same state are explored once.
An outcome is a tuple of (key, value) pairs in key order, as in litmus_sc.
"""

from dv.litmus.litmus_instr import FENCE, LOAD, MOVI, STORE
from dv.litmus.litmus_sc import VALUE_MASK, explore, initial_state, live_threads, project
from dv.litmus.litmus_test_def import key_order, reg_key

STATE_LIMIT = 2_000_000
KINDS = ("SC", "RC")


def _set(tup, i, v):
    return tup[:i] + (v,) + tup[i + 1:]


def _cache_set(cache, loc, entry):
    d = dict(cache)
    if entry is None:
        d.pop(loc, None)
    else:
        d[loc] = entry
    return tuple(sorted(d.items()))


class _Enum:
    def __init__(self, test, kinds, ports):
        self.test = test
        self.kinds = kinds                     # per thread: "SC" or "RC"
        self.ports = ports                     # per thread: the port it runs on
        self.rc_ports = sorted({p for p, k in zip(ports, kinds) if k == "RC"})
        self.slot = {p: i for i, p in enumerate(self.rc_ports)}

    def start(self):
        pcs, regs, mem = initial_state(self.test)
        caches = tuple(() for _ in self.rc_ports)
        return (pcs, regs, mem, caches)

    def thread_step(self, state, tid):
        pcs, regs, mem, caches = state
        ins = self.test.threads[tid][pcs[tid]]
        tregs = dict(regs[tid])
        mem_d = dict(mem)
        rc = self.kinds[tid] == "RC"
        ci = self.slot.get(self.ports[tid])
        if ins.op == STORE:
            value = (ins.value if ins.src is None else tregs[ins.src]) & VALUE_MASK
            if rc:
                caches = _set(caches, ci, _cache_set(caches[ci], ins.loc, (value, True)))
            else:
                mem_d[ins.loc] = value
        elif ins.op == LOAD:
            if rc:
                entry = dict(caches[ci]).get(ins.loc)
                if entry is None:
                    entry = (mem_d[ins.loc], False)
                    caches = _set(caches, ci, _cache_set(caches[ci], ins.loc, entry))
                tregs[ins.reg] = entry[0]
            else:
                tregs[ins.reg] = mem_d[ins.loc]
        elif ins.op == MOVI:
            tregs[ins.reg] = ins.value
        else:
            assert ins.op == FENCE
            if rc:
                mem_d, _ = self.release(mem_d, caches[ci])
                caches = _set(caches, ci, ())       # acquire: the clean copies dropped
        new_regs = _set(regs, tid, tuple(sorted(tregs.items())))
        return (_set(pcs, tid, pcs[tid] + 1), new_regs, tuple(sorted(mem_d.items())), caches)

    @staticmethod
    def release(mem_d, cache):
        for loc, (value, dirty) in cache:
            if dirty:
                mem_d[loc] = value
        return mem_d, tuple((loc, (v, False)) for loc, (v, _) in cache)

    def cache_steps(self, state):
        """Replacements: a dirty copy written back, or a clean one dropped."""
        pcs, regs, mem, caches = state
        for ci, cache in enumerate(caches):
            for loc, (value, dirty) in cache:
                if dirty:
                    mem_d = dict(mem)
                    mem_d[loc] = value
                    new = _cache_set(cache, loc, (value, False))
                    yield (pcs, regs, tuple(sorted(mem_d.items())), _set(caches, ci, new))
                else:
                    yield (pcs, regs, mem, _set(caches, ci, _cache_set(cache, loc, None)))

    def final(self, state):
        pcs, regs, mem, caches = state
        mem_d = dict(mem)
        for ci in range(len(self.rc_ports)):
            mem_d, _ = self.release(mem_d, caches[ci])
        flat = dict(mem_d)
        for tid, tregs in enumerate(regs):
            for reg, value in tregs:
                flat[reg_key(tid, reg)] = value
        return flat

    def successors(self, state):
        nxt = [self.thread_step(state, tid) for tid in live_threads(self.test, state[0])]
        return nxt + list(self.cache_steps(state))

    def outcomes(self, keys):
        finals = explore(self.test.name, self.start(), self.successors,
                         lambda st: not live_threads(self.test, st[0]), STATE_LIMIT)
        return frozenset(project(self.test, self.final(st), keys) for st in finals)


def kind_outcomes(test, kinds, ports, keys=None):
    """Outcomes over keys with thread t of kind kinds[t] ("SC" or "RC") on port ports[t]."""
    if len(kinds) != len(test.threads) or len(ports) != len(test.threads):
        raise ValueError(f"{test.name}: one kind and one port per thread")
    for k in kinds:
        if k not in KINDS:
            raise ValueError(f"unknown thread kind {k!r}")
    keys = test.all_keys() if keys is None else tuple(sorted(keys, key=key_order))
    return _Enum(test, list(kinds), list(ports)).outcomes(keys)
