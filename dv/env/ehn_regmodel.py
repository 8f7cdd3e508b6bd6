"""Register model of the testbench, read from the register description (SystemRDL).

The map (names, offsets, fields, software access, write-one-to-clear, reset values and
encodings) is compiled from rtl/regs/ehn_regmap.rdl with systemrdl-compiler at import time;
nothing here comes from the RTL or rtl/include/ehn_regmap.vh. What the description cannot
say is typed in below from doc/registers.rst, each item naming its section:

- which registers are not built yet ("Built registers"): every access answers PSLVERR;
- the identification values of HN_CFG_INFO0/1 per configuration parameter (the register
  table's field descriptions: N_CCP, log2(TRK_DEPTH), IOP_DATA_W / 8, ...);
- the reset value of HN_PORTCFGn.CLASS, bit n of CCP_RC_MASK (the description's text);
- the refusals of "Errors": PROTO 3, a change of HN_MODE.PROTO or HN_PORTCFGn.CLASS while
  HN_CTRL.EN is 1 or HN_STATUS.IDLE is 0, HN_PORTCFGn with n >= N_CCP, an HN_ISO_CLR write
  while the isolation sweep runs; an HN_SF_CLR write naming a set or way the filter lacks
  (the register's description);
- HN_PORTRST and HN_SF_CLR's SET and WAY: write-only pulses, reading 0;
- the fault-source vectors (SRC of HN_FLT_EN, HN_FLT_STATUS, HN_FLT_FATAL): bits at or above
  the number of sources (FLT_N, the size of the source enumeration) read 0;
- HN_ISO_CLR: a 1 in bit n releases port n (clears HN_ISO bit n; HN_ISO itself is
  write-one-to-set by its description's onwrite property);
- the values of the status registers the hardware drives (HN_STATUS, HN_CRD_STATUS,
  HN_ISO_SWEEP) out of reset with no traffic: every unit idle, no credit outstanding, no
  sweep running. A test tells the mirror what the hardware is doing (set_idle, set_sweep,
  set_crd) before it compares a read of them.

RegMap is the map; RegMirror predicts, per configuration, what every access returns
(PRDATA and PSLVERR) and holds the value each register must read back. A test applies each
access it makes to the mirror and compares what the block returned with the prediction.
Use: ``from dv.env.ehn_regmodel import MAP``; ``MAP.addr("HN_PORTCFG1")``,
``MAP.field("HN_MODE", "PROTO").lsb``, ``MAP.enum("ehn_proto_e")["MOESI"]``.
"""

from dataclasses import dataclass
from pathlib import Path

from systemrdl import RDLCompiler
from systemrdl.node import RegNode
from systemrdl.rdltypes import AccessType, OnWriteType

ROOT = Path(__file__).resolve().parents[2]
RDL = ROOT / "rtl" / "regs" / "ehn_regmap.rdl"
WINDOW = 4096                   # doc/registers.rst: a 4 KiB window (PADDR[11:0])
WORD = 4

# doc/registers.rst "Built registers": the safety manager's registers are not built yet
NOT_BUILT = ()


def _log2(v):
    return v.bit_length() - 1


# doc/registers.rst register table: the identification fields from the build parameters
CFG_FIELDS = {
    ("HN_CFG_INFO0", "N_CCP"): lambda p: p["N_CCP"],
    ("HN_CFG_INFO0", "N_IOP"): lambda p: p["N_IOP"],
    ("HN_CFG_INFO0", "N_MEM"): lambda p: p["N_MEM"],
    ("HN_CFG_INFO0", "TRK_LOG2"): lambda p: _log2(p["TRK_DEPTH"]),
    ("HN_CFG_INFO1", "SETS_LOG2"): lambda p: _log2(p["SF_SETS"]),
    ("HN_CFG_INFO1", "WAYS"): lambda p: p["SF_WAYS"],
    ("HN_CFG_INFO1", "IOP_BYTES"): lambda p: p["IOP_DATA_W"] // 8,
    ("HN_CFG_INFO1", "PA_W"): lambda p: p["PA_W"],
}


