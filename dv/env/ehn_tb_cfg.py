"""Testbench configuration: the shipped configuration's parameters and the test's options.

The parameters are read from rtl/top/configs/<name>.f (the -G lines every make target uses),
never retyped. The configuration name comes from the environment variable EHN_CONFIG, which
dv/run.py sets for every simulation.
"""

import os
import re
from dataclasses import dataclass, field
from pathlib import Path

from dv.env.ehn_defs import D

ROOT = Path(__file__).resolve().parents[2]
_LIT = re.compile(r"^(\d+)?'([bdhoBDHO])([0-9a-fA-F_]+)$")


def parse_literal(text):
    text = text.strip().strip('"')
    m = _LIT.match(text)
    if m:
        base = {"b": 2, "d": 10, "h": 16, "o": 8}[m.group(2).lower()]
        return int(m.group(3).replace("_", ""), base)
    return int(text.replace("_", ""))


def read_config(name):
    """-G lines of rtl/top/configs/<name>.f -> {parameter: int}."""
    path = ROOT / "rtl" / "top" / "configs" / f"{name}.f"
    params = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line.startswith("-G"):
            key, val = line[2:].split("=", 1)
            params[key] = parse_literal(val)
    return params


@dataclass
class EhnTbCfg:
    name: str
    seed: int
    params: dict = field(default_factory=dict)
    proto: int = D.PROTO_MESI
    core_period_ps: int = 2000      # 500 MHz
    apb_period_ps: int = 10000      # 100 MHz
    apb_offset_ps: int = 3141       # start of the APB clock, so the clocks keep no phase
    watchdog_cycles: int = 20000
    backpressure: bool = False
    rc_extra: int = 0               # ports a test programs as RC on top of CCP_RC_MASK
    mesi_extra: int = 0             # ports a test programs as MESI-class against CCP_RC_MASK
                                    # (HN_PORTCFGn.CLASS is writable; the mask is its reset)
    io_model: bool = False          # feed the I/O bridge's line requests to the model
    iop_raw: bool = False           # I/O ports driven by IopRaw (channel level) instead of
                                    # cocotbext-axi's AxiMaster

    @classmethod
    def from_env(cls, seed, **kw):
        name = os.environ.get("EHN_CONFIG")
        if not name:
            raise RuntimeError("EHN_CONFIG is not set: run the tests through dv/run.py")
        cfg = cls(name=name, seed=seed, params=read_config(name), **kw)
        return cfg

    @property
    def n_ccp(self):
        return self.params["N_CCP"]

    @property
    def n_mem(self):
        return self.params["N_MEM"]

    @property
    def n_iop(self):
        return self.params["N_IOP"]

    @property
    def sf_sets(self):
        return self.params["SF_SETS"]

    @property
    def sf_ways(self):
        return self.params["SF_WAYS"]

    @property
    def trk_depth(self):
        return self.params["TRK_DEPTH"]

    def port_rc(self, port):
        """Class of a port: CCP_RC_MASK bit n (the reset value), or set by the test."""
        mask = (self.params.get("CCP_RC_MASK", 0) | self.rc_extra) & ~self.mesi_extra
        return bool((mask >> port) & 1)

    @property
    def port_classes(self):
        return [D.CLASS_RC if self.port_rc(p) else D.CLASS_MESI for p in range(self.n_ccp)]
