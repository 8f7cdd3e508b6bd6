"""One request as the reference model tracks it, from its REQ handshake to its completion."""

from dataclasses import dataclass, field


@dataclass(eq=False)
class ModelReq:
    port: int
    txnid: int
    op: object            # message name ('GetS' ...) or None for an illegal opcode
    opcode: int
    addr: int             # byte address
    line: int             # line index (addr >> 6)
    aop: int
    asize: int
    cycle: int            # REQ handshake cycle
    seq: int              # global REQ order
    expect_drop: bool = False   # dropped at ingress or illegal by class: answered RSPH_ERR
    drop_why: str = ""          # with expect_drop: 'parity', 'opcode', 'credit', 'class', 'aop'
    # WR_DATA (PutM, PutO, PutV, ATOMIC), paired in order per port
    data: object = None
    be: int = 0
    dpoison: bool = False
    data_cycle: object = None
    # serialization
    rule: object = None         # row applied (None: not yet serialized)
    dir_before: object = None   # (state, owner, sharers) the row was matched against
    answered: bool = False      # DATA, GRANT, PUT_ACK or COMP seen
    answer: str = ""
    hid: object = None
    ack_cnt: int = 0
    relayed: int = 0            # INV_ACKs relayed to the requester on hrsp
    exp_fwd: object = None      # (port, 'FGS' or 'FGM') or None
    exp_inv: frozenset = frozenset()
    snoops: list = field(default_factory=list)

    def desc(self):
        return f"{self.op or f'opcode {self.opcode}'} port {self.port} txnid {self.txnid}"