@dataclass(frozen=True)
class Field:
    name: str
    lsb: int
    width: int
    readable: bool              # software reads the field (sw = r or rw)
    writable: bool              # software writes the field (sw = w or rw)
    w1c: bool                   # onwrite = woclr
    w1s: bool                   # onwrite = woset
    pulse: bool                 # singlepulse: reads as zero
    reset: object               # int, or None (a value the hardware drives)
    encode: str                 # enumeration name, or None

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb

    def get(self, value):
        return (value & self.mask) >> self.lsb

    def put(self, value, fval):
        return (value & ~self.mask) | ((fval << self.lsb) & self.mask)


@dataclass(frozen=True)
class Reg:
    name: str                   # HN_PORTCFG array elements are HN_PORTCFG0, HN_PORTCFG1, ...
    offset: int
    fields: tuple
    array: str                  # array name (HN_PORTCFG) or None
    index: int                  # array index or None

    @property
    def writable(self):
        return any(f.writable for f in self.fields)

    @property
    def read_mask(self):
        m = 0
        for f in self.fields:
            if f.readable and not f.pulse:
                m |= f.mask
        return m

    def field(self, name):
        for f in self.fields:
            if f.name == name:
                return f
        raise KeyError(f"{self.name} has no field {name}")


class RegMap:
    """The compiled register description."""

    def __init__(self, path=RDL):
        rdlc = RDLCompiler()
        rdlc.compile_file(str(path))
        top = rdlc.elaborate("ehn_regmap").top
        self.regs = {}
        self.enums = {}
        self.arrays = {}
        for node in top.descendants(unroll=True):
            if not isinstance(node, RegNode):
                continue
            index = node.current_idx[0] if node.is_array else None
            name = node.inst_name if index is None else f"{node.inst_name}{index}"
            fields = tuple(self._field(f) for f in node.fields())
            reg = Reg(name, node.absolute_address, fields,
                      node.inst_name if node.is_array else None, index)
            self.regs[name] = reg
            if node.is_array:
                self.arrays.setdefault(node.inst_name, []).append(reg)
        self.by_offset = {r.offset: r for r in self.regs.values()}

    def _field(self, f):
        sw = f.get_property("sw")
        enc = f.get_property("encode")
        if enc is not None:
            self.enums[enc.type_name] = {m.name: m.value for m in enc}
        return Field(f.inst_name, f.lsb, f.width,
                     readable=sw in (AccessType.r, AccessType.rw),
                     writable=sw in (AccessType.w, AccessType.rw),
                     w1c=f.get_property("onwrite") == OnWriteType.woclr,
                     w1s=f.get_property("onwrite") == OnWriteType.woset,
                     pulse=bool(f.get_property("singlepulse")),
                     reset=f.get_property("reset"),
                     encode=None if enc is None else enc.type_name)

    def reg(self, name):
        return self.regs[name]

    def addr(self, name):
        return self.regs[name].offset

    def field(self, reg, field):
        return self.regs[reg].field(field)

    def enum(self, name):
        return self.enums[name]

    def portcfg(self, n):
        return self.regs[f"HN_PORTCFG{n}"]


MAP = RegMap()

# Fault sources: the size of the source enumeration (doc/registers.rst, Fault sources and
# classes); the SRC vectors' bits at or above it read 0 and ignore writes.
FLT_N = len(MAP.enum("ehn_flt_src_e"))
FLT_VECTORS = ("HN_FLT_EN", "HN_FLT_STATUS", "HN_FLT_FATAL")
# Status registers the hardware drives; out of reset, with no traffic, every *_IDLE field
# reads 1 and every other field 0.
HW_STATUS = ("HN_STATUS", "HN_CRD_STATUS", "HN_ISO_SWEEP", "HN_SF_CLR")


def reg_has(name, field=None):
    """The description has the register (and the field)."""
    reg = MAP.regs.get(name)
    if reg is None or field is None:
        return reg is not None
    return any(f.name == field for f in reg.fields)


