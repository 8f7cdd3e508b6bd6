"""The reference model's record of one cache line: directory entry, memory image, value."""

from collections import deque
from dataclasses import dataclass, field


@dataclass(eq=False)
class ModelLine:
    index: int                  # line index (byte address >> 6)
    mem: bytes                  # memory image in serialization order
    state: str = "I"            # directory state: 'I', 'S', 'EM', 'O', 'F'
    owner: object = None        # owner or forwarder port
    sharers: frozenset = frozenset()
    mem_poison: bool = False
    latest: object = None       # last value in serialization order; None while an E/M owner
                                # may have written it
    pending: list = field(default_factory=list)     # requests seen, not answered, REQ order
    open: list = field(default_factory=list)        # answered, awaiting COMP_ACK or snoops
    snoops: list = field(default_factory=list)      # snoops not yet attributed
    evicts: list = field(default_factory=list)      # back-invalidations seen, not applied
    exp_writes: deque = field(default_factory=deque)  # (data, strb, poison,
    #                                                   merged poison, what)
    obs_writes: deque = field(default_factory=deque)  # MemMsg

    def dir(self):
        return (self.state, self.owner, self.sharers)

    def addr(self):
        return self.index << 6
