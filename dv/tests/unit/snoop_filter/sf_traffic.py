"""Lookup streams for the snoop-filter unit tests. Each is a callable gen(bench) -> line or None,
called once per cycle in which no lookup is waiting for lk_ready_o."""

from collections import deque



class DistinctLines:
    """Random non-conflicting traffic: a lookup in every cycle (valid_p = 1.0), each to a line
    that differs from every line of the previous `window` lookups, with a uniformly random set.
    A fraction `reuse_p` of the lookups goes to a line the model's directory holds (a hit,
    which the engine changes or empties); the rest go to lines never looked up before (a miss,
    which the engine allocates while the set has an empty way)."""

    def __init__(self, rng, p, valid_p=1.0, reuse_p=0.5, window=8):
        self.rng = rng
        self.p = p
        self.valid_p = valid_p
        self.reuse_p = reuse_p
        self.recent = deque(maxlen=window)
        self.next_tag = 1

    def fresh(self, set_idx):
        tag = self.next_tag
        self.next_tag += 1
        if self.next_tag >= (1 << self.p.tag_w):
            self.next_tag = 1
        return self.p.line_of(tag, set_idx)

    def __call__(self, bench):
        rng = self.rng
        if self.valid_p < 1.0 and rng.random() >= self.valid_p:
            return None
        set_idx = rng.randrange(self.p.sf_sets)
        line = None
        if rng.random() < self.reuse_p:
            row = bench.model.sets.get(set_idx)
            if row is not None:
                held = [self.p.line_of(t, set_idx) for (t, st, _, _) in row.ways if st]
                held = [ln for ln in held if ln not in self.recent]
                if held:
                    line = rng.choice(held)
        if line is None:
            line = self.fresh(set_idx)
        self.recent.append(line)
        return line


class SetPool:
    """Heavy same-set reuse: lookups to a few sets, each with a pool of tags somewhat larger
    than the ways, so that hits, misses with an empty way and misses in a full set all occur,
    and back-to-back lookups of one set are frequent."""

    def __init__(self, rng, p, sets, tags_per_set, valid_p=0.9, tags=None):
        self.rng = rng
        self.p = p
        self.sets = list(sets)
        self.tags = tags or {s: rng.sample(range(1, 1 << min(self.p.tag_w, 20)), tags_per_set)
                             for s in self.sets}
        self.valid_p = valid_p

    def __call__(self, bench):
        rng = self.rng
        if rng.random() >= self.valid_p:
            return None
        s = rng.choice(self.sets)
        return self.p.line_of(rng.choice(self.tags[s]), s)


class SameBank:
    """Bank conflicts: every lookup goes to one bank (line[bank_w-1:0] fixed), to `n_sets` sets of
    that bank, with a pool of tags per set. With `like`, the sets and tags are the first
    n_sets of another SameBank's (so that the directory's contents keep hitting)."""

    def __init__(self, rng, p, bank, n_sets, tags_per_set, valid_p=1.0, like=None):
        if like is not None:
            sets = like.pool.sets[:n_sets]
            tags = {s: like.pool.tags[s] for s in sets}
        else:
            rows = rng.sample(range(p.rows_per_bank), min(n_sets, p.rows_per_bank))
            sets = [p.set_at(bank, r) for r in rows]
            tags = None
        self.pool = SetPool(rng, p, sets, tags_per_set, valid_p, tags=tags)

    def __call__(self, bench):
        return self.pool(bench)


class Mixed:
    """Random mixture of the streams above, switching every `phase` calls."""

    def __init__(self, rng, gens, phase):
        self.rng = rng
        self.gens = gens
        self.phase = phase
        self.count = 0
        self.cur = gens[0]

    def __call__(self, bench):
        self.count += 1
        if self.count % self.phase == 0:
            self.cur = self.rng.choice(self.gens)
        return self.cur(bench)


def one_bank_sets(p, bank):
    return [p.set_at(bank, r) for r in range(p.rows_per_bank)]


__all__ = ["DistinctLines", "SetPool", "SameBank", "Mixed", "one_bank_sets"]
