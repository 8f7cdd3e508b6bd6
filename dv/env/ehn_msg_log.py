"""Log of every coherent-port message, for tests that check from the messages what happened.

Connected to every coherent-port monitor's combined analysis port by the environment. The
race tests use it to show that the race they arrange really happened (for example, a PutM's
REQ handshake before the Fwd-GetM handshake at the same port); the metric tests read cycles
from it. Messages are kept in the order the monitors publish them. With the environment
variable EHN_MSG_TRACE naming a file, every message is also written there, one line each
(a trace for debugging a failure; the file goes in the build folder).
"""

import os

from pyuvm import uvm_subscriber

from dv.env.ehn_defs import D

SNP_NAME = {D.SNP_FWD_GETS: "Fwd-GetS", D.SNP_FWD_GETM: "Fwd-GetM", D.SNP_INV: "Inv"}


class EhnMsgLog(uvm_subscriber):
    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.msgs = []
        path = os.environ.get("EHN_MSG_TRACE")
        self.trace = open(path, "w") if path else None

    def write(self, msg):
        self.msgs.append(msg)
        if self.trace is not None:
            self.trace.write(f"{self.text(msg)} opcode {msg.opcode} grant {msg.grant} ack "
                             f"{msg.ack_cnt} data {msg.data[:8].hex()}\n")
            self.trace.flush()

    def clear(self):
        self.msgs = []

    def find(self, port=None, link=None, opcode=None, since=0, **fields):
        """Messages matching every given field (cycle >= since), in publication order."""
        out = []
        for m in self.msgs:
            if m.cycle < since:
                continue
            if port is not None and m.port != port:
                continue
            if link is not None and m.link != link:
                continue
            if opcode is not None and m.opcode != opcode:
                continue
            if any(getattr(m, k) != v for k, v in fields.items()):
                continue
            out.append(m)
        return out

    def first(self, **kw):
        found = self.find(**kw)
        return found[0] if found else None

    @staticmethod
    def text(msg):
        what = SNP_NAME.get(msg.opcode, msg.opcode) if msg.link == "snp" else msg.opcode
        return (f"port {msg.port} {msg.link} {what} cycle {msg.cycle} txnid {msg.txnid} "
                f"hid {msg.hid} addr {msg.addr:#x}")
