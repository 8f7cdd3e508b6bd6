"""reg_driver: the C driver (sw/ehn_drv.c) run against the RTL.

Route: the driver is compiled with gcc into a shared library (build/sw/<config>/), loaded with
ctypes; its read32/write32 hooks are Python callbacks that run each access on the APB port
through cocotb's bridge (cocotb.task.bridge runs the driver call in a thread, and
cocotb.task.resume runs one APB access in the simulation from that thread, blocking it).
Each hook access is checked against the register model (dv/env/ehn_regmodel.py) as it
happens; a hook returns nonzero when the access completed with PSLVERR.

1. ehn_read_info: EHN_OK and every field as the configuration's parameters give it.
2. ehn_bringup with the requirements' values (MOESI; the RC port 5, clipped to the last port
   in edge-pair; HN_TMO_SNP 4096; HN_TMO_REQ 65536; HN_FLT_EN all): EHN_OK; the writes in
   the order of ehn_drv.h (HN_MODE, every HN_PORTCFGn, HN_TMO_SNP, HN_TMO_REQ, HN_FLT_EN,
   HN_CTRL last); every register then equal to a model that had the requirements' values
   written by the test itself.
3. ehn_bringup again with another mode while HN_CTRL.EN is 1: EHN_ERR_BUS (the HN_MODE write
   is refused) and nothing changed; with an RC port the build lacks: EHN_ERR_ARG, no write.
4. ehn_fault_status (0) and ehn_fault_clear: EHN_OK.
5. The safety manager's calls (doc/registers.rst "Built registers", doc/units/safety.rst):
   ehn_fault_log_read EHN_OK with no fault logged, ehn_fault_log_clear EHN_OK; ehn_inject
   (SF_DBL) and ehn_inject_selftest EHN_ERR_TIMEOUT, because the snoop filter does not take
   the injection yet (HN_ERRINJ.SEL stays armed); ehn_isolate on and off EHN_OK. Every access
   is checked against the register model.
"""

import ctypes
import re
import subprocess
from ctypes import CFUNCTYPE, POINTER, Structure, byref, c_int, c_uint, c_uint32, c_uint64, c_void_p

import pyuvm
from cocotb.task import bridge, resume

from dv.env.ehn_regbus import RegBus
from dv.env.ehn_regmodel import MAP, ROOT, RegMirror
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 2750
SW = ROOT / "sw"
CFLAGS = ["-std=c11", "-O2", "-Wall", "-Wextra", "-Werror", "-shared", "-fPIC"]
MAX_POLLS = 8

READ32 = CFUNCTYPE(c_int, c_void_p, c_uint32, POINTER(c_uint32))
WRITE32 = CFUNCTYPE(c_int, c_void_p, c_uint32, c_uint32)


class Dev(Structure):
    _fields_ = [("read32", READ32), ("write32", WRITE32), ("ctx", c_void_p)]


class Info(Structure):
    _fields_ = [("id", c_uint32), ("n_ccp", c_uint), ("n_iop", c_uint), ("n_mem", c_uint),
                ("trk_depth", c_uint), ("sf_sets", c_uint), ("sf_ways", c_uint),
                ("iop_data_w", c_uint), ("pa_w", c_uint)]


class Bringup(Structure):
    _fields_ = [("proto", c_uint), ("rc_ports", c_uint32), ("tmo_snp", c_uint32),
                ("tmo_req", c_uint32), ("flt_en", c_uint32)]


class FaultLog(Structure):
    _fields_ = [("valid", c_uint), ("cls", c_uint), ("src", c_uint), ("port", c_uint),
                ("trk", c_uint), ("addr", c_uint64), ("overflow", c_uint)]


def return_codes():
    """EHN_OK and EHN_ERR_* from the driver's header."""
    text = (SW / "ehn_drv.h").read_text()
    codes = {m.group(1): int(m.group(2)) for m in
             re.finditer(r"#define\s+(EHN_OK|EHN_ERR_\w+)\s+\(?(-?\d+)\)?", text)}
    for name in ("EHN_OK", "EHN_ERR_BUS", "EHN_ERR_ARG", "EHN_ERR_TIMEOUT"):
        if name not in codes:
            raise RuntimeError(f"{name} not found in sw/ehn_drv.h")
    return codes


