#!/usr/bin/env python3
"""Deliberate test bugs (mutants): apply every row of dv/mutants/deliberate_test_bugs.csv to a
copy of the tree and run each against its test.

  build/venv/bin/python dv/mutants/run_mutants.py [--config edge-pair] [--jobs N] [--id N]...
                                                  [--check]

The table's rows are one-line RTL faults (file, the drawn line's text, old text, new text,
test). --check only locates every row: the drawn line's text must be in the file (the line
nearest the drawn line number when it occurs more than once) and hold the old text exactly
once as a whole expression; a missing line or old text fails loudly (the row must be redrawn,
doc/test_plan.rst "Deliberate test bugs").

A run copies the tree (no .git, no build) to build/mutants/<config>/tree, and there, and only
there, replaces each row's old text with (ehn_mut_<id> ? (new) : (old)), where ehn_mut_<id>
is a register of that module set at time 0 from the plusarg +ehn_mut_<id>. The copy's
simulator is built once by the copy's dv/run.py (the product's build options). Each test of
the table first runs without any plusarg and must pass (the unmutated copy); then each row
runs its test with its plusarg, with the test's fixed seed. The runs of one test follow each
other (they share its run folder); --jobs tests run at a time. Every finished run is written
to build/mutants/<config>/results.jsonl; with --reuse, a copy made from the same table and
the same rtl/ (build/mutants/<config>/applied.csv) is kept with its build and its finished
runs, and only the others run. A failing run (scoreboard,
assertion, the testbench's cycle watchdog) kills the mutant; a build error fails the whole
target and kills nothing. There is no wall-clock limit. The target fails when a row's test
fails unmutated, when a mutant survives without a waiver in the table (column result starting
"waived:"), or when more than two rows are waived; surviving rows without a waiver are
tolerated only while README.md lists "- metric `mutants_killed`: <reason>" under
"## Known issues".
"""

import argparse
import csv
import hashlib
import importlib.util
import json
import re
import shutil
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))
from dv.coverage.cov_report import known_metrics, missed  # noqa: E402
TABLE = ROOT / "dv" / "mutants" / "deliberate_test_bugs.csv"
MAX_WAIVED = 2
IDENT = re.compile(r"[A-Za-z0-9_$]")


def read_table(path=TABLE):
    with open(path, newline="") as fh:
        rows = list(csv.DictReader(fh))
    if not rows:
        raise SystemExit(f"FAIL: {path} holds no rows")
    return rows


def _old_spans(text, old):
    """Start offsets of `old` in `text` not inside a longer identifier."""
    spans = []
    start = text.find(old)
    while start >= 0:
        end = start + len(old)
        before = text[start - 1] if start > 0 else " "
        after = text[end] if end < len(text) else " "
        cut_l = IDENT.match(old[0]) and IDENT.match(before)
        cut_r = IDENT.match(old[-1]) and IDENT.match(after)
        if not cut_l and not cut_r:
            spans.append(start)
        start = text.find(old, start + 1)
    return spans


def locate(row, root=ROOT):
    """(0-based line index, offset of the old text) of a row; raises ValueError loudly."""
    path = root / row["file"]
    if not path.is_file():
        raise ValueError(f"row {row['id']}: {row['file']} is missing")
    lines = path.read_text().splitlines()
    hits = [i for i, ln in enumerate(lines) if ln.strip() == row["text"]]
    if not hits:
        raise ValueError(f"row {row['id']}: the drawn line is no longer in {row['file']} "
                         f"(text {row['text']!r}): redraw the row")
    drawn = int(row["line"]) - 1
    idx = min(hits, key=lambda i: abs(i - drawn))
    spans = _old_spans(lines[idx], row["old"])
    if len(spans) != 1:
        raise ValueError(f"row {row['id']}: old text {row['old']!r} occurs {len(spans)} times "
                         f"as an expression in {row['file']}:{idx + 1}")
    return idx, spans[0]


