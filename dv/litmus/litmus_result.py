"""What a litmus run observed: a histogram of final states and every forbidden one."""

from collections import Counter
from dataclasses import dataclass, field

from dv.litmus.litmus_sc import outcome_text


@dataclass
class LitmusResult:
    name: str
    cond: str                                     # the condition, in herd notation
    cond_holds_sc: bool                           # its verdict under SC
    keys: tuple                                   # observed keys
    allowed: frozenset                            # SC outcomes over keys
    repetitions: int = 0
    histogram: Counter = field(default_factory=Counter)
    cond_seen: int = 0                            # repetitions whose state satisfies it
    forbidden: list = field(default_factory=list)  # (schedule, outcome)
    # with thread kinds (litmus_rc): per placement of kinds, the outcomes its model allows
    by_kinds: dict = field(default_factory=dict)    # kinds text -> (allowed, Counter seen)

    @property
    def ok(self):
        return not self.forbidden

    def record(self, schedule, outcome, satisfies, allowed=None, kinds_text=None):
        """allowed: the outcomes the repetition's model allows (default: SC's)."""
        self.repetitions += 1
        self.histogram[outcome] += 1
        if satisfies:
            self.cond_seen += 1
        if allowed is not None:
            entry = self.by_kinds.setdefault(kinds_text, (allowed, Counter()))
            entry[1][outcome] += 1
        if outcome not in (self.allowed if allowed is None else allowed):
            self.forbidden.append((schedule, outcome))

    def summary(self):
        lines = [f"Test {self.name}: {self.repetitions} repetitions, "
                 f"{'no forbidden state' if self.ok else f'{len(self.forbidden)} FORBIDDEN'}"]
        for outcome, count in sorted(self.histogram.items()):
            mark = "  " if outcome in self.allowed else "* "
            lines.append(f"  {mark}{count:6d} : {outcome_text(outcome)}")
        seen = len(set(self.histogram) & self.allowed)
        lines.append(f"  SC allows {len(self.allowed)} states over {' '.join(self.keys)}; "
                     f"{seen} seen")
        lines.append(f"  {self.cond}: {'Ok' if self.cond_holds_sc else 'No'} under SC; "
                     f"proposition satisfied in {self.cond_seen} repetitions")
        for text, (allowed, seen) in sorted(self.by_kinds.items()):
            lines.append(f"  threads on {text}: {sum(seen.values())} repetitions, the model "
                         f"allows {len(allowed)} states, {len(set(seen) & allowed)} seen, "
                         f"{len(set(seen) - allowed)} forbidden seen")
        for schedule, outcome in self.forbidden[:10]:
            lines.append(f"  forbidden at repetition {schedule.rep} (seed {schedule.seed:#x}; "
                         f"{schedule.placement_text()}): {outcome_text(outcome)}")
        if len(self.forbidden) > 10:
            lines.append(f"  ... and {len(self.forbidden) - 10} more")
        return "\n".join(lines)
