#!/usr/bin/env python3
"""Summary of make synth: METRIC lines, cell count, area, worst paths and cells per unit.

Reads the Yosys statistics of the stock flow's flat run (synth_stat.txt) and of its
hierarchical count (the units kept as modules by syn/keep_units.tcl), and the two timing
reports that syn/sta.tcl writes (WC and BC). Exit status: 0 when every target is met, 1 when one is missed,
2 when a report, a section or a value is missing or a line cannot be parsed.
"""

import argparse
import re
import sys

NUM = r"(-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)"
# One pattern per line kind of the sta.tcl report; a line matching none is an error.
LINE_RES = {
    "corner": re.compile(r"corner (WC|BC)$"),
    "design": re.compile(r"design (\S+)$"),
    "clocks": re.compile(r"clocks ((?:\S+ ?)+)$"),
    "async_pins_excluded": re.compile(r"async_pins_excluded (\d+)$"),
    "check_setup_lines": re.compile(r"check_setup_lines (\d+)$"),
    "setup_wns": re.compile(r"setup_wns " + NUM + "$"),
    "setup_tns": re.compile(r"setup_tns " + NUM + "$"),
    "hold_wns": re.compile(r"hold_wns " + NUM + "$"),
    "hold_tns": re.compile(r"hold_tns " + NUM + "$"),
    "clock_setup_wns": re.compile(r"clock_setup_wns (\S+) (none|" + NUM + ")$"),
    "path": re.compile(r"path (setup|hold) (\d+) " + NUM + r" (-?\d+) (\S+) (\S+)$"),
    "unit_setup": re.compile(r"unit_setup (\S+) (\d+) (?:none|(\d+) " + NUM
                             + r" (-?\d+) (\S+) (\S+))$"),
    "cdc": re.compile(r"cdc (\S+) (\S+) (\d+) (?:none|" + NUM + r" (-?\d+) (\S+) (\S+))$"),
    "end": re.compile(r"end$"),
}
REQUIRED = ["corner", "design", "clocks", "async_pins_excluded", "check_setup_lines",
            "setup_wns", "setup_tns", "hold_wns", "hold_tns", "clock_setup_wns", "path",
            "unit_setup", "end"]


class ReportError(Exception):
    """A report, section or value that is missing or cannot be read."""


def read_sta(path):
    """Parse one sta.tcl report into {kind: [match groups, ...]}."""
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as err:
        raise ReportError(f"missing timing report {path}: {err}") from err
    found = {}
    for number, line in enumerate(lines, 1):
        kind = line.split(" ", 1)[0]
        pattern = LINE_RES.get(kind)
        match = pattern.match(line) if pattern else None
        if match is None:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        found.setdefault(kind, []).append(match.groups())
    for kind in REQUIRED:
        if kind not in found:
            raise ReportError(f"{path}: no '{kind}' section")
    if lines[-1] != "end":
        raise ReportError(f"{path}: report does not end with 'end' (incomplete run)")
    return found


def read_stat(path, top):
    """Cell count, macro count and area of the top module from the Yosys statistics."""
    try:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
    except OSError as err:
        raise ReportError(f"missing synthesis statistics {path}: {err}") from err
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", text, re.M)
    area = re.search(r"Chip area for (?:top )?module '\\?" + re.escape(top) + r"': " + NUM, text)
    if cells is None or area is None:
        raise ReportError(f"{path}: no cell count or chip area for {top}")
    macros = {}
    for match in re.finditer(r"^\s*(\d+)\s+\S+\s+(fake\w+)$", text, re.M):
        macros[match.group(2)] = macros.get(match.group(2), 0) + int(match.group(1))
    return int(cells.group(1)), float(area.group(1)), macros


