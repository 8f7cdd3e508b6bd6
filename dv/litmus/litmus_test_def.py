"""A parsed litmus test: threads, initial state and final condition.

State keys follow the herd notation: a register is "T:REG" (thread T, for example "0:EAX"),
a memory location is its name ("x"). The final condition is a tree of tuples:
("or", [e, ...]), ("and", [e, ...]), ("not", e), ("eq", key, value), ("true",), ("false",).
"""

from dataclasses import dataclass, field

from dv.litmus.litmus_instr import LOAD, MOVI

EXISTS = "exists"
NOT_EXISTS = "~exists"
FORALL = "forall"
QUANTIFIERS = (EXISTS, NOT_EXISTS, FORALL)


def reg_key(tid, reg):
    return f"{tid}:{reg}"


def is_reg_key(key):
    return ":" in key


def key_order(key):
    """Registers first, by thread then name; then locations by name."""
    if is_reg_key(key):
        tid, reg = key.split(":")
        return (0, int(tid), reg)
    return (1, 0, key)


def cond_keys(expr):
    """Every state key the condition expression names."""
    kind = expr[0]
    if kind == "eq":
        return {expr[1]}
    if kind == "not":
        return cond_keys(expr[1])
    if kind in ("and", "or"):
        keys = set()
        for sub in expr[1]:
            keys |= cond_keys(sub)
        return keys
    return set()


def cond_eval(expr, state):
    """Evaluate the condition on a final state (a mapping from key to value)."""
    kind = expr[0]
    if kind == "eq":
        return state[expr[1]] == expr[2]
    if kind == "not":
        return not cond_eval(expr[1], state)
    if kind == "and":
        return all(cond_eval(sub, state) for sub in expr[1])
    if kind == "or":
        return any(cond_eval(sub, state) for sub in expr[1])
    return kind == "true"


def cond_text(expr):
    """The condition in herd notation (fully parenthesised below the top level)."""
    kind = expr[0]
    if kind == "eq":
        return f"{expr[1]}={expr[2]}"
    if kind == "not":
        return f"not ({cond_text(expr[1])})"
    if kind in ("and", "or"):
        sep = " /\\ " if kind == "and" else " \\/ "
        parts = []
        for sub in expr[1]:
            text = cond_text(sub)
            parts.append(f"({text})" if sub[0] in ("and", "or") else text)
        return sep.join(parts)
    return kind


@dataclass
class LitmusTest:
    arch: str                                   # "X86"
    name: str
    doc: str = ""                               # the quoted description
    info: dict = field(default_factory=dict)    # herd "Key=Value" lines before the state
    init: dict = field(default_factory=dict)    # key -> initial value, as written
    threads: list = field(default_factory=list)  # per thread: list of LitmusInstr
    locations: tuple = ()                       # every memory location, sorted
    extra_keys: tuple = ()                      # keys of a "locations [...]" clause
    quantifier: str = EXISTS                    # one of QUANTIFIERS
    cond: tuple = ("true",)
    source: str = "<string>"

    def initial(self, key):
        """Initial value of a register or location: as written, else 0."""
        return self.init.get(key, 0)

    def thread_regs(self, tid):
        """Registers of a thread: named by its instructions or given an initial value."""
        regs = {ins.reg for ins in self.threads[tid] if ins.op in (LOAD, MOVI)}
        regs |= {ins.src for ins in self.threads[tid] if ins.src is not None}
        prefix = f"{tid}:"
        regs |= {key[len(prefix):] for key in self.init if key.startswith(prefix)}
        return sorted(regs)

    def cond_keys(self):
        """Keys the final condition and the locations clause name, in key order."""
        return tuple(sorted(cond_keys(self.cond) | set(self.extra_keys), key=key_order))

    def all_keys(self):
        """Every register of every thread and every location, in key order."""
        keys = set(self.locations) | set(self.cond_keys())
        for tid in range(len(self.threads)):
            keys |= {reg_key(tid, reg) for reg in self.thread_regs(tid)}
        return tuple(sorted(keys, key=key_order))

    def cond_holds(self, state):
        return cond_eval(self.cond, state)

    def cond_str(self):
        return f"{self.quantifier} ({cond_text(self.cond)})"
