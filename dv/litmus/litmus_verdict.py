"""The verdict of a litmus test's final condition under sequential consistency."""

from dataclasses import dataclass

from dv.litmus.litmus_test_def import EXISTS, FORALL, NOT_EXISTS


@dataclass(frozen=True)
class LitmusVerdict:
    name: str
    quantifier: str          # exists, ~exists or forall
    keys: tuple              # the observed keys, in key order
    outcomes: frozenset      # every SC final state over keys (tuples of (key, value))
    witnesses: frozenset     # the outcomes that satisfy the condition's proposition

    @property
    def reachable(self):
        """Some SC execution ends in a state that satisfies the proposition."""
        return bool(self.witnesses)

    @property
    def holds(self):
        """The quantified condition holds under SC (herd's "Ok")."""
        if self.quantifier == EXISTS:
            return bool(self.witnesses)
        if self.quantifier == NOT_EXISTS:
            return not self.witnesses
        assert self.quantifier == FORALL
        return self.witnesses == self.outcomes

    def text(self):
        return (f"{self.name}: {'Ok' if self.holds else 'No'} under SC ({self.quantifier}; "
                f"{len(self.witnesses)} of {len(self.outcomes)} final states satisfy it)")
