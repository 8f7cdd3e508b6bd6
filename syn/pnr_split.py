#!/usr/bin/env python3
"""make pnr, step 2: split the hierarchical netlist of a configuration into one netlist per unit.

  pnr_split.py --netlist 1_2_yosys.v --top ehn_top --out DIR --max-cells N

The hierarchical synthesis (syn/keep_units.tcl) keeps every unit instance of the top as a module
of its own, named by yosys-slang "definition$top.path". Each unit module (and any kept module it
instantiates) is written to DIR/<name>.v under a plain name (the definition and the instance path
with every other character made '_'), so that the stock flow can take it as its synthesized
netlist. Units whose module bodies are the same (a repeated unit with the same parameters) are
written once. DIR/units.txt lists one unit a line: name, instance paths (comma-separated), cells,
and "layout", "too-large" (more than --max-cells standard cells and macros) or
"repeat-of-NAME". Exit status 2 when the netlist cannot be read or holds no unit.
"""

import argparse
import re
import sys
from pathlib import Path

MODULE_RE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)
# A cell or module instance as Yosys writes it: "  TYPE NAME (" alone on its line.
INST_RE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\($",
                     re.M)


def modules_of(text):
    """{name: body text from 'module' to 'endmodule' inclusive} of a Yosys netlist."""
    mods = {}
    starts = [(m.start(), m.group(1)) for m in MODULE_RE.finditer(text)]
    for start, name in starts:
        end = text.find("endmodule", start)
        if end < 0:
            raise ValueError(f"module {name} has no endmodule")
        mods[name.lstrip("\\")] = text[start:end + len("endmodule")] + "\n"
    return mods


def plain_name(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name).strip("_")


def rename(body, name):
    """The module's text with its name (escaped or not) and every instance of a kept module
    written as plain identifiers."""
    return body.replace("\\" + name + " ", plain_name(name) + " ").replace(name, plain_name(name))


def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--netlist", required=True)
    ap.add_argument("--top", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--max-cells", type=int, required=True)
    args = ap.parse_args(argv)
    try:
        mods = modules_of(Path(args.netlist).read_text())
    except (OSError, ValueError) as exc:
        print(f"pnr_split: FAILED: {exc}", file=sys.stderr)
        return 2
    if args.top not in mods:
        print(f"pnr_split: FAILED: no module {args.top} in {args.netlist}", file=sys.stderr)
        return 2
    # The units: modules that the top instantiates and that the netlist defines.
    units = {}
    for cell_type, inst in INST_RE.findall(mods[args.top]):
        cell_type = cell_type.lstrip("\\")
        if cell_type in mods:
            units.setdefault(cell_type, []).append(inst.lstrip("\\"))
    if not units:
        print(f"pnr_split: FAILED: {args.top} instantiates no kept unit", file=sys.stderr)
        return 2
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    seen = {}
    rows = []
    for mod in sorted(units):
        # the kept modules below this one (the netlist has at most a few levels)
        todo, parts = [mod], []
        while todo:
            m = todo.pop()
            parts.append(m)
            todo += [t.lstrip("\\") for t, _ in INST_RE.findall(mods[m])
                     if t.lstrip("\\") in mods and t.lstrip("\\") not in parts]
        name = plain_name(mod)
        bodies = []
        for b in parts:
            text = mods[b]
            for m in parts:
                text = rename(text, m)
            bodies.append(text)
        # The same body under another name: a repeated unit, laid out once.
        key = "".join(b.replace(plain_name(mod), "UNIT") for b in bodies)
        cells = sum(len(INST_RE.findall(mods[m])) for m in parts) - (len(parts) - 1)
        if key in seen:
            rows.append(f"{name} {','.join(units[mod])} {cells} repeat-of-{seen[key]}")
            continue
        seen[key] = name
        (out / f"{name}.v").write_text("".join(bodies))
        state = "layout" if cells <= args.max_cells else "too-large"
        rows.append(f"{name} {','.join(units[mod])} {cells} {state}")
    (out / "units.txt").write_text("\n".join(rows) + "\n")
    print("\n".join(rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
