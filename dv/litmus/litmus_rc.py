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
  values. Between two fences an RC thread may also perform its plain accesses out of
  program order (release consistency orders ordinary accesses only against the
  synchronizing ones): an access may be performed before earlier ones of its thread that
  are not yet performed, unless one of them is an MFENCE, touches the same location, or
  shares a register with it (reads what it writes, writes what it reads or writes). This is
  the release-consistency model, weaker than the client agent's own behaviour (which
  performs each thread's accesses in program order).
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


def _regs_of(ins):
    """(registers read, registers written) of an instruction."""
    reads = {ins.src} if ins.op == STORE and ins.src is not None else set()
    writes = {ins.reg} if ins.op in (LOAD, MOVI) else set()
    return reads, writes


def _ordered(earlier, later):
    """True when `later` may not be performed before `earlier` in an RC thread."""
    if FENCE in (earlier.op, later.op):
        return True
    if earlier.loc is not None and earlier.loc == later.loc:
        return True
    r1, w1 = _regs_of(earlier)
    r2, w2 = _regs_of(later)
    return bool(r2 & w1 or w2 & (r1 | w1))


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
        ahead = tuple(frozenset() for _ in self.test.threads)
        return (pcs, regs, mem, caches, ahead)

    def performable(self, state, tid):
        """Indices of the instructions thread tid may perform next: its first not yet
        performed one and, for an RC thread, any later access that no earlier pending
        instruction orders (an MFENCE, the same location, a shared register)."""
        pcs, ahead = state[0], state[4]
        prog = self.test.threads[tid]
        pc = pcs[tid]
        out = [pc]
        if self.kinds[tid] != "RC":
            return out
        pending = [prog[pc]]
        for j in range(pc + 1, len(prog)):
            if j in ahead[tid]:
                continue
            ins = prog[j]
            if ins.op == FENCE:
                break
            if not any(_ordered(p, ins) for p in pending):
                out.append(j)
            pending.append(ins)
        return out

    def thread_step(self, state, tid, j):
        pcs, regs, mem, caches, ahead = state
        ins = self.test.threads[tid][j]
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
        pc, done = pcs[tid], ahead[tid]
        if j == pc:
            pc += 1
            while pc in done:
                done = done - {pc}
                pc += 1
        else:
            done = done | {j}
        return (_set(pcs, tid, pc), new_regs, tuple(sorted(mem_d.items())), caches,
                _set(ahead, tid, done))

    @staticmethod
    def release(mem_d, cache):
        for loc, (value, dirty) in cache:
            if dirty:
                mem_d[loc] = value
        return mem_d, tuple((loc, (v, False)) for loc, (v, _) in cache)

    def cache_steps(self, state):
        """Replacements: a dirty copy written back, or a clean one dropped."""
        pcs, regs, mem, caches, ahead = state
        for ci, cache in enumerate(caches):
            for loc, (value, dirty) in cache:
                if dirty:
                    mem_d = dict(mem)
                    mem_d[loc] = value
                    new = _cache_set(cache, loc, (value, False))
                    yield (pcs, regs, tuple(sorted(mem_d.items())), _set(caches, ci, new), ahead)
                else:
                    yield (pcs, regs, mem, _set(caches, ci, _cache_set(cache, loc, None)), ahead)

    def final(self, state):
        pcs, regs, mem, caches, _ = state
        mem_d = dict(mem)
        for ci in range(len(self.rc_ports)):
            mem_d, _ = self.release(mem_d, caches[ci])
        flat = dict(mem_d)
        for tid, tregs in enumerate(regs):
            for reg, value in tregs:
                flat[reg_key(tid, reg)] = value
        return flat

    def successors(self, state):
        nxt = [self.thread_step(state, tid, j) for tid in live_threads(self.test, state[0])
               for j in self.performable(state, tid)]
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