def strobe_mask(strb):
    """PSTRB -> bit mask of the bytes written."""
    m = 0
    for b in range(WORD):
        if (strb >> b) & 1:
            m |= 0xFF << (8 * b)
    return m


class RegMirror:
    """Expected contents and answers of the register block for one configuration."""

    def __init__(self, params, regmap=MAP):
        self.map = regmap
        self.params = params
        self.n_ccp = params["N_CCP"]
        self.idle = True
        self.values = {}
        self.reset()

    # -- what the map holds in this configuration ------------------------------------------
    def built(self, reg):
        if reg.name in NOT_BUILT:
            return False
        if reg.array == "HN_PORTCFG" and reg.index >= self.n_ccp:
            return False
        return True

    def lookup(self, addr):
        """Register at a byte address, or None (not in the map, or not word-aligned)."""
        if addr % WORD:
            return None
        return self.map.by_offset.get(addr)

    def live_regs(self):
        return [r for r in self.map.regs.values() if self.built(r)]

    # -- reset -----------------------------------------------------------------------------
    def reset_value(self, reg):
        value = 0
        for f in reg.fields:
            if (reg.name, f.name) in CFG_FIELDS:
                fval = CFG_FIELDS[(reg.name, f.name)](self.params)
            elif reg.array == "HN_PORTCFG" and f.name == "CLASS":
                fval = (self.params.get("CCP_RC_MASK", 0) >> reg.index) & 1
            elif reg.name in HW_STATUS and f.reset is None:
                fval = 1 if f.name.endswith("IDLE") else 0   # idle, nothing outstanding
            elif f.reset is None:
                raise ValueError(f"{reg.name}.{f.name} has no reset value in the model")
            else:
                fval = f.reset
            value = f.put(value, fval)
        return value

    def reset(self):
        self.idle = True
        self.values = {r.name: self.reset_value(r) for r in self.live_regs()}

    # -- hardware-side inputs --------------------------------------------------------------
    def set_idle(self, idle):
        """HN_STATUS.IDLE and every unit's *_IDLE field (each follows the tracker's until its
        unit's occupancy output exists: doc/registers.rst, HN_STATUS)."""
        self.idle = bool(idle)
        reg = self.map.reg("HN_STATUS")
        v = self.values["HN_STATUS"]
        for f in reg.fields:
            if f.name.endswith("IDLE"):
                v = f.put(v, int(idle))
        self.values["HN_STATUS"] = v

    def sweep_busy(self):
        if not reg_has("HN_ISO_SWEEP", "BUSY"):
            return False
        return bool(self.map.field("HN_ISO_SWEEP", "BUSY").get(self.values["HN_ISO_SWEEP"]))

    def set_sweep(self, busy, sets_left=0):
        """The isolation sweep's state as the hardware has it: HN_ISO_SWEEP.BUSY and
        SETS_LEFT, HN_STATUS.SWEEP_BUSY."""
        if reg_has("HN_ISO_SWEEP"):
            reg = self.map.reg("HN_ISO_SWEEP")
            v = reg.field("BUSY").put(0, int(busy))
            if reg_has("HN_ISO_SWEEP", "SETS_LEFT"):
                v = reg.field("SETS_LEFT").put(v, sets_left)
            self.values["HN_ISO_SWEEP"] = v
        if reg_has("HN_STATUS", "SWEEP_BUSY"):
            f = self.map.field("HN_STATUS", "SWEEP_BUSY")
            v = f.put(self.values["HN_STATUS"], int(busy))
            # IDLE: every unit idle and no sweep running (the field's description)
            units = [g.get(v) for g in self.map.reg("HN_STATUS").fields
                     if g.name.endswith("_IDLE")]
            idle = self.map.field("HN_STATUS", "IDLE")
            self.values["HN_STATUS"] = idle.put(v, int(all(units) and not busy))

    def set_crd(self, ports):
        """HN_CRD_STATUS.PORTS as the hardware has it."""
        f = self.map.field("HN_CRD_STATUS", "PORTS")
        self.values["HN_CRD_STATUS"] = f.put(self.values["HN_CRD_STATUS"], ports)

    def hw_set(self, reg_name, bits):
        """Status bits set by the hardware (a fault event of an enabled source)."""
        self.values[reg_name] |= bits & self.map.reg(reg_name).read_mask

    def hw_fault(self, src, events=1, port=0, trk=0, addr=0):
        """`events` fault events of source `src` in consecutive cycles (doc/units/safety.rst,
        Fault collector): the HN_FLT_STATUS bit when the source is enabled; the source's
        HN_FLT_CNT count, one per event, stopping at its maximum; the first-error log when it
        holds no fault (class FATAL when the source's HN_FLT_FATAL bit is set, else its base
        class: CORR for SF_CORR, UNCORR for every other source); HN_FLT_OVF.OVF and the
        source's HN_FLT_OVF.LOST bit for every enabled event that finds the log full."""
        srcs = self.map.enum("ehn_flt_src_e")
        classes = self.map.enum("ehn_flt_class_e")
        if not (self.values["HN_FLT_EN"] >> src) & 1:
            return
        self.hw_set("HN_FLT_STATUS", 1 << src)
        self.count(src, events)
        log0 = self.map.reg("HN_FLT_LOG0")
        for _ in range(events):
            if log0.field("VALID").get(self.values["HN_FLT_LOG0"]):
                self.lost(src)
                continue
            if (self.values["HN_FLT_FATAL"] >> src) & 1:
                cls = classes["FATAL"]
            else:
                cls = classes["CORR"] if src == srcs["SF_CORR"] else classes["UNCORR"]
            v = 0
            for name, val in (("CLASS", cls), ("SRC", src), ("PORT", port), ("TRK", trk),
                              ("VALID", 1)):
                v = log0.field(name).put(v, val)
            self.values["HN_FLT_LOG0"] = v
            self.values["HN_FLT_LOG1"] = addr & 0xFFFF_FFFF
            self.values["HN_FLT_LOG2"] = (addr >> 32) & self.map.reg("HN_FLT_LOG2").read_mask

    def lost(self, src):
        """An enabled event of `src` not logged: HN_FLT_OVF.OVF and LOST bit `src`."""
        reg = self.map.reg("HN_FLT_OVF")
        v = reg.field("OVF").put(self.values["HN_FLT_OVF"], 1)
        if reg_has("HN_FLT_OVF", "LOST"):
            lost = reg.field("LOST")
            v = lost.put(v, lost.get(v) | (1 << src))
        self.values["HN_FLT_OVF"] = v

    @staticmethod
    def cnt_field(src):
        """(register name, field) of source `src`'s count in HN_FLT_CNTn, or None."""
        name = f"HN_FLT_CNT{src // 4}"
        if not reg_has(name, f"SRC{src % 4}"):
            return None
        return name, MAP.field(name, f"SRC{src % 4}")

    def count(self, src, events):
        where = self.cnt_field(src)
        if where is None:
            return
        name, f = where
        cap = (1 << f.width) - 1
        self.values[name] = f.put(self.values[name], min(cap, f.get(self.values[name]) + events))

    def clear_log(self):
        """HN_FLT_OVF.CLR_LOG written with 1: HN_FLT_LOG0.VALID cleared (the description's
        field text), so that the next fault is logged."""
        valid = self.map.reg("HN_FLT_LOG0").field("VALID")
        self.values["HN_FLT_LOG0"] = valid.put(self.values["HN_FLT_LOG0"], 0)

    def value(self, name):
        return self.values[name]

    # -- software accesses -----------------------------------------------------------------
    def read(self, addr):
        """-> (pslverr, prdata)."""
        reg = self.lookup(addr)
        if reg is None or not self.built(reg):
            return True, 0
        return False, self.values[reg.name] & reg.read_mask

    def write_value(self, reg, data, strb):
        """The value a write would leave (before the refusals of "Errors")."""
        old = self.values[reg.name]
        bytes_m = strobe_mask(strb)
        new = old
        for f in reg.fields:
            if not f.writable or f.pulse:
                continue
            if f.w1c:
                new &= ~(data & bytes_m & f.mask)
            elif f.w1s:
                new |= data & bytes_m & f.mask
            else:
                new = (new & ~(f.mask & bytes_m)) | (data & f.mask & bytes_m)
        if reg.name in FLT_VECTORS:
            src = reg.field("SRC")
            new &= ~src.mask | (((1 << FLT_N) - 1) << src.lsb)
        return new

    def refused(self, reg, new):
        """Reason a write of a built, writable register is refused, or None."""
        old = self.values[reg.name]
        locked = self.map.field("HN_CTRL", "EN").get(self.values["HN_CTRL"]) == 1 or not self.idle
        if reg.name == "HN_MODE":
            proto = reg.field("PROTO")
            if proto.get(new) not in self.map.enum("ehn_proto_e").values():
                return "HN_MODE.PROTO reserved value"
            if proto.get(new) != proto.get(old) and locked:
                return "HN_MODE.PROTO change while enabled or not idle"
        if reg.array == "HN_PORTCFG":
            cls = reg.field("CLASS")
            if cls.get(new) != cls.get(old) and locked:
                return f"{reg.name}.CLASS change while enabled or not idle"
        if reg.name == "HN_ISO_CLR" and self.sweep_busy():
            return "HN_ISO_CLR while the isolation sweep runs"
        if reg.name == "HN_SF_CLR" and (reg.field("SET").get(new) >= self.params["SF_SETS"] or
                                        reg.field("WAY").get(new) >= self.params["SF_WAYS"]):
            return "HN_SF_CLR names a set or way the snoop filter lacks"
        if reg.name == "HN_ERRINJ":
            sel = reg.field("SEL").get(new)
            sels = self.map.enum("ehn_errinj_sel_e")
            if sel not in sels.values():
                return "HN_ERRINJ.SEL value not in the map"
            if sel == sels["CCP_PAR"] and reg.field("PORT").get(new) >= self.n_ccp:
                return "HN_ERRINJ CCP_PAR for a port the build lacks"
        return None

    def write(self, addr, data, strb=0xF):
        """-> (pslverr, reason). Applies the write when it is taken."""
        reg = self.lookup(addr)
        if reg is None:
            return True, "address not in the map"
        if not self.built(reg):
            return True, f"{reg.name} not built"
        if not reg.writable:
            return True, f"{reg.name} read-only"
        new = self.write_value(reg, data, strb)
        why = self.refused(reg, new)
        if why:
            return True, why
        if reg.name == "HN_FLT_STATUS":
            # a cleared status bit clears its source's count (the field's description)
            cleared = self.values[reg.name] & ~new
            for src in range(FLT_N):
                where = self.cnt_field(src)
                if where is not None and (cleared >> (reg.field("SRC").lsb + src)) & 1:
                    self.values[where[0]] = where[1].put(self.values[where[0]], 0)
        if reg.name == "HN_FLT_OVF":
            clr = reg.field("CLR_LOG")
            if clr.get(data & strobe_mask(strb)):
                self.clear_log()
        if reg.name == "HN_ISO":
            # HN_ISO.PORTS: bits n >= N_CCP read 0 and ignore writes (the field's description)
            new &= (1 << self.n_ccp) - 1
        if reg.name == "HN_ISO_CLR":
            # bit n written 1 releases port n; the register itself holds nothing to read back
            ports = self.map.field("HN_ISO", "PORTS")
            fmask = 0
            for f in reg.fields:
                fmask |= f.mask
            rel = data & strobe_mask(strb) & fmask & ((1 << self.n_ccp) - 1)
            self.values["HN_ISO"] &= ~ports.put(0, rel)
            new = 0
        if reg.name in ("HN_PORTRST", "HN_SF_CLR"):
            # write-only pulses: nothing is held to read back (HN_SF_CLR.BUSY is the hardware's)
            new = 0
        self.values[reg.name] = new
        return False, None
