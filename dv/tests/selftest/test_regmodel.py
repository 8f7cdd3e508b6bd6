"""The testbench's register model (dv/env/ehn_regmodel.py) without a simulator.

Figures typed from doc/registers.rst and the "Register table as built" of
doc/units/register_block.rst (identification values per configuration, offsets, reset
values) are compared with what the model reads from the register description, and the
mirror's answers are tried on the access rules of doc/registers.rst ("Errors"), so that a
register test cannot pass on a model that predicts nothing.
"""

from dv.env.ehn_regmodel import MAP, NOT_BUILT, RegMirror
from dv.env.ehn_tb_cfg import read_config

# doc/units/register_block.rst, "Register table as built"
OFFSETS = {"HN_ID": 0x000, "HN_CFG_INFO0": 0x004, "HN_CFG_INFO1": 0x008, "HN_CTRL": 0x010,
           "HN_MODE": 0x014, "HN_STATUS": 0x018, "HN_TMO_SNP": 0x020, "HN_TMO_REQ": 0x024,
           "HN_TMO_MEM": 0x028, "HN_FLT_EN": 0x030, "HN_FLT_STATUS": 0x034,
           "HN_FLT_FATAL": 0x038, "HN_FLT_LOG0": 0x040, "HN_FLT_LOG1": 0x044,
           "HN_FLT_LOG2": 0x048, "HN_FLT_OVF": 0x04C, "HN_ERRINJ": 0x050, "HN_ISO": 0x060,
           "HN_CRD_STATUS": 0x01C, "HN_ISO_CLR": 0x064, "HN_ISO_SWEEP": 0x068,
           "HN_FLT_CNT0": 0x070, "HN_FLT_CNT3": 0x07C,
           "HN_PORTCFG0": 0x100, "HN_PORTCFG1": 0x104}
# HN_STATUS out of reset: IDLE and the seven unit idle bits [7:1] set, SWEEP_BUSY clear
RESETS = {"HN_ID": 0x45480200, "HN_CTRL": 0, "HN_MODE": 0, "HN_STATUS": 0xFF,
          "HN_CRD_STATUS": 0, "HN_TMO_SNP": 4096, "HN_TMO_REQ": 65536, "HN_TMO_MEM": 4096,
          "HN_FLT_EN": 0, "HN_FLT_STATUS": 0, "HN_FLT_FATAL": 0xA08, "HN_ISO": 0,
          "HN_ISO_CLR": 0, "HN_ISO_SWEEP": 0, "HN_FLT_CNT0": 0, "HN_FLT_OVF": 0}
INFO = {"soc-cluster": (0x07020408, 0x2810100B), "edge-pair": (0x04010102, 0x28080406)}


def mirror(config="edge-pair"):
    return RegMirror(read_config(config))


def test_offsets_and_not_built():
    for name, off in OFFSETS.items():
        assert MAP.addr(name) == off, name
    # doc/registers.rst, Built registers: every register of the map is built
    assert set(NOT_BUILT) == set()


def test_reset_values_per_configuration():
    for config, (info0, info1) in INFO.items():
        m = mirror(config)
        n_ccp = read_config(config)["N_CCP"]
        assert m.read(MAP.addr("HN_CFG_INFO0")) == (False, info0), config
        assert m.read(MAP.addr("HN_CFG_INFO1")) == (False, info1), config
        for name, val in RESETS.items():
            assert m.read(MAP.addr(name)) == (False, val), (config, name)
        for n in range(16):
            err, _ = m.read(MAP.addr("HN_PORTCFG0") + 4 * n)
            assert err == (n >= n_ccp), (config, n)
    # edge-pair: CCP_RC_MASK 2'b10, so port 1 resets to RC; WEIGHT resets to 1
    m = mirror()
    assert m.read(0x100) == (False, 0x10) and m.read(0x104) == (False, 0x11)


def test_refused_accesses():
    m = mirror()
    for addr in (0x00C, 0x001, 0x016, 0x0FC, 0x108, 0xFFC):
        assert m.read(addr) == (True, 0), hex(addr)
        assert m.write(addr, 0xFFFF_FFFF)[0], hex(addr)
    for name in ("HN_ID", "HN_CFG_INFO0", "HN_STATUS", "HN_FLT_LOG0", "HN_FLT_LOG1",
                 "HN_FLT_LOG2", "HN_CRD_STATUS", "HN_ISO_SWEEP", "HN_FLT_CNT0") + NOT_BUILT:
        assert m.write(MAP.addr(name), 0)[0], name
    assert m.write(0x050, 5)[0]                          # HN_ERRINJ.SEL not in the map
    assert m.write(0x050, 0x0203)[0]                     # CCP_PAR for port 2 (N_CCP 2)
    assert not m.write(0x050, 0x0103)[0]                 # CCP_PAR for port 1
    assert not m.write(0x060, 0xFFFF)[0]                 # HN_ISO: bits >= N_CCP read 0
    assert m.read(0x060) == (False, 0x3)
    assert m.write(0x014, 3)[0]                          # PROTO 3
    assert not m.write(0x014, 3, strb=0x2)[0]            # PROTO's byte not written
    assert m.read(0x014) == (False, 0)