def read_hier_stat(path, top):
    """Cells, macros and area of every module of the hierarchical statistics.

    Returns {module: (cells, macros, area)}, local counts (kept submodules excluded), and the
    design-hierarchy totals (cells, area). Every module section must have a cell count and a
    chip area, and the statistics must end with the totals.
    """
    try:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
    except OSError as err:
        raise ReportError(f"missing hierarchical statistics {path}: {err}") from err
    heads = list(re.finditer(r"^=== (\S+|design hierarchy) ===$", text, re.M))
    modules = {}
    for at, head in enumerate(heads):
        name = head.group(1).lstrip("\\")
        body = text[head.end():heads[at + 1].start() if at + 1 < len(heads) else len(text)]
        if name == "design hierarchy":
            continue
        cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", body, re.M)
        area = re.search(r"Chip area for module '\\?" + re.escape(name) + r"': " + NUM, body)
        if cells is None or area is None:
            raise ReportError(f"{path}: no cell count or chip area for module {name}")
        macros = sum(int(m.group(1)) for m in
                     re.finditer(r"^\s*(\d+)\s+\S+\s+fake\w+$", body, re.M))
        modules[name] = (int(cells.group(1)), macros, float(area.group(1)))
    if top not in modules:
        raise ReportError(f"{path}: no section for the top {top}")
    total = text[heads[-1].end():] if heads and heads[-1].group(1) == "design hierarchy" else ""
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", total, re.M)
    area = re.search(r"Chip area for top module '\\?" + re.escape(top) + r"': " + NUM, total)
    if cells is None or area is None:
        raise ReportError(f"{path}: no design-hierarchy totals for {top}")
    return modules, (int(cells.group(1)), float(area.group(1)))


def unit_rows(modules, top):
    """Per-unit rows (path, definition, cells, macros, area), sub-units after their unit and
    counted inside it, and the top's own cells as "(top)". Module names are yosys-slang's
    "definition$top.path"."""
    prefix = f"${top}."
    units = {}
    for name, counts in modules.items():
        if name == top:
            continue
        if prefix not in name:
            raise ReportError(f"module {name} is not a unit of {top} (name without {prefix})")
        definition, path = name.split(prefix, 1)
        units[path] = (definition, counts)
    rows = [("(top)", top, *modules[top])]
    for path in sorted(p for p in units if "." not in p.replace("].", "]")):
        definition, (cells, macros, area) = units[path]
        subs = sorted(p for p in units if p.startswith(path + "."))
        for sub in subs:
            cells += units[sub][1][0]
            macros += units[sub][1][1]
            area += units[sub][1][2]
        rows.append((path, definition, cells, macros, area))
        for sub in subs:
            rows.append(("  " + sub, units[sub][0], *units[sub][1]))
    return rows


def single(report, kind):
    """The value of a section that occurs exactly once."""
    values = report[kind]
    if len(values) != 1:
        raise ReportError(f"section '{kind}' occurs {len(values)} times")
    return values[0][0]


