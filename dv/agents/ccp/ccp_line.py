"""One line held by a Python client cache."""

from dataclasses import dataclass, field


@dataclass
class CcpLine:
    state: str = "I"                  # 'I', 'S', 'E', 'M', 'O', 'F' (MESI-class) or 'V' (RC)
    data: bytearray = field(default_factory=lambda: bytearray(64))
    poison: bool = False              # the data arrived poisoned: not to be used as good data
    dirty_be: int = 0                 # RC: bytes written since the last PutV (64-bit mask)
