"""One snoop seen on a SNP link, with the client's answer once it arrives."""

from dataclasses import dataclass


@dataclass(eq=False)
class ModelSnoop:
    port: int
    kind: str             # 'FGS', 'FGM', 'INV'
    hid: int
    line: int
    cycle: int
    answer: str = ""      # 'INV_ACK', 'SNP_ACK', 'SNP_CLEAN', 'SNP_DIRTY'
    data: bytes = b""
    poison: bool = False
    ans_cycle: int = -1
    txn: object = None    # ModelReq the snoop belongs to, once known
