"""Register sequences over APB (doc/registers.rst, doc/integration.rst "Bring-up").

requirements(): exactly the requirements' bring-up example, then every register read
back: HN_MODE.PROTO=MOESI; HN_PORTCFG5.CLASS=RC (port 5 clipped to the configuration:
edge-pair has ports 0 and 1, so there port 1); HN_TMO_SNP=4096; HN_TMO_REQ=65536;
HN_FLT_EN=all; HN_CTRL.EN=1.

coherent(proto): the bring-up of the traffic tests in a directory mode: HN_MODE.PROTO =
proto (MESI, MOESI or MESIF; written while HN_CTRL.EN is 0 and no client holds a line, as
doc/protocol.rst requires), every HN_PORTCFGn.CLASS as the configuration (and the test)
says with WEIGHT 1, HN_FLT_EN all, EN=1; HN_MODE is read back. mesi() is coherent(MESI).

Expected values come from doc/registers.rst and the configuration's parameters.
"""

from dv.env.ehn_defs import D

FLT_ALL = (1 << D.FLT_N) - 1


def log2(v):
    return v.bit_length() - 1


class EhnBringup:
    def __init__(self, env):
        self.env = env
        self.apb = env.apb
        self.cfg = env.cfg

    def portcfg(self, port):
        return D.HN_PORTCFG0 + 4 * port

    def cfg_info(self):
        p = self.cfg.params
        info0 = (p["N_CCP"] | (p["N_IOP"] << 8) | (p["N_MEM"] << 16)
                 | (log2(p["TRK_DEPTH"]) << 24))
        info1 = (log2(p["SF_SETS"]) | (p["SF_WAYS"] << 8) | ((p["IOP_DATA_W"] // 8) << 16)
                 | (p["PA_W"] << 24))
        return info0, info1

    async def identify(self):
        info0, info1 = self.cfg_info()
        await self.apb.expect(D.HN_ID, D.HN_ID_VALUE, "HN_ID")
        await self.apb.expect(D.HN_CFG_INFO0, info0, "HN_CFG_INFO0")
        await self.apb.expect(D.HN_CFG_INFO1, info1, "HN_CFG_INFO1")

    async def reset_values(self):
        a = self.apb
        await a.expect(D.HN_CTRL, 0, "HN_CTRL")
        await a.expect(D.HN_MODE, D.PROTO_MESI, "HN_MODE")
        await a.expect(D.HN_STATUS, 1 << D.HN_STATUS_IDLE_B, "HN_STATUS")
        await a.expect(D.HN_TMO_SNP, D.HN_TMO_SNP_RST, "HN_TMO_SNP")
        await a.expect(D.HN_TMO_REQ, D.HN_TMO_REQ_RST, "HN_TMO_REQ")
        await a.expect(D.HN_TMO_MEM, D.HN_TMO_MEM_RST, "HN_TMO_MEM")
        await a.expect(D.HN_FLT_EN, 0, "HN_FLT_EN")
        await a.expect(D.HN_FLT_STATUS, 0, "HN_FLT_STATUS")
        await a.expect(D.HN_FLT_FATAL, 0x208, "HN_FLT_FATAL")
        for p in range(self.cfg.n_ccp):
            reset_class = (self.cfg.params.get("CCP_RC_MASK", 0) >> p) & 1
            await a.expect(self.portcfg(p),
                           reset_class | (D.PORT_WEIGHT_RST << D.HN_PORTCFG_WEIGHT_LSB),
                           f"HN_PORTCFG{p}")

    async def requirements(self):
        a = self.apb
        port = min(5, self.cfg.n_ccp - 1)
        pc = D.CLASS_RC | (D.PORT_WEIGHT_RST << D.HN_PORTCFG_WEIGHT_LSB)
        await a.write(D.HN_MODE, D.PROTO_MOESI << D.HN_MODE_PROTO_LSB)
        await a.write(self.portcfg(port), pc)
        await a.write(D.HN_TMO_SNP, 4096)
        await a.write(D.HN_TMO_REQ, 65536)
        await a.write(D.HN_FLT_EN, FLT_ALL)
        await a.write(D.HN_CTRL, 1 << D.HN_CTRL_EN_B)
        await a.expect(D.HN_MODE, D.PROTO_MOESI, "HN_MODE")
        await a.expect(self.portcfg(port), pc, f"HN_PORTCFG{port}")
        await a.expect(D.HN_TMO_SNP, 4096, "HN_TMO_SNP")
        await a.expect(D.HN_TMO_REQ, 65536, "HN_TMO_REQ")
        await a.expect(D.HN_FLT_EN, FLT_ALL, "HN_FLT_EN")
        await a.expect(D.HN_CTRL, 1, "HN_CTRL")
        return port

    async def mesi(self):
        await self.coherent(D.PROTO_MESI)

    async def coherent(self, proto):
        if proto not in (D.PROTO_MESI, D.PROTO_MOESI, D.PROTO_MESIF):
            raise ValueError(f"HN_MODE.PROTO {proto} is not MESI, MOESI or MESIF")
        a = self.apb
        await a.write(D.HN_MODE, proto << D.HN_MODE_PROTO_LSB)
        for p in range(self.cfg.n_ccp):
            cls = D.CLASS_RC if self.cfg.port_rc(p) else D.CLASS_MESI
            await a.write(self.portcfg(p), cls | (1 << D.HN_PORTCFG_WEIGHT_LSB))
        await a.write(D.HN_FLT_EN, FLT_ALL)
        await a.write(D.HN_CTRL, 1 << D.HN_CTRL_EN_B)
        await a.expect(D.HN_MODE, proto, "HN_MODE")
        await a.expect(D.HN_CTRL, 1, "HN_CTRL")
