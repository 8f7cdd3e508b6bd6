#!/usr/bin/env python3
"""make pnr, step 4: the per-unit layout table and the METRIC lines.

  pnr_report.py --units units.txt --dir build/pnr/CONFIG/u --config CONFIG [--only "A B"]

For every unit laid out (build/pnr/CONFIG/u/NAME): cells, macros, cell area and utilization,
setup and hold WNS and TNS at WC and BC after routing (syn/pnr_sta.tcl's reports), signal nets
and unrouted nets, the detailed router's DRC count (reports/.../5_route_drc.rpt) and the flow's
time. Then METRIC pnr_wns_wc, pnr_hold_wns_bc, pnr_wns_bc and pnr_hold_wns_wc (worst over the
units laid out: no negative setup or hold slack at either corner), pnr_drc and
pnr_unrouted_nets (sums). A unit too large to lay out, or not selected, is listed and makes the
sign-off incomplete. Exit status 2 when a report of a laid-out unit is missing or unreadable,
1 when a target is missed or the sign-off is incomplete, 0 otherwise.
"""

import argparse
import sys
from pathlib import Path

KEYS = ("cells", "macros", "cell_area_um2", "utilization_pct", "setup_wns", "setup_tns",
        "hold_wns", "hold_tns", "signal_nets", "unrouted_nets")


def read_sta(path):
    """{key: float} of a pnr_sta.tcl report; raises ValueError when it is incomplete."""
    if not path.is_file():
        raise ValueError(f"missing {path}")
    vals, ended = {}, False
    for line in path.read_text().splitlines():
        parts = line.split()
        if parts == ["end"]:
            ended = True
        elif len(parts) == 2 and parts[0] in KEYS:
            vals[parts[0]] = float(parts[1])
    missing = [k for k in KEYS if k not in vals]
    if missing or not ended:
        raise ValueError(f"{path}: incomplete (missing {', '.join(missing) or 'end'})")
    return vals


def drc_count(unit_dir, name):
    path = unit_dir / "reports" / "asap7" / name / "base" / "5_route_drc.rpt"
    if not path.is_file():
        raise ValueError(f"missing {path}")
    return sum(1 for ln in path.read_text().splitlines() if ln.startswith("violation type"))


def metric(name, value, unit, op, target, config):
    ok = value >= target if op == ">=" else value <= target
    return (f"METRIC {name} {value:g} {unit} target {op}{target:g} "
            f"{'met' if ok else 'MISSED'} config {config}"), ok


def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--units", required=True)
    ap.add_argument("--dir", required=True)
    ap.add_argument("--config", required=True)
    ap.add_argument("--only", default="")
    args = ap.parse_args(argv)
    only = set(args.only.split())
    rows, errors, skipped = [], [], []
    for line in Path(args.units).read_text().splitlines():
        name, insts, cells, state = line.split()
        if state.startswith("repeat-of-"):
            print(f"unit {name} ({insts}): the same netlist as {state[len('repeat-of-'):]}")
            continue
        if state == "too-large":
            skipped.append(f"unit {name} ({insts}): {cells} cells, over the layout limit; "
                           f"not laid out")
            continue
        if only and name not in only:
            skipped.append(f"unit {name} ({insts}): {cells} cells, not selected; not laid out")
            continue
        udir = Path(args.dir) / name
        try:
            wc = read_sta(udir / "sta_WC.rpt")
            bc = read_sta(udir / "sta_BC.rpt")
            drc = drc_count(udir, name)
            secs = (udir / "seconds.txt").read_text().strip()
        except (OSError, ValueError) as exc:
            errors.append(f"unit {name}: {exc}")
            continue
        rows.append((name, insts, wc, bc, drc, secs))
    print("| unit | instances | cells | macros | area um2 | util % | WC setup WNS / TNS ps | "
          "WC hold WNS ps | BC setup WNS ps | BC hold WNS / TNS ps | nets | unrouted | DRC | "
          "flow s |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|---|---|")
    for name, insts, wc, bc, drc, secs in rows:
        print(f"| {name} | {insts} | {wc['cells']:.0f} | {wc['macros']:.0f} | "
              f"{wc['cell_area_um2']:.1f} | {wc['utilization_pct']:.1f} | "
              f"{wc['setup_wns']:+.1f} / {wc['setup_tns']:.1f} | {wc['hold_wns']:+.1f} | "
              f"{bc['setup_wns']:+.1f} | {bc['hold_wns']:+.1f} / {bc['hold_tns']:.1f} | "
              f"{wc['signal_nets']:.0f} | {wc['unrouted_nets']:.0f} | {drc} | {secs} |")
    for line in skipped + errors:
        print(line)
    if errors:
        print("pnr: FAILED: a report of a laid-out unit is missing or unreadable")
        return 2
    if not rows:
        print("pnr: FAILED: no unit was laid out")
        return 2
    ok_all = True
    for m in (metric("pnr_wns_wc", min(r[2]["setup_wns"] for r in rows), "ps", ">=", 0,
                     args.config),
              metric("pnr_hold_wns_bc", min(r[3]["hold_wns"] for r in rows), "ps", ">=", 0,
                     args.config),
              metric("pnr_wns_bc", min(r[3]["setup_wns"] for r in rows), "ps", ">=", 0,
                     args.config),
              metric("pnr_hold_wns_wc", min(r[2]["hold_wns"] for r in rows), "ps", ">=", 0,
                     args.config),
              metric("pnr_drc", sum(r[4] for r in rows), "violations", "<=", 0, args.config),
              metric("pnr_unrouted_nets", sum(r[2]["unrouted_nets"] for r in rows), "nets",
                     "<=", 0, args.config)):
        print(m[0])
        ok_all = ok_all and m[1]
    if skipped:
        print(f"pnr: incomplete: {len(skipped)} unit(s) not laid out (listed above)")
        return 1
    return 0 if ok_all else 1


if __name__ == "__main__":
    sys.exit(main())
