"""The runner's agent interface on an I/O port's AXI4 master (cocotbext-axi AxiMaster).

A store is an AXI write of the 64-bit value (little-endian, at the address) that returns
once its B has arrived; a load an AXI read of the 8 bytes. The I/O bridge answers a write's
B once every line piece is complete at the home (doc/units/iobridge.rst, Write flow), and a
read-once GetV returns the line's value at its serialization, so each access is performed
before the next: ``kind`` "SC", and fence() has nothing to wait for. A response other than
OKAY raises (a litmus outcome of a failed access is an error, not a value).
"""

VALUE_BYTES = 8
VALUE_MASK = (1 << 64) - 1


class IopLitmusPort:
    kind = "SC"

    def __init__(self, master, port, axi_id=0):
        self.master = master
        self.port = port
        self.axi_id = axi_id

    async def load(self, addr):
        res = await self.master.read(addr, VALUE_BYTES, arid=self.axi_id)
        if res.resp != 0:
            raise RuntimeError(f"I/O port {self.port}: litmus load of {addr:#x} answered "
                               f"RRESP {res.resp}")
        return int.from_bytes(bytes(res.data), "little")

    async def store(self, addr, value):
        res = await self.master.write(addr, (value & VALUE_MASK).to_bytes(VALUE_BYTES,
                                                                          "little"),
                                      awid=self.axi_id)
        if res.resp != 0:
            raise RuntimeError(f"I/O port {self.port}: litmus store to {addr:#x} answered "
                               f"BRESP {res.resp}")

    async def fence(self):
        return None
