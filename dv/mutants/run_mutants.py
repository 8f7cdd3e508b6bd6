#!/usr/bin/env python3
"""Deliberate test bugs (mutants): apply every row of dv/mutants/deliberate_test_bugs.csv to a
copy of the tree and run each against its test; judge the results (make mutants).

  build/venv/bin/python dv/mutants/run_mutants.py [--config edge-pair] [--jobs N] [--check]

The table's rows are one-line RTL faults (file, the drawn line's text, old text, new text,
test). --check only locates every row: the drawn line's text must be in the file (the line
nearest the drawn line number when it occurs more than once) and hold the old text exactly
once as a whole expression; a missing line or old text fails loudly (the row must be redrawn,
doc/test_plan.rst "Deliberate test bugs").

The runs are made by dv/run.py --mutants CONFIG (MutantRun below), in the pool of the
top-level tests: the tree is copied (no .git, no build) to build/mutants/<config>/tree and
there, and only there, each row's old text becomes (ehn_mut_<id> ? (new) : (old)), where
ehn_mut_<id> is a register of that module set at time 0 from the plusarg +ehn_mut_<id>. The
copy's simulator is built once, with the product's build options, beside the run's other
builds. The unmutated result of each test is the run's own result of that test in the
product's build (the copy with every select off is the product); each row runs its test
with its plusarg and the test's fixed seed, in its own folder, as soon as that test has
passed. Every result (key "base:<test>" or "mut:<id>") goes to build/mutants/<config>/
results.jsonl beside applied.txt, the stamp of what the copy and the results were made from
(the rows' faults and a hash of rtl/ and dv/).

make mutants (this script) judges the results that make test left when their stamp is this
tree's and they are complete; otherwise it runs the table's tests and rows first (dv/run.py
--config CONFIG --test <each table test> --mutants CONFIG). A failing run (scoreboard,
assertion, the testbench's cycle watchdog) kills the mutant; a build error fails the whole
target and kills nothing. There is no wall-clock limit. The target fails when a row's test
fails unmutated, when a row did not run, when more than two rows are waived (column result
starting "waived:"; METRIC mutants_waived), or when a row that is not waived survives
(METRIC mutants_killed, target: every row but the waived ones), unless README.md's known
issues list "- metric `mutants_killed` in `<config>` at <count>: <reason>" and no fewer rows
than that count are killed (dv/known_issues.py).
"""

import argparse
import csv
import hashlib
import json
import re
import shutil
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))
from dv import known_issues  # noqa: E402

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
    """What a copy and its results are made from: each row's fault (id, file, line, old and
    new text) and a hash of every file under rtl/ and dv/ (the RTL and its tests)."""
    h = hashlib.sha256()
    for top in ("rtl", "dv"):
        for f in sorted((ROOT / top).rglob("*")):
            if f.is_file() and "__pycache__" not in f.parts:
                h.update(str(f.relative_to(ROOT)).encode() + b"\0" + f.read_bytes())
    faults = "".join(f"{r['id']}|{r['file']}|{r['text']}|{r['old']}|{r['new']}\n"
                     for r in read_table())
    return faults + f"# rtl and dv sha256 {h.hexdigest()}\n"


def work_dir(config):
    return ROOT / "build" / "mutants" / config


def read_journal(config):
    """{key: record} of build/mutants/<config>/results.jsonl, or {} when its stamp is not
    this tree's."""
    work = work_dir(config)
    stamp, journal = work / "applied.txt", work / "results.jsonl"
    if not (stamp.is_file() and journal.is_file()) or stamp.read_text() != stamp_text():
        return {}
    done = {}
    for ln in journal.read_text().splitlines():
        rec = json.loads(ln)
        done[rec["key"]] = rec
    return done


def first_line(text):
    for ln in (text or "").splitlines():
        if ln.strip():
            return ln.strip()[:200]
    return ""


