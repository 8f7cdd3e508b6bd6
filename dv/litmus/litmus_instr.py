"""One instruction of a litmus thread, as parsed from the X86 dialect of the herd format."""

from dataclasses import dataclass

STORE = "store"     # MOV [x],$imm or MOV [x],REG
LOAD = "load"       # MOV REG,[x]
MOVI = "movi"       # MOV REG,$imm
FENCE = "fence"     # MFENCE
OPS = (STORE, LOAD, MOVI, FENCE)


@dataclass(frozen=True)
class LitmusInstr:
    op: str                  # one of OPS
    loc: str = None          # STORE, LOAD: the memory location
    reg: str = None          # LOAD, MOVI: destination register
    value: int = None        # STORE (immediate), MOVI: the value
    src: str = None          # STORE from a register: the source register
    line: int = 0            # source line
    text: str = ""           # the instruction as written

    def __str__(self):
        return self.text