def build_driver(config):
    """Compile the driver into build/sw/<config>/ (one folder per configuration, so that
    the configurations' runs can go on at the same time)."""
    lib_path = ROOT / "build" / "sw" / config / "libehn_drv.so"
    lib_path.parent.mkdir(parents=True, exist_ok=True)
    cmd = ["gcc", *CFLAGS, "-I", str(SW), str(SW / "ehn_drv.c"), "-o", str(lib_path)]
    res = subprocess.run(cmd, capture_output=True, text=True)
    if res.returncode != 0:
        raise RuntimeError(f"driver build failed: {' '.join(cmd)}\n{res.stderr}")
    lib = ctypes.CDLL(str(lib_path))
    for fn in ("ehn_read_info", "ehn_bringup", "ehn_fault_status", "ehn_fault_clear",
               "ehn_fault_log_read", "ehn_fault_log_clear", "ehn_inject",
               "ehn_inject_selftest", "ehn_isolate"):
        getattr(lib, fn).restype = c_int
    return lib


@bridge
def call(fn, *args):
    """Run one driver call in a bridge thread; its hooks resume the simulation."""
    return fn(*args)


@pyuvm.test()
class RegDriver(EhnBaseTest):
    SEED = SEED

    async def bringup(self):
        pass

    async def body(self):
        self.rc = return_codes()
        self.lib = build_driver(self.cfg.name)
        self.bus = RegBus(self.env)
        self.trace = []
        self.hook_errors = []
        self.dev = Dev(READ32(self._read32), WRITE32(self._write32), None)
        await self.info()
        await self.bringup_requirements()
        await self.bringup_refused()
        await self.faults()
        await self.not_built()
        await self.bus.check_map("end")
        for text in self.hook_errors:
            self.env.error(text)
        self.logger.info(f"reg_driver: {len(self.trace)} driver accesses, "
                         f"{self.bus.checks} accesses checked against the model")

    # -- hooks (run in the bridge thread) ------------------------------------------------
    def _read32(self, ctx, offset, value):
        try:
            err, val = resume(self.bus.check_read)(offset, "driver")
            self.trace.append(("r", offset, val))
            value[0] = 0 if val is None else val
            return 1 if err else 0
        except BaseException as exc:    # an exception must not cross into C
            self.hook_errors.append(f"read32 hook at {offset:#x}: {exc!r}")
            return 1

    def _write32(self, ctx, offset, data):
        try:
            err = resume(self.bus.check_write)(offset, data, 0xF, "driver")
            self.trace.append(("w", offset, data))
            return 1 if err else 0
        except BaseException as exc:
            self.hook_errors.append(f"write32 hook at {offset:#x}: {exc!r}")
            return 1

    async def drv(self, name, *args):
        first = len(self.trace)
        rc = await call(getattr(self.lib, name), byref(self.dev), *args)
        return rc, self.trace[first:]

    def expect_rc(self, name, rc, exp):
        self.check(rc == self.rc[exp], f"{name} returned {rc}, expected {exp} "
                   f"({self.rc[exp]})")

    # -- cases ---------------------------------------------------------------------------
    async def info(self):
        info = Info()
        rc, _ = await self.drv("ehn_read_info", byref(info))
        self.expect_rc("ehn_read_info", rc, "EHN_OK")
        p = self.cfg.params
        exp = {"id": MAP.field("HN_ID", "VALUE").reset, "n_ccp": p["N_CCP"],
               "n_iop": p["N_IOP"], "n_mem": p["N_MEM"], "trk_depth": p["TRK_DEPTH"],
               "sf_sets": p["SF_SETS"], "sf_ways": p["SF_WAYS"],
               "iop_data_w": p["IOP_DATA_W"], "pa_w": p["PA_W"]}
        for key, val in exp.items():
            self.check(getattr(info, key) == val,
                       f"ehn_read_info: {key} {getattr(info, key)}, expected {val}")

    async def bringup_requirements(self):
        n = self.cfg.n_ccp
        port = min(5, n - 1)
        proto = MAP.enum("ehn_proto_e")["MOESI"]
        flt_all = MAP.field("HN_FLT_EN", "SRC").mask
        cfg = Bringup(proto, 1 << port, 4096, 65536, flt_all)
        rc, acc = await self.drv("ehn_bringup", byref(cfg))
        self.expect_rc("ehn_bringup", rc, "EHN_OK")
        writes = [off for kind, off, _ in acc if kind == "w"]
        order = ([MAP.addr("HN_MODE")] + [MAP.addr(f"HN_PORTCFG{i}") for i in range(n)]
                 + [MAP.addr(r) for r in ("HN_TMO_SNP", "HN_TMO_REQ", "HN_FLT_EN", "HN_CTRL")])
        self.check(writes == order, f"ehn_bringup wrote {[hex(w) for w in writes]}, expected "
                   f"{[hex(w) for w in order]}")
        self.check(acc and acc[-1][0] == "w" and acc[-1][1] == MAP.addr("HN_CTRL"),
                   "ehn_bringup: HN_CTRL not the last access")
        # the requirements' values written into a fresh model by the test itself
        exp = RegMirror(self.cfg.params)
        pc_class = MAP.field("HN_PORTCFG0", "CLASS")
        cls = MAP.enum("ehn_class_e")
        exp.write(MAP.addr("HN_MODE"), MAP.field("HN_MODE", "PROTO").put(0, proto))
        for i in range(n):
            addr = MAP.addr(f"HN_PORTCFG{i}")
            want = cls["RC"] if i == port else cls["MESI"]
            exp.write(addr, pc_class.put(exp.value(f"HN_PORTCFG{i}"), want))
        exp.write(MAP.addr("HN_TMO_SNP"), 4096)
        exp.write(MAP.addr("HN_TMO_REQ"), 65536)
        exp.write(MAP.addr("HN_FLT_EN"), flt_all)
        exp.write(MAP.addr("HN_CTRL"), MAP.field("HN_CTRL", "EN").put(0, 1))
        for reg in exp.live_regs():
            got = self.bus.mirror.value(reg.name)
            self.check(got == exp.value(reg.name),
                       f"after ehn_bringup {reg.name} is {got:#010x}, the requirements' "
                       f"bring-up gives {exp.value(reg.name):#010x}")
        await self.bus.check_map("after ehn_bringup")

    async def bringup_refused(self):
        n = self.cfg.n_ccp
        flt_all = MAP.field("HN_FLT_EN", "SRC").mask
        cfg = Bringup(MAP.enum("ehn_proto_e")["MESIF"], 0, 100, 200, flt_all)
        rc, _ = await self.drv("ehn_bringup", byref(cfg))
        self.expect_rc("ehn_bringup with HN_CTRL.EN 1 and another mode", rc, "EHN_ERR_BUS")
        cfg = Bringup(MAP.enum("ehn_proto_e")["MESI"], 1 << n, 100, 200, flt_all)
        rc, acc = await self.drv("ehn_bringup", byref(cfg))
        self.expect_rc(f"ehn_bringup with RC port {n}", rc, "EHN_ERR_ARG")
        self.check(all(kind == "r" for kind, _, _ in acc),
                   f"ehn_bringup refused for its argument still wrote: {acc}")
        await self.bus.check_map("after the refused bring-ups")

    async def faults(self):
        status = c_uint32(0xDEAD)
        rc, _ = await self.drv("ehn_fault_status", byref(status))
        self.expect_rc("ehn_fault_status", rc, "EHN_OK")
        self.check(status.value == 0, f"ehn_fault_status: {status.value:#x}, expected 0")
        rc, _ = await self.drv("ehn_fault_clear", c_uint32(MAP.field("HN_FLT_STATUS",
                                                                     "SRC").mask))
        self.expect_rc("ehn_fault_clear", rc, "EHN_OK")

    async def not_built(self):
        """The safety manager's calls; the injection is not applied yet (no receiver)."""
        sel = MAP.enum("ehn_errinj_sel_e")
        log = FaultLog()
        rc, _ = await self.drv("ehn_fault_log_read", byref(log))
        self.expect_rc("ehn_fault_log_read", rc, "EHN_OK")
        self.check(log.valid == 0, f"ehn_fault_log_read: a fault is logged ({log.src})")
        calls = [("ehn_fault_log_clear", (), "EHN_OK"),
                 ("ehn_inject", (c_uint(sel["SF_DBL"]), c_uint(0), c_uint(MAX_POLLS)),
                  "EHN_ERR_TIMEOUT"),
                 ("ehn_inject_selftest", (c_uint(0), c_uint(MAX_POLLS)), "EHN_ERR_TIMEOUT"),
                 ("ehn_isolate", (c_uint(0), c_uint(1)), "EHN_OK"),
                 ("ehn_isolate", (c_uint(0), c_uint(0)), "EHN_OK")]
        for name, args, expect in calls:
            rc, acc = await self.drv(name, *args)
            self.expect_rc(name, rc, expect)
            self.logger.info(f"{name}: {len(acc)} accesses made")
        await self.bus.check_map("after the safety manager's calls")