class MutantRun:
    """The deliberate test bugs inside one dv/run.py run (its --mutants CONFIG): the copy,
    its build and the row jobs that start as each table test passes unmutated."""

    def __init__(self, config, run):
        self.config = config
        self.run = run
        self.rows = read_table()
        for row in self.rows:
            locate(row)                      # a row that no longer applies fails the run
        self.tests = sorted({r["test"] for r in self.rows})
        lacking = [t for t in self.tests if f"{config}::{t}" not in run.cases]
        if lacking:
            raise ValueError(f"the run does not select the table's tests "
                             f"{', '.join(lacking)} in {config}")
        self.work = work_dir(config)
        self.tree = self.work / "tree"
        self.journal = self.work / "results.jsonl"
        self.runner = None
        self.build_error = None
        self.passed = []                     # tests that passed unmutated, waiting for the copy
        self.lock = threading.Lock()
        self.prepare()

    def prepare(self):
        """A fresh copy with every row applied, an empty journal and the stamp."""
        self.work.mkdir(parents=True, exist_ok=True)
        stamp = self.work / "applied.txt"
        for f in (stamp, self.journal):
            if f.exists():
                f.unlink()
        if self.tree.exists():
            shutil.rmtree(self.tree)
        shutil.copytree(ROOT, self.tree, symlinks=True,
                        ignore=lambda d, names: [n for n in names if n == ".git" or
                                                 (Path(d) == ROOT and n == "build")])
        apply_rows(self.rows, self.tree)
        stamp.write_text(stamp_text())

    def build(self):
        from dv import run as dv_run

        print(f"== building the mutant copy ({self.config}) in "
              f"{self.tree.relative_to(ROOT)}", flush=True)
        return dv_run.build(self.config, coverage=False, root=self.tree)

    def record(self, rec):
        with self.lock, open(self.journal, "a") as fh:
            fh.write(json.dumps(rec) + "\n")

    def row_jobs(self, test):
        """Pool jobs of the rows of `test`: (priority, function, arguments, tag)."""
        from dv import run as dv_run

        base = self.run.done[f"{self.config}::{test}"]
        case = f"{self.config}::{test}"
        jobs = []
        for row in self.rows:
            if row["test"] == test:
                test_dir = self.runner.build_dir / f"mut{row['id']}_{test}"
                jobs.append((dv_run.schedule_priority(base["secs"]), dv_run.run_case,
                             (self.runner, case, self.run.seeds[case], False, test_dir,
                              [f"+ehn_mut_{row['id']}"]), ("mut", row["id"])))
        return jobs

    def on_top_result(self, case, res):
        """A finished top-level run: the unmutated result of a table test; its rows' jobs
        once the copy is built."""
        config, test = case.split("::")
        if config != self.config or test not in self.tests:
            return []
        self.record({"key": f"base:{test}", "test": test, "result": res["result"],
                     "why": first_line(res["why"]), "secs": round(res["secs"])})
        if res["result"] != "pass":
            return []
        if self.runner is None:
            self.passed.append(test)
            return []
        return self.row_jobs(test)

    def on_built(self, fut):
        try:
            self.runner = fut.result()
        except Exception as exc:
            self.build_error = str(exc)
            print(f"BUILD FAILED mutant copy: {exc}", flush=True)
            return []
        print(f"== built the mutant copy ({self.run.elapsed():.0f} s)", flush=True)
        jobs = []
        for test in self.passed:
            jobs += self.row_jobs(test)
        return jobs

    def on_row_result(self, row_id, fut):
        row = next(r for r in self.rows if r["id"] == row_id)
        try:
            res = fut.result()
        except Exception as exc:       # a fault of the runner: no verdict on the row
            res = {"result": "error", "why": f"runner: {exc!r}", "secs": 0.0}
        why = (res.get("items") or [first_line(res["why"])])[0]    # its first failure
        rec = {"key": f"mut:{row_id}", "test": row["test"], "result": res["result"],
               "why": why[:200], "secs": round(res["secs"])}
        self.record(rec)
        print(f"{'KILLED  ' if rec['result'] == 'fail' else 'SURVIVED'} mutant {row_id} "
              f"[{row['test']}] ({rec['secs']} s) {rec['why']}", flush=True)

    def finish(self):
        """Status of the copy's build (the verdict on the rows is make mutants')."""
        if self.build_error:
            print("FAIL  build of the mutant copy: no row ran")
            return 1
        return 0


def report(config, rows, done, known):
    """Print the verdict on every row and the METRIC lines; the target's exit status."""
    status = 0
    for t in sorted({r["test"] for r in rows}):
        base = done.get(f"base:{t}")
        if base is None or base["result"] != "pass":
            print(f"FAIL  unmutated {t}: "
                  f"{'not run' if base is None else base['why'] or base['result']}")
            status = 1
    killed = waived = ran = 0
    print("\n== deliberate test bugs")
    for row in rows:
        res = done.get(f"mut:{row['id']}")
        if res is None or res["result"] not in ("pass", "fail"):
            verdict = "NOT RUN" if res is None else f"NO VERDICT: {res['why']}"
            status = 1
        elif res["result"] == "fail":
            killed += 1
            ran += 1
            verdict = f"KILLED ({res['secs']} s): {res['why']}"
        else:
            ran += 1
            if row["result"].startswith("waived:"):
                waived += 1
                verdict = f"SURVIVED, {row['result']}"
            else:
                verdict = "SURVIVED"
        print(f"{row['id']:>3} {row['kind']:<8} {row['file']}:{locate(row)[0] + 1} "
              f"[{row['test']}] {verdict}", flush=True)
    print(f"{ran} of {len(rows)} rows ran, {killed} killed, {waived} survivors waived in the "
          f"table")
    # every row that is not waived must be killed; at most MAX_WAIVED rows may be waived
    for name, value, op, target in (("mutants_killed", killed, ">=", len(rows) - waived),
                                    ("mutants_waived", waived, "<=", MAX_WAIVED)):
        line, _ok = known_issues.metric_line(name, value, "mutants", op, target, config)
        print(line)
        st, verdict = known_issues.judge_metric(known_issues.parse_metric(line), known)
        print(verdict)
        status |= st
    return status


def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", default="edge-pair")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--check", action="store_true", help="only locate every row")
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
    try:
        known = known_issues.read()
    except known_issues.KnownIssueError as exc:
        print(f"FAIL: {exc}")
        return 1
    tests = sorted({r["test"] for r in rows})
    done = read_journal(args.config)
    keys = [f"base:{t}" for t in tests] + [f"mut:{r['id']}" for r in rows]
    if all(k in done for k in keys):
        print(f"== results of this tree's mutant run (build/mutants/{args.config}/"
              f"results.jsonl, left by make test)")
    else:
        print(f"== no complete results of this tree in build/mutants/{args.config}: running "
              f"the table's tests and rows")
        from dv import run as dv_run

        dv_run.main(["--config", args.config, "--mutants", args.config, "--no-python",
                     "--jobs", str(args.jobs)] + [a for t in tests for a in ("--test", t)])
        done = read_journal(args.config)
    return report(args.config, rows, done, known)


if __name__ == "__main__":
    sys.exit(main())
