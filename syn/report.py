#!/usr/bin/env python3
"""Summary of make synth: METRIC lines, cell count, area and worst paths.

Reads the Yosys statistics of the stock flow (synth_stat.txt) and the two timing reports that
syn/sta.tcl writes (WC and BC). Exit status: 0 when every target is met, 1 when one is missed,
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
    parser.add_argument("--stat", required=True, help="Yosys synth_stat.txt")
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

    if missed:
        print(f"synth report: {missed} target(s) missed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
