"""One repetition's plan for running a litmus test on client agents.

Drawn from the repetition's own seed, so that the plan of a repetition can be drawn again:
the port of each thread, the port that writes each location's initial value, the delay
before each thread starts and before each of its instructions (in the caller's time unit,
cycles in a simulation), and the port that reads each location's final value.
"""

import random
from dataclasses import dataclass


def random_placement(n_threads, ports, rng):
    """Threads on distinct ports when there are enough ports; otherwise every port is used
    and some carry more than one thread."""
    ports = list(ports)
    if not ports:
        raise ValueError("no client agents to place the threads on")
    if len(ports) >= n_threads:
        return dict(enumerate(rng.sample(ports, n_threads)))
    pool = [ports[i % len(ports)] for i in range(n_threads)]
    rng.shuffle(pool)
    return dict(enumerate(pool))


@dataclass
class LitmusSchedule:
    rep: int                 # repetition index
    seed: int                # the repetition's seed
    placement: dict          # thread -> port
    init_writers: dict       # location -> port storing its initial value
    start_delays: list       # per thread: delay before its first instruction
    op_delays: list          # per thread: per instruction, delay before it (first: 0)
    final_readers: dict      # location -> port loading its final value

    @classmethod
    def draw(cls, test, rep, seed, ports, placement=None, max_start_delay=32,
             max_op_delay=8):
        """placement: None (random), a dict thread -> port, or a callable(rng) -> dict."""
        rng = random.Random(seed)
        ports = sorted(ports)
        n_threads = len(test.threads)
        if placement is None:
            where = random_placement(n_threads, ports, rng)
        elif callable(placement):
            where = dict(placement(rng))
        else:
            where = dict(placement)
        if sorted(where) != list(range(n_threads)):
            raise ValueError(f"{test.name}: the placement must give a port to each of the "
                             f"{n_threads} threads, got {where}")
        for tid, port in where.items():
            if port not in ports:
                raise ValueError(f"{test.name}: thread {tid} placed on port {port}, which "
                                 f"has no agent")
        init_writers = {loc: rng.choice(ports) for loc in test.locations}
        start_delays = [rng.randint(0, max_start_delay) for _ in test.threads]
        op_delays = [[0] + [rng.randint(0, max_op_delay) for _ in thread[1:]]
                     for thread in test.threads]
        final_readers = {loc: rng.choice(ports) for loc in test.locations}
        return cls(rep, seed, where, init_writers, start_delays, op_delays, final_readers)

    def placement_text(self):
        return ", ".join(f"P{tid}->port {port}" for tid, port in sorted(self.placement.items()))
