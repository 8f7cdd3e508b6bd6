"""Encodings and widths of Ermine-HN, read from the RTL's localparam include files.

The testbench never retypes an encoding: every name below comes from
rtl/include/ehn_defs.vh and rtl/include/ehn_regmap.vh, parsed at import time.
Use: ``from dv.env.ehn_defs import D``; then ``D.REQ_GETS``, ``D.CCP_TXN_W``.
"""

import re
from pathlib import Path

_INC = Path(__file__).resolve().parents[2] / "rtl" / "include"
_FILES = ("ehn_defs.vh", "ehn_regmap.vh")

# localparam [range] NAME = value;   (value: sized literal, decimal, or earlier name)
_LP = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"^(\d+)?'([bdhoBDHO])([0-9a-fA-F_xzXZ]+)$")


def _value(text, known):
    text = text.strip()
    m = _SIZED.match(text)
    if m:
        base = {"b": 2, "d": 10, "h": 16, "o": 8}[m.group(2).lower()]
        return int(m.group(3).replace("_", ""), base)
    if re.fullmatch(r"\d[\d_]*", text):
        return int(text.replace("_", ""))
    # simple expressions of earlier names and integers (e.g. REG_DATA_W/8)
    expr = re.sub(r"\b([A-Za-z_]\w*)\b", lambda n: str(known[n.group(1)]), text)
    expr = expr.replace("/", "//")
    if not re.fullmatch(r"[\d\s+\-*/()]+", expr):
        raise ValueError(f"cannot evaluate localparam value {text!r}")
    return int(eval(expr, {"__builtins__": {}}))  # noqa: S307 (digits and operators only)


class _Defs:
    def __init__(self):
        self._names = {}
        for name in _FILES:
            for line in (_INC / name).read_text().splitlines():
                m = _LP.match(line)
                if m:
                    self._names[m.group(1)] = _value(m.group(2), self._names)
        # every name also as an instance attribute, so that D.NAME is a plain attribute
        # read (the testbench reads encodings per message); __getattr__ is left for the
        # names that are not there and raises for them
        for key, value in self._names.items():
            if not key.startswith("_") and not hasattr(type(self), key):
                self.__dict__[key] = value

    def __getattr__(self, name):
        try:
            return self._names[name]
        except KeyError:
            raise AttributeError(f"no localparam {name} in {_FILES}") from None

    def names(self, prefix):
        """All names with a prefix, e.g. names('REQ_') -> {'REQ_GETS': 0, ...}."""
        return {k: v for k, v in self._names.items() if k.startswith(prefix)}


D = _Defs()
