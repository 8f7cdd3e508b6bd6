"""One outstanding request of a Python client cache."""

from dataclasses import dataclass, field

from cocotb.triggers import Event


@dataclass
class CcpClientTxn:
    opcode: int
    line: int                          # line-aligned byte address
    txnid: int = -1
    hid: int = 0
    acks_need: int = -1                # from DATA or GRANT; -1 until then
    acks_got: int = 0                  # relayed INV_ACKs (may arrive before DATA)
    answered: bool = False             # DATA, GRANT, PUT_ACK or COMP received
    with_data: bool = False            # holds a write-data slot (PutM, PutO, PutV, ATOMIC)
    be: int = 0                        # PutV: the byte enables sent
    issue_cycle: int = 0
    failed: bool = False               # DATA with err: the home failed the request
    lost_line: bool = False            # GetM from S or F invalidated before its answer
    comp_queued: bool = False          # COMP_ACK queued: the request is complete
    grant: int = -1                    # grant of DATA or GRANT, installed at completion
    data: bytes = b""                  # DATA's line (empty for GRANT)
    poison: bool = False
    store: tuple = None                # (offset, bytes) of a store installed with the grant
    store_done: bool = False           # the store was applied when the grant was installed
    done: Event = field(default_factory=Event)
