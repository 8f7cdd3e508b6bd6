#!/usr/bin/env python3
"""Coverage report of the top-level tests (make coverage).

  build/venv/bin/python dv/coverage/cov_report.py --config NAME [--config NAME]...

Reads the per-test files that a coverage build writes (dv/run.py --coverage:
build/sim/<config>/<test>/coverage.dat, one per top-level test), merges them with
verilator_coverage (build/coverage/merged.dat, an annotated copy of the sources in
build/coverage/annotate/), and prints, for the RTL under rtl/: Verilator's line points
(statement blocks) and branch points (each arm of an if, case item or ?:) per unit and in
total, less the exclusions of lint/coverage_exclusions.txt (each with its reason), and the
functional cover points of dv/coverage/cover_points.csv (cover properties in the bound
checkers), each hit or not. A point counts as covered when any instance of it in any
configuration and test was hit. METRIC lines: coverage_line, coverage_branch (target >= 90 %),
cover_points_hit (target: all), each ending with its configuration (the configurations
merged, joined by "+"). A missed target fails unless README.md's known issues list it as
"- metric `<name>` in `<config>` at <value>: <reason>" and the figure is no worse than that
value; a listed figure that meets its target fails too (dv/known_issues.py).

Fails (non-zero exit) on: a configuration whose simulator was not built with coverage
(build/sim/<config>/build_flags.txt), a test without its coverage.dat or with one older than
the build (the figures are then printed over the tests that have data, and the target
fails), an unparsed line in a data file, an exclusion without a reason or matching no
point, a cover point of the table missing from the data, or a missed target.
"""

import argparse
import csv
import fnmatch
import math
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SIM_DIR = ROOT / "build" / "sim"
OUT = ROOT / "build" / "coverage"
EXCLUDE = ROOT / "lint" / "coverage_exclusions.txt"
COVERS = ROOT / "dv" / "coverage" / "cover_points.csv"
TOP_TESTS = ROOT / "dv" / "tests" / "top"
TARGET = 90
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
sys.path.insert(0, str(ROOT))
from dv import known_issues  # noqa: E402


def judge(name, value, unit, op, target, config, known):
    """Print the METRIC line of a figure and its verdict (dv/known_issues.py: a missed target
    passes only while README.md lists it at no better a value than this); exit status."""
    line, _ok = known_issues.metric_line(name, value, unit, op, target, config)
    print(line)
    status, verdict = known_issues.judge_metric(known_issues.parse_metric(line), known)
    print(verdict)
    return status


def fail(msg):
    print(f"FAIL: {msg}")
    return 1


def data_files(config):
    """(coverage.dat files present, tests without one) of `config`'s current build; raises
    when the build is not a coverage build."""
    build_dir = SIM_DIR / config
    flags = build_dir / "build_flags.txt"
    if not flags.is_file() or "--coverage-line" not in flags.read_text():
        raise RuntimeError(f"{config}: no coverage build in build/sim/{config} (run "
                           f"dv/run.py --config {config} --coverage, as make test does)")
    built = flags.stat().st_mtime
    files, missing = [], []
    for test in sorted(p.stem[len("test_"):] for p in TOP_TESTS.glob("test_*.py")):
        dat = build_dir / test / "coverage.dat"
        if not dat.is_file() or dat.stat().st_mtime < built:
            missing.append(test)
        else:
            files.append(dat)
    return files, missing


def root_relative(fname):
    """A point's file as a path relative to the repository (Verilator writes the path it
    was given, absolute in the simulation builds)."""
    path = Path(fname)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT.resolve()))
        except ValueError:
            return fname
    return fname


def read_points(path):
    """{(file, line, column, type, comment): count} of one .dat, instances summed."""
    points = {}
    for n, ln in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        if not ln or ln.startswith("#"):
            continue
        m = POINT_RE.match(ln)
        if not m:
            raise ValueError(f"{path}:{n}: unparsed line {ln[:80]!r}")
        fields = dict(kv.split("\x02", 1) for kv in m.group(1).split("\x01") if kv)
        try:
            key = (root_relative(fields["f"]), int(fields["l"]), fields.get("n", ""),
                   fields["t"], fields.get("o", ""))
        except (KeyError, ValueError):
            raise ValueError(f"{path}:{n}: point without file, line or type") from None
        points[key] = points.get(key, 0) + int(m.group(2))
    return points


def read_exclusions():
    """[(file glob, first line, last line, reason)]; raises on an entry without a reason."""
    out = []
    if not EXCLUDE.is_file():
        raise RuntimeError(f"{EXCLUDE.relative_to(ROOT)} is missing")
    for n, ln in enumerate(EXCLUDE.read_text().splitlines(), 1):
        text = ln.strip()
        if not text or text.startswith("#"):
            continue
        m = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(.*)$", text)
        if not m or not m.group(4).strip():
            raise RuntimeError(f"{EXCLUDE.name}:{n}: not 'FILE:LINE[-LINE] reason': {text!r}")
        first = int(m.group(2))
        out.append((m.group(1), first, int(m.group(3) or first), m.group(4).strip()))
    return out