def test_strobes_and_w1c():
    m = mirror()
    assert not m.write(0x028, 0x12345678, strb=0b0101)[0]
    assert m.read(0x028) == (False, 0x00341078)          # 4096 = 0x00001000
    assert not m.write(0x030, 0xFFFF_FFFF)[0]
    assert m.read(0x030) == (False, 0xFFF)               # FLT_N = 12: bits 12-15 read 0
    m.hw_set("HN_FLT_STATUS", 0x80)
    assert not m.write(0x034, 0x80, strb=0xE)[0]
    assert m.read(0x034) == (False, 0x80)
    assert not m.write(0x034, 0x80, strb=0x1)[0]
    assert m.read(0x034) == (False, 0)


def test_mode_and_class_lock():
    m = mirror()
    assert not m.write(0x010, 1)[0]                      # EN 1
    assert m.write(0x014, 1)[0]                          # PROTO change refused
    assert not m.write(0x014, 0)[0]                      # unchanged PROTO taken
    assert m.write(0x100, 0x11)[0]                       # CLASS change refused
    assert not m.write(0x100, 0x50)[0]                   # WEIGHT only taken
    assert m.read(0x100) == (False, 0x50)
    assert not m.write(0x010, 0)[0]                      # EN 0
    m.set_idle(False)
    assert m.write(0x014, 1)[0] and m.write(0x104, 0x10)[0]
    assert not m.write(0x104, 0x21)[0]
    m.set_idle(True)
    assert not m.write(0x014, 1)[0] and not m.write(0x104, 0x20)[0]
    assert m.read(0x014) == (False, 1) and m.read(0x104) == (False, 0x20)


def test_iso_set_and_release():
    # doc/registers.rst: HN_ISO write-one-to-set, released only by HN_ISO_CLR, which is
    # refused while the isolation sweep runs (HN_ISO_SWEEP.BUSY)
    m = mirror()
    assert not m.write(0x060, 0x1)[0] and m.read(0x060) == (False, 0x1)
    assert not m.write(0x060, 0x0)[0] and m.read(0x060) == (False, 0x1)   # 0 releases nothing
    assert not m.write(0x060, 0x2)[0] and m.read(0x060) == (False, 0x3)
    assert not m.write(0x060, 0x3, strb=0x2)[0] and m.read(0x060) == (False, 0x3)
    m.set_sweep(True, 17)
    assert m.read(0x068) == (False, (17 << 16) | 1)
    assert m.read(0x018) == (False, 0x1FE)               # SWEEP_BUSY 1, so IDLE 0
    assert m.write(0x064, 0x1)[0] and m.read(0x060) == (False, 0x3)       # refused
    m.set_sweep(False)
    assert m.read(0x018) == (False, 0xFF)
    assert not m.write(0x064, 0x1)[0] and m.read(0x060) == (False, 0x2)
    assert m.read(0x064) == (False, 0)                   # HN_ISO_CLR reads 0
    assert not m.write(0x064, 0x2, strb=0x2)[0] and m.read(0x060) == (False, 0x2)
    assert not m.write(0x064, 0xFFFF)[0] and m.read(0x060) == (False, 0x0)


def test_counts_and_lost():
    # doc/units/safety.rst, Fault collector: counts per source, LOST per source, a cleared
    # status bit clears its count
    m = mirror()
    assert not m.write(0x030, 0xFFF)[0]
    m.hw_fault(0, events=2)                              # CCP_PARITY twice
    assert m.read(0x070) == (False, 0x02)
    assert m.read(0x04C) == (False, (1 << 16) | 1)      # the second not logged: OVF, LOST 0
    m.hw_fault(7, events=1)                              # MEM_RESP: HN_FLT_CNT1 [31:24]
    assert m.read(0x074) == (False, 0x0100_0000)
    assert m.read(0x04C) == (False, (1 << 23) | (1 << 16) | 1)
    assert not m.write(0x034, 0x1)[0]                    # status bit 0 cleared: count 0
    assert m.read(0x070) == (False, 0) and m.read(0x074) == (False, 0x0100_0000)
    assert not m.write(0x04C, 1 << 16)[0]                # LOST bit 0 cleared alone
    assert m.read(0x04C) == (False, (1 << 23) | 1)