def unit_of(name):
    """Top-level instance of a flattened name; ports have none."""
    return name.split(".", 1)[0] if "." in name else "(port/top)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stat", required=True, help="Yosys synth_stat.txt (flat run)")
    parser.add_argument("--hier-stat", required=True,
                        help="Yosys synth_stat.txt of the hierarchical count")
    parser.add_argument("--wc", required=True, help="sta.tcl report at WC")
    parser.add_argument("--bc", required=True, help="sta.tcl report at BC")
    parser.add_argument("--need-apb", action="store_true",
                        help="the top must have the APB clock (ehn_top)")
    args = parser.parse_args()

    try:
        wc = read_sta(args.wc)
        bc = read_sta(args.bc)
        top = single(wc, "design")
        cells, area, macros = read_stat(args.stat, top)
        modules, (hier_cells, hier_area) = read_hier_stat(args.hier_stat, top)
        rows = unit_rows(modules, top)
        hier_macros = sum(r[3] for r in rows if not r[0].startswith(" "))
        sum_cells = sum(r[2] for r in rows if not r[0].startswith(" "))
        sum_area = sum(r[4] for r in rows if not r[0].startswith(" "))
        if sum_cells != hier_cells or abs(sum_area - hier_area) > 1e-3 * hier_area:
            raise ReportError(f"{args.hier_stat}: units add up to {sum_cells} cells, "
                              f"{sum_area:.1f} um^2; the totals are {hier_cells}, "
                              f"{hier_area:.1f}")
        apb = {name: value for name, value, _ in wc["clock_setup_wns"]}
        if args.need_apb and "apb_pclk" not in apb:
            raise ReportError(f"{args.wc}: no apb_pclk clock in {top}")
        if args.need_apb and "cdc" not in wc:
            raise ReportError(f"{args.wc}: no clock-crossing section")
        metrics = [
            ("synth_wns_wc", single(wc, "setup_wns")),
            ("synth_tns_wc", single(wc, "setup_tns")),
            ("synth_wns_bc", single(bc, "setup_wns")),
            ("synth_tns_bc", single(bc, "setup_tns")),
            ("synth_hold_wns_bc", single(bc, "hold_wns")),
        ]
        if "apb_pclk" in apb:
            if apb["apb_pclk"] == "none":
                raise ReportError(f"{args.wc}: no timed path captured by apb_pclk")
            metrics.append(("apb_wns_wc", apb["apb_pclk"]))
    except ReportError as err:
        print(f"synth report: FAILED: {err}")
        return 2

    missed = 0
    for name, value in metrics:
        met = float(value) >= 0
        missed += 0 if met else 1
        print(f"METRIC {name} {float(value):.1f} ps target >=0 {'met' if met else 'MISSED'}")
    if "apb_pclk" not in apb:
        print(f"apb_wns_wc: not measured, {top} has no APB clock")

    macro_count = sum(macros.values())
    print(f"cells {cells} (of which {macro_count} macros: "
          + (", ".join(f"{n} x{c}" for n, c in sorted(macros.items())) or "none") + ")")
    print(f"area {area:.1f} um^2 (Yosys, standard cells and macros, before placement)")
    print(f"hold_wns_wc {float(single(wc, 'hold_wns')):.1f} ps, "
          f"hold_tns_bc {float(single(bc, 'hold_tns')):.1f} ps, "
          f"async set/clear pins not timed: {single(wc, 'async_pins_excluded')}")

    for label, report, kind in (("setup at WC", wc, "setup"), ("hold at BC", bc, "hold")):
        print(f"worst {label}, one path per endpoint: rank slack_ps levels start -> end")
        for _, rank, slack, levels, start, end in [p for p in report["path"] if p[0] == kind]:
            print(f"  {rank:>2} {float(slack):9.1f} {int(levels):3d}  {start} -> {end}"
                  f"  [{unit_of(start)} -> {unit_of(end)}]")

    print("setup at WC by unit (registers by top-level instance): "
          "unit regs failing_endpoints wns_ps levels start -> end")
    for unit, count, fails, slack, levels, start, end in wc["unit_setup"]:
        if fails is None:
            print(f"  {unit} {count} no timed path")
        else:
            print(f"  {unit} {count} {fails} {float(slack):.1f} {levels}  {start} -> {end}")

    for src, dst, count, margin, levels, start, end in wc.get("cdc", []):
        if margin is None:
            print(f"cdc payload {src} -> {dst}: no crossing path")
            continue
        met = float(margin) >= 0
        missed += 0 if met else 1
        print(f"cdc payload {src} -> {dst}: {count} endpoints, worst margin to one {dst} "
              f"period {float(margin):.1f} ps ({levels} levels) {start} -> {end} "
              f"{'met' if met else 'UNMET'}")

    for label, report in (("WC", wc), ("BC", bc)):
        lines = int(single(report, "check_setup_lines"))
        if lines:
            missed += 1
            print(f"check_setup at {label}: {lines} lines (unclocked or unconstrained paths, "
                  f"loops; see the .check file next to the report): timing incomplete")
        else:
            print(f"check_setup at {label}: clean (every endpoint clocked and constrained)")

    print("cells and area by unit (hierarchical count; a sub-unit is counted in its unit): "
          "unit definition cells macros area_um2 share")
    for path, definition, ucells, umacros, uarea in rows:
        print(f"  {path:<16} {definition:<16} {ucells:>8} {umacros:>3} {uarea:>11.1f} "
              f"{100.0 * ucells / hier_cells:5.1f}%")
    print(f"  total hierarchical {hier_cells} cells ({hier_macros} macros), {hier_area:.1f} um^2;"
          f" flat run {cells} cells ({sum(macros.values())} macros), {area:.1f} um^2")

    if missed:
        print(f"synth report: {missed} target(s) missed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
