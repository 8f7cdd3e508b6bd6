"""Register sequences over APB (doc/registers.rst, doc/integration.rst "Bring-up").

requirements(): exactly the requirements' bring-up example, then every register read
back: HN_MODE.PROTO=MOESI; HN_PORTCFG5.CLASS=RC (port 5 clipped to the configuration:
edge-pair has ports 0 and 1, so there port 1); HN_TMO_SNP=4096; HN_TMO_REQ=65536;
HN_FLT_EN=all; HN_CTRL.EN=1.

coherent(proto): the bring-up of the traffic tests in a directory mode: HN_MODE.PROTO =
proto (MESI, MOESI or MESIF; written while HN_CTRL.EN is 0 and no client holds a line, as
doc/protocol.rst requires), every HN_PORTCFGn.CLASS as the configuration (and the test)
says with WEIGHT 1, HN_FLT_EN all, EN=1; HN_MODE is read back. mesi() is coherent(MESI).

Addresses, field positions, encodings and reset values come from the register model read
from the register description (dv/env/ehn_regmodel.py), the configuration-dependent values
from the configuration's parameters; none from the RTL include.
"""

from dv.env.ehn_regmodel import FLT_N, MAP, RegMirror

PROTO = MAP.enum("ehn_proto_e")
CLASS = MAP.enum("ehn_class_e")
FLT_ALL = MAP.field("HN_FLT_EN", "SRC").mask
# what HN_FLT_EN reads after a write of FLT_ALL: the bits of sources >= FLT_N read 0
# (doc/registers.rst, Fault sources and classes)
FLT_ALL_READ = FLT_ALL & ((1 << FLT_N) - 1)
EN = MAP.field("HN_CTRL", "EN")
MODE_PROTO = MAP.field("HN_MODE", "PROTO")
PC_CLASS = MAP.field("HN_PORTCFG0", "CLASS")
PC_WEIGHT = MAP.field("HN_PORTCFG0", "WEIGHT")


def portcfg_value(cls, weight):
    return PC_WEIGHT.put(PC_CLASS.put(0, cls), weight)


class EhnBringup:
    def __init__(self, env):
        self.env = env
        self.apb = env.apb
        self.cfg = env.cfg

    def portcfg(self, port):
        return MAP.addr(f"HN_PORTCFG{port}")

    def cfg_info(self):
        m = RegMirror(self.cfg.params)
        return m.value("HN_CFG_INFO0"), m.value("HN_CFG_INFO1")

    async def identify(self):
        info0, info1 = self.cfg_info()
        await self.apb.expect(MAP.addr("HN_ID"), MAP.field("HN_ID", "VALUE").reset, "HN_ID")
        await self.apb.expect(MAP.addr("HN_CFG_INFO0"), info0, "HN_CFG_INFO0")
        await self.apb.expect(MAP.addr("HN_CFG_INFO1"), info1, "HN_CFG_INFO1")

    async def reset_values(self):
        """Every built register that software can write, and HN_STATUS, at reset."""
        m = RegMirror(self.cfg.params)
        names = ["HN_CTRL", "HN_MODE", "HN_STATUS", "HN_TMO_SNP", "HN_TMO_REQ", "HN_TMO_MEM",
                 "HN_FLT_EN", "HN_FLT_STATUS", "HN_FLT_FATAL"]
        names += [f"HN_PORTCFG{p}" for p in range(self.cfg.n_ccp)]
        for name in names:
            await self.apb.expect(MAP.addr(name), m.value(name), name)

    async def requirements(self):
        a = self.apb
        port = min(5, self.cfg.n_ccp - 1)
        pc = portcfg_value(CLASS["RC"], PC_WEIGHT.reset)
        await a.write(MAP.addr("HN_MODE"), MODE_PROTO.put(0, PROTO["MOESI"]))
        await a.write(self.portcfg(port), pc)
        await a.write(MAP.addr("HN_TMO_SNP"), 4096)
        await a.write(MAP.addr("HN_TMO_REQ"), 65536)
        await a.write(MAP.addr("HN_FLT_EN"), FLT_ALL)
        await a.write(MAP.addr("HN_CTRL"), EN.put(0, 1))
        await a.expect(MAP.addr("HN_MODE"), MODE_PROTO.put(0, PROTO["MOESI"]), "HN_MODE")
        await a.expect(self.portcfg(port), pc, f"HN_PORTCFG{port}")
        await a.expect(MAP.addr("HN_TMO_SNP"), 4096, "HN_TMO_SNP")
        await a.expect(MAP.addr("HN_TMO_REQ"), 65536, "HN_TMO_REQ")
        await a.expect(MAP.addr("HN_FLT_EN"), FLT_ALL_READ, "HN_FLT_EN")
        await a.expect(MAP.addr("HN_CTRL"), EN.put(0, 1), "HN_CTRL")
        return port

    async def mesi(self):
        await self.coherent(PROTO["MESI"])

    async def coherent(self, proto):
        if proto not in (PROTO["MESI"], PROTO["MOESI"], PROTO["MESIF"]):
            raise ValueError(f"HN_MODE.PROTO {proto} is not MESI, MOESI or MESIF")
        a = self.apb
        await a.write(MAP.addr("HN_MODE"), MODE_PROTO.put(0, proto))
        for p in range(self.cfg.n_ccp):
            cls = CLASS["RC"] if self.cfg.port_rc(p) else CLASS["MESI"]
            await a.write(self.portcfg(p), portcfg_value(cls, 1))
        await a.write(MAP.addr("HN_FLT_EN"), FLT_ALL)
        await a.write(MAP.addr("HN_CTRL"), EN.put(0, 1))
        await a.expect(MAP.addr("HN_MODE"), MODE_PROTO.put(0, proto), "HN_MODE")
        await a.expect(MAP.addr("HN_CTRL"), EN.put(0, 1), "HN_CTRL")