def unit_of(fname):
    parts = Path(fname).parts
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", action="append", required=True)
    ap.add_argument("--check-data", action="store_true",
                    help="only check that every test's data of this build is there")
    args = ap.parse_args(argv)
    files, missing = [], []
    try:
        for c in args.config:
            have, lack = data_files(c)
            files += have
            missing += [f"{c}::{t}" for t in lack]
        excl = read_exclusions()
    except RuntimeError as exc:
        return fail(exc)
    if args.check_data:
        if missing:
            return fail(f"{len(missing)} tests have no coverage data from the current build")
        print(f"coverage data complete: {len(files)} files")
        return 0
    if not files:
        return fail("no coverage data at all")
    OUT.mkdir(parents=True, exist_ok=True)
    merged = OUT / "merged.dat"
    cmd = ["verilator_coverage", "--write", str(merged)] + [str(f) for f in files]
    if subprocess.run(cmd, cwd=ROOT).returncode != 0 or not merged.is_file():
        return fail("verilator_coverage could not merge the data files")
    subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotate"), str(merged)],
                   cwd=ROOT, stdout=subprocess.DEVNULL)
    try:
        points = read_points(merged)
    except ValueError as exc:
        return fail(exc)
    print(f"== coverage of {len(files)} test runs ({', '.join(args.config)}), merged in "
          f"{merged.relative_to(ROOT)}")
    if missing:
        print(f"FAIL: {len(missing)} tests have no coverage data from the current build; the "
              f"figures below are of the {len(files)} that have: {', '.join(missing)}")

    # Line and branch points of the RTL, less the exclusions.
    used = [0] * len(excl)
    per_unit = {}
    for (fname, line, _col, kind, _cmt), count in points.items():
        unit = unit_of(fname)
        if unit is None or kind not in ("line", "branch"):
            continue
        hit = [i for i, (glob, a, b, _r) in enumerate(excl)
               if fnmatch.fnmatch(fname, glob) and a <= line <= b]
        if hit:
            for i in hit:
                used[i] += 1
            continue
        tot = per_unit.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
        tot[kind][0] += count > 0
        tot[kind][1] += 1
    status = 1 if missing else 0
    try:
        known = known_issues.read()
    except known_issues.KnownIssueError as exc:
        return fail(exc)
    label = "+".join(args.config)
    for i, n in enumerate(used):
        if n == 0:
            glob, a, b, _r = excl[i]
            print(f"FAIL: exclusion {glob}:{a}-{b} matches no point (stale entry)")
            status = 1
    print(f"{'unit':<14}{'lines':>16}{'branches':>18}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(per_unit):
        t = per_unit[unit]
        cells = []
        for kind in ("line", "branch"):
            h, n = t[kind]
            total[kind][0] += h
            total[kind][1] += n
            cells.append(f"{h:>6}/{n:<6}{(100.0 * h / n if n else 0.0):5.1f}%")
        print(f"{unit:<14}{cells[0]:>16}  {cells[1]:>16}")
    print(f"excluded points: {sum(used)} ({len(excl)} entries of {EXCLUDE.relative_to(ROOT)})")
    for kind in ("line", "branch"):
        h, n = total[kind]
        if n == 0:
            status |= fail(f"no {kind} points of rtl/ in the data")
            continue
        print(f"coverage_{kind}: {h} of {n} points hit")
        # one decimal, rounded down: a figure just under the target never prints as met
        pct = math.floor(1000.0 * h / n) / 10
        status |= judge(f"coverage_{kind}", pct, "%", ">=", TARGET, label, known)

    # Functional cover points: every row of the table hit somewhere.
    user = {}
    for (fname, _line, _col, kind, cmt), count in points.items():
        if kind == "user":
            user[cmt] = user.get(cmt, 0) + count
    with open(COVERS, newline="") as fh:
        rows = list(csv.DictReader(fh))
    hit = 0
    for row in rows:
        name = row["point"]
        if name not in user:
            print(f"MISSING  {name:<26} ({row['module']}): not in the data")
            status = 1
        elif user[name] == 0:
            print(f"NOT HIT  {name:<26} {row['event']}")
        else:
            hit += 1
            print(f"hit      {name:<26} {user[name]:>10} cycles  {row['event']}")
    status |= judge("cover_points_hit", hit, "points", "==", len(rows), label, known)
    return status


if __name__ == "__main__":
    sys.exit(main())