def apply_rows(rows, tree):
    """Write every row into the copy `tree`, each behind its run-time select."""
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for fname, frows in by_file.items():
        path = tree / fname
        lines = path.read_text().splitlines()
        edits = sorted((locate(r, tree) + (r,) for r in frows), key=lambda e: (e[0], -e[1]))
        for idx, off, row in edits:   # right to left within a line
            ln = lines[idx]
            old, new = row["old"], row["new"]
            sel = f"ehn_mut_{row['id']}"
            lines[idx] = ln[:off] + f"({sel} ? ({new}) : ({old}))" + ln[off + len(old):]
        port_end = next((i for i, ln in enumerate(lines)
                         if re.match(r"^\s*\);", ln) and
                         any(x.startswith("module") for x in lines[:i])), None)
        if port_end is None:
            raise ValueError(f"{fname}: no end of the port list found")
        decl = ["  // deliberate test bugs of the mutant copy, each off without its plusarg"]
        for row in frows:
            sel = f"ehn_mut_{row['id']}"
            decl += [f"  reg {sel};", f"  initial {sel} = $test$plusargs(\"{sel}\");"]
        lines[port_end + 1:port_end + 1] = decl
        path.write_text("\n".join(lines) + "\n")


def stamp_text():
    """What a copy is made from: each row's fault (id, file, line, old and new text) and a
    hash of every file under rtl/ (a row's test or result may change without a new copy)."""
    h = hashlib.sha256()
    for f in sorted((ROOT / "rtl").rglob("*")):
        if f.is_file() and "__pycache__" not in f.parts:
            h.update(str(f.relative_to(ROOT)).encode() + b"\0" + f.read_bytes())
    faults = "".join(f"{r['id']}|{r['file']}|{r['text']}|{r['old']}|{r['new']}\n"
                     for r in read_table())
    return faults + f"# rtl sha256 {h.hexdigest()}\n"


def load_runner_module(tree):
    spec = importlib.util.spec_from_file_location("mutant_run", tree / "dv" / "run.py")
    mod = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(mod)
    return mod


class PlusargRunner:
    """A built cocotb runner whose test() adds fixed plusargs (run.run_case copies it)."""

    def __init__(self, runner, extra):
        self._runner = runner
        self._extra = list(extra)

    def test(self, **kw):
        import copy
        kw["plusargs"] = list(kw.get("plusargs", [])) + self._extra
        return copy.copy(self._runner).test(**kw)


def first_line(text):
    for ln in (text or "").splitlines():
        if ln.strip():
            return ln.strip()[:200]
    return ""


def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", default="edge-pair")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--id", action="append", help="run only these rows (repeatable)")
    ap.add_argument("--check", action="store_true", help="only locate every row")
    ap.add_argument("--reuse", action="store_true",
                    help="keep the copy, its build and the results it has when the copy was "
                         "made from this table")
    args = ap.parse_args(argv)
    rows = read_table()
    bad = []
    for row in rows:
        try:
            locate(row)
        except ValueError as exc:
            bad.append(str(exc))
    kinds = [r["kind"] for r in rows]
    print(f"== table: {len(rows)} rows, {kinds.count('control')} control, "
          f"{kinds.count('datapath')} datapath")
    if bad:
        for b in bad:
            print(f"FAIL: {b}")
        return 1
    if args.check:
        print("every row's line and old text found")
        return 0
    if args.id:
        rows = [r for r in rows if r["id"] in args.id]
    t0 = time.monotonic()
    work = ROOT / "build" / "mutants" / args.config
    tree = work / "tree"
    stamp = work / "applied.csv"
    journal = work / "results.jsonl"
    work.mkdir(parents=True, exist_ok=True)
    reuse = args.reuse and stamp.is_file() and stamp.read_text() == stamp_text()
    if args.reuse and not reuse:
        print("NOTICE: no copy made from this table: copying and building again")
    if not reuse:
        for f in (stamp, journal):
            if f.exists():
                f.unlink()
        if tree.exists():
            shutil.rmtree(tree)
        shutil.copytree(ROOT, tree, symlinks=True,
                        ignore=lambda d, names: [n for n in names if n == ".git" or
                                                 (Path(d) == ROOT and n == "build")])
        (tree / "build").mkdir(exist_ok=True)
        (tree / "build" / "venv").symlink_to((ROOT / "build" / "venv").resolve())
        apply_rows(read_table(), tree)   # every row in the copy; --id selects only the runs
        stamp.write_text(stamp_text())
    run = load_runner_module(tree)
    sys.path.insert(0, str(tree))
    print(f"== building the mutant copy ({args.config}) in {tree}", flush=True)
    try:
        runner = run.build(args.config)
    except Exception as exc:
        print(f"FAIL: build of the mutant copy: {exc}")
        return 1
    t_build = time.monotonic() - t0
    print(f"== built in {t_build:.0f} s", flush=True)
    seeds = run.top_tests()
    tests = sorted({r["test"] for r in rows})
    missing = [t for t in tests if t not in seeds]
    if missing:
        print(f"FAIL: tests named in the table do not exist: {', '.join(missing)}")
        return 1

    # Results so far of this copy (a run stopped part-way keeps what it finished): key
    # "base:<test>" for an unmutated run, "mut:<id>:<test>" for a row.
    done = {}
    if journal.is_file():
        for ln in journal.read_text().splitlines():
            rec = json.loads(ln)
            key = rec["key"]
            if key.startswith("mut:") and key.count(":") == 1:   # written before keys named
                key = f"{key}:{rec['test']}"                     # the test
            done[key] = rec
    lock = threading.Lock()

    def one(key, test, extra):
        if key in done:
            return done[key]
        case = f"{args.config}::{test}"
        res = run.run_case(PlusargRunner(runner, extra), case, seeds[test])
        rec = {"key": key, "test": test, "result": res["result"],
               "why": first_line(res["why"]), "secs": round(res["secs"])}
        with lock:
            with open(journal, "a") as fh:
                fh.write(json.dumps(rec) + "\n")
        print(f"{'PASS' if rec['result'] == 'pass' else 'FAIL'}  {key} [{test}] "
              f"({rec['secs']} s) {rec['why']}", flush=True)
        return rec

    def per_test(test):
        """Runs of one test, one after the other (they share its run folder): unmutated
        first, then each row that names it, if the unmutated run passed."""
        out = {}
        base = one(f"base:{test}", test, [])
        out[f"base:{test}"] = base
        if base["result"] == "pass":
            for r in rows:
                if r["test"] == test:
                    out[f"mut:{r['id']}"] = one(f"mut:{r['id']}:{test}", test,
                                                [f"+ehn_mut_{r['id']}"])
        return out

    status = 0
    res_all = {}
    order = sorted(tests, key=lambda t: -sum(r["test"] == t for r in rows))
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for fut in [pool.submit(per_test, t) for t in order]:
            res_all.update(fut.result())
    for t in tests:
        if res_all[f"base:{t}"]["result"] != "pass":
            print(f"FAIL  unmutated copy {t}: {res_all[f'base:{t}']['why']}")
            status = 1
    out = {k[4:]: v for k, v in res_all.items() if k.startswith("mut:")}
    killed = survived = waived = unwaived = 0
    print("\n== deliberate test bugs")
    for row in rows:
        res = out.get(row["id"])
        if res is None:
            verdict = "NOT RUN (its test fails unmutated)"
        elif res["result"] == "fail":
            killed += 1
            verdict = f"KILLED ({res['secs']} s): {res['why']}"
        elif row["result"].startswith("waived:"):
            waived += 1
            survived += 1
            verdict = f"SURVIVED, {row['result']}"
        else:
            survived += 1
            verdict = "SURVIVED"
            unwaived += 1
        print(f"{row['id']:>3} {row['kind']:<8} {row['file']}:{locate(row)[0] + 1} "
              f"[{row['test']}] {verdict}", flush=True)
    if waived > MAX_WAIVED:
        status = 1
    if unwaived:
        status |= missed("mutants_killed", known_metrics())
    ran = len(out)
    print(f"METRIC mutants_killed {killed} of {ran} run target >={len(read_table()) - MAX_WAIVED}"
          f" {'met' if killed >= len(read_table()) - MAX_WAIVED else 'MISSED'}")
    print(f"METRIC mutants_waived {waived} count target <={MAX_WAIVED} "
          f"{'met' if waived <= MAX_WAIVED else 'MISSED'}")
    print(f"mutants wall-clock time {time.monotonic() - t0:.0f} s (build {t_build:.0f} s), "
          f"{args.jobs} runs at a time")
    if ran < len(rows):
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
