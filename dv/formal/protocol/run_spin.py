#!/usr/bin/env python3
"""Exhaustive SPIN check of the rule table: generate, compile, search, judge.

For each directory mode asked for, writes the Promela model (gen_promela.py) under
build/formal/<run>/, runs spin -a, compiles pan (gcc, -O0 by default, never -march), with statement merging off (spin -o3)
so that every row's match is a statement of its own,, runs a full search and
reads every line pan prints. The run passes only on a completed search with no error: an
assertion (SWMR, data value, unanswered request, deadlock, a client or table finding), an
invalid end state, "max search depth too small", a memory limit, a tool that is missing or
fails, and any line of output this script does not recognise each fail it. A failure prints
the model's own message from the error trail and the command that replays it.

Rows of the table: the model prints the name of each row the first time a transition matches
it (ROW-MATCHED); after a completed search the rows of the mode that no transition matched are
listed. With --bound NAME they are judged against unmatched_rows.txt (next to this script): a
row never matched that is not listed there for NAME/<mode> with its reason fails the run, and
so does a listed row that was matched (its line is stale). Without --bound the rows are listed
and not judged (the line says so).

Usage: run_spin.py [--mode MESI|MOESI|MESIF ...] [--bound NAME] [--lines N] [--mesi N] [--rc N]
                   [--budget N] [--mesi-atomic] [--illegal] [--memlim MB] [--depth N]
Python 3 standard library only.
"""

import argparse
import fnmatch
import json
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
GEN = os.path.join(HERE, "gen_promela.py")
UNMATCHED = os.path.join(HERE, "unmatched_rows.txt")

# Every line pan may print on a run of this model; anything else fails the run.
PAN_LINES = [
    r"\(Spin Version .*\)",
    r"\+ Partial Order Reduction",
    r"\+ Compression",
    r"Full statespace search for:",
    r"never claim\s+- \(none specified\)",
    r"assertion violations\s+\+",
    r"cycle checks\s+- \(disabled by -DSAFETY\)",
    r"invalid end states\s+\+",
    r"State-vector \d+ byte, depth reached \d+, errors: \d+",
    r"[\d.e+]+ states, stored",
    r"[\d.e+]+ states, matched",
    r"[\d.e+]+ transitions \(= stored\+matched\)",
    r"[\d.e+]+ atomic steps",
    r"Depth=\s*\d+ States=\s*[\d.e+]+ Transitions=\s*[\d.e+]+ Memory=\s*[\d.]+\s+"
    r"t=\s*[\d.e+]+ R=\s*[\d.e+]+",
    r"[\d.]+\s+memory lost to fragmentation",
    r"hash conflicts:\s+\d+ \(resolved\)",
    r"Stats on memory usage \(in Megabytes\):",
    r"[\d.]+\s+equivalent memory usage for states \(stored\*\(State-vector \+ overhead\)\)",
    r"[\d.]+\s+actual memory usage for states( \(compression: [\d.]+%\))?",
    r"state-vector as stored = \d+ byte \+ \d+ byte overhead",
    r"[\d.]+\s+memory used for hash table \(-w\d+\)",
    r"[\d.]+\s+memory used for DFS stack \(-m\d+\)",
    r"[\d.]+\s+total actual memory usage",
    r"unreached in (proctype \w+|init)",
    r"\S+\.pml:\d+, state \d+, \".*\"",
    r"\(\d+ of \d+ states\)",
    r"pan: elapsed time\s+[\d.e+]+ seconds",
    r"pan: rate\s+[\d.e+]+ states/second",
    r"ROW-MATCHED \w+",
]
# Lines that are recognised but mean the run failed.
PAN_FAIL = [
    r"Warning: Search not completed",
    r"error: max search depth too small",
    r"pan:\d+: .*",
    r"pan: wrote .*\.trail",
    r"pan: out of memory",
    r"pan: reached -DMEMLIM bound",
    r"pan: .*",
    r"hint: .*",
]


def run(cmd, cwd, what):
    try:
        res = subprocess.run(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             universal_newlines=True)
    except OSError as exc:
        return None, "%s: cannot run %s: %s" % (what, cmd[0], exc)
    return res, None


def judge_pan(text, depth_limit):
    """(ok, facts, problems) from pan's output."""
    facts = {"matched": set()}
    problems = []
    seen_full = False
    for raw in text.splitlines():
        line = raw.strip()
        if not line:
            continue
        m = re.match(r"State-vector (\d+) byte, depth reached (\d+), errors: (\d+)", line)
        if m:
            facts["vector"], facts["depth"], facts["errors"] = (int(v) for v in m.groups())
        m = re.match(r"([\d.e+]+) states, stored", line)
        if m:
            facts["stored"] = int(float(m.group(1)))
        m = re.match(r"([\d.e+]+) transitions", line)
        if m:
            facts["transitions"] = int(float(m.group(1)))
        m = re.match(r"([\d.]+)\s+total actual memory usage", line)
        if m:
            facts["memory_mb"] = float(m.group(1))
        m = re.fullmatch(r"ROW-MATCHED (\w+)", line)
        if m:
            facts["matched"].add(m.group(1))
        if line == "Full statespace search for:":
            seen_full = True
        if any(re.fullmatch(p, line) for p in PAN_LINES):
            continue
        if any(re.fullmatch(p, line) for p in PAN_FAIL):
            problems.append("pan: %s" % line)
            continue
        problems.append("unparsed pan output: %s" % line)
    for key in ("errors", "depth", "stored"):
        if key not in facts:
            problems.append("pan printed no %s figure" % key)
    if not seen_full:
        problems.append("pan did not report a full state-space search")
    if facts.get("errors", 1) != 0:
        problems.append("pan found %s error(s)" % facts.get("errors"))
    if facts.get("depth", depth_limit) >= depth_limit:
        problems.append("depth reached %s is the search limit %d" %
                        (facts.get("depth"), depth_limit))
    return not problems, facts, problems


def trail_messages(pml_dir):
    res, err = run(["spin", "-t", "ehn_protocol.pml"], pml_dir, "trail")
    if err:
        return [err]
    out = []
    for line in res.stdout.splitlines():
        s = line.strip()
        if re.match(r"^[A-Z][A-Z/-]+: ", s) or s.startswith("spin: "):
            out.append(s)
    return out


def read_unmatched(path):
    """[(row, [search patterns], reason)] from unmatched_rows.txt."""
    entries = []
    with open(path, encoding="ascii") as f:
        for num, raw in enumerate(f, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            parts = line.split(None, 2)
            if len(parts) != 3:
                raise ValueError("%s:%d: a line is row, searches and reason" %
                                 (os.path.basename(path), num))
            entries.append((parts[0], parts[1].split(","), parts[2]))
    return entries


def judge_rows(search, facts, entries):
    """Problems of the rows never matched in search (NAME/MODE) against the list."""
    listed = {row: reason for row, pats, reason in entries
              if any(fnmatch.fnmatchcase(search, p) for p in pats)}
    problems = []
    for row in facts["never_matched"]:
        if row not in listed:
            problems.append("row %s never matched in %s and not listed in %s" %
                            (row, search, os.path.basename(UNMATCHED)))
    in_mode = set(facts["never_matched"]) | facts["matched"]
    for row in sorted(listed):
        if row not in in_mode:
            problems.append("row %s is listed for %s but is no row of the table in that mode" %
                            (row, search))
        elif row in facts["matched"]:
            problems.append("row %s is listed as never matched in %s but was matched "
                            "(remove its line from %s)" %
                            (row, search, os.path.basename(UNMATCHED)))
    return problems


def check_one(args, mode):
    rcb = args.budget if args.rc_budget is None else args.rc_budget
    name = "%s-l%d-w%d-m%d-r%d-b%d-rb%d%s%s" % (mode.lower(), args.lines,
                                               args.ways or args.lines, args.mesi, args.rc,
                                               args.budget, rcb,
                                               "-a" if args.mesi_atomic else "",
                                               "-i" if args.illegal else "")
    if args.evict_flow != "wait":
        name += "-" + args.evict_flow
    if args.rules:
        # another table (a check of the checker) never shares the build folder of the real one
        name += "-" + os.path.splitext(os.path.basename(args.rules))[0]
    out_dir = os.path.join(ROOT, "build", "formal", name)
    os.makedirs(out_dir, exist_ok=True)
    for stale in ("ehn_protocol.pml.trail", "pan", "pan.c"):
        if os.path.exists(os.path.join(out_dir, stale)):
            os.remove(os.path.join(out_dir, stale))
    pml = os.path.join(out_dir, "ehn_protocol.pml")
    rmap_path = os.path.join(out_dir, "rows.json")
    gen = [sys.executable, GEN, "--mode", mode, "--out", pml, "--map", rmap_path,
           "--lines", str(args.lines), "--mesi", str(args.mesi), "--rc", str(args.rc),
           "--budget", str(args.budget)]
    if args.rc_budget is not None:
        gen += ["--rc-budget", str(args.rc_budget)]
    if args.mesi_atomic:
        gen.append("--mesi-atomic")
    if args.illegal:
        gen.append("--illegal")
    if args.ways:
        gen += ["--ways", str(args.ways)]
    gen += ["--evict-flow", args.evict_flow]
    if args.rules:
        gen += ["--rules", args.rules]
    if args.defs:
        gen += ["--defs", args.defs]
    t0 = time.time()
    res, err = run(gen, ROOT, "generator")
    if err or res.returncode != 0:
        return False, name, [err or res.stdout.strip()], {}, 0.0
    res, err = run(["spin", "-o3", "-a", "ehn_protocol.pml"], out_dir, "spin -a")
    if err or res.returncode != 0 or res.stdout.strip():
        return False, name, [err or "spin -a: " + res.stdout.strip()], {}, 0.0
    cc = ["gcc", args.opt, "-DSAFETY", "-DMEMLIM=%d" % args.memlim, "-o", "pan", "pan.c"]
    res, err = run(cc, out_dir, "gcc")
    if err or res.returncode != 0:
        return False, name, [err or "gcc: " + res.stdout.strip()], {}, 0.0
    res, err = run(["./pan", "-m%d" % args.depth, "-w%d" % args.hash], out_dir, "pan")
    elapsed = time.time() - t0
    if err:
        return False, name, [err], {}, elapsed
    with open(os.path.join(out_dir, "pan.out"), "w") as f:
        f.write(res.stdout)
    ok, facts, problems = judge_pan(res.stdout, args.depth)
    if res.returncode != 0:
        ok = False
        problems.append("pan exit status %d" % res.returncode)
    if os.path.exists(os.path.join(out_dir, "ehn_protocol.pml.trail")):
        ok = False
        problems += trail_messages(out_dir)
        problems.append("replay: cd %s && spin -t -p ehn_protocol.pml" %
                        os.path.relpath(out_dir, ROOT))
    with open(rmap_path) as f:
        rmap = json.load(f)
    facts["never_matched"] = [n for n in rmap["rows_in_mode"] if n not in facts["matched"]]
    return ok, name, problems, facts, elapsed


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--mode", action="append", choices=("MESI", "MOESI", "MESIF"))
    ap.add_argument("--lines", type=int, default=1)
    ap.add_argument("--mesi", type=int, default=2)
    ap.add_argument("--rc", type=int, default=1)
    ap.add_argument("--budget", type=int, default=3)
    ap.add_argument("--rc-budget", type=int, help="requests per RC client (default --budget)")
    ap.add_argument("--mesi-atomic", action="store_true")
    ap.add_argument("--illegal", action="store_true",
                    help="one request no client of its class may send (gen_promela.py --illegal)")
    ap.add_argument("--bound", help="name of the bound: judge the rows never matched against "
                    "unmatched_rows.txt for NAME/<mode>")
    ap.add_argument("--memlim", type=int, default=4096, help="pan memory limit, MB")
    ap.add_argument("--depth", type=int, default=1000000, help="pan search depth limit")
    ap.add_argument("--hash", type=int, default=24, help="pan hash table size, log2")
    ap.add_argument("--opt", default="-O0",
                    help="gcc optimisation of pan (default -O0: the C of this model is large and "
                    "its compile time dominates a small search)")
    ap.add_argument("--ways", type=int, help="ways of the model's one set (default: one per line)")
    ap.add_argument("--evict-flow", default="wait", choices=("wait", "install"),
                    help="eviction flow of the model (gen_promela.py --evict-flow)")
    ap.add_argument("--defs", help="other encodings (for checks of the checker)")
    ap.add_argument("--rules", help="another rule table source (for checks of the checker)")
    args = ap.parse_args()
    for tool in ("spin", "gcc"):
        if shutil.which(tool) is None:
            print("formal: FAIL: %s is not installed" % tool)
            return 1
    entries = []
    if args.bound:
        try:
            entries = read_unmatched(UNMATCHED)
        except (OSError, ValueError) as exc:
            print("formal: FAIL: %s" % exc)
            return 1
    failed = 0
    for mode in args.mode or ["MESI", "MOESI", "MESIF"]:
        ok, name, problems, facts, elapsed = check_one(args, mode)
        search = "%s/%s" % (args.bound, mode)
        # Rows are judged only after a search that completed without an error.
        completed = ok
        if completed and args.bound:
            row_problems = judge_rows(search, facts, entries)
            ok = not row_problems
            problems += row_problems
        bound = ("%d MESI-class and %d RC clients, %d line(s) in a set of %d way(s), "
                 "%d requests per MESI-class and %d per RC client%s" %
                 (args.mesi, args.rc, args.lines, args.ways or args.lines, args.budget,
                  args.budget if args.rc_budget is None else args.rc_budget,
                  ", MESI-class ATOMIC" if args.mesi_atomic else ""))
        if args.evict_flow != "wait":
            bound += ", eviction flow '%s'" % args.evict_flow
        if args.illegal:
            bound += ", one request no client of its class may send"
        if ok:
            print("formal: PASS %s (%s): %d states stored, %d transitions, depth %d, "
                  "%.0f MB, %.1f s" % (name, bound, facts["stored"], facts["transitions"],
                                      facts["depth"], facts.get("memory_mb", 0), elapsed))
        else:
            failed += 1
            print("formal: FAIL %s (%s), %.1f s" % (name, bound, elapsed))
            for p in problems:
                print("formal:   %s" % p)
        if completed:
            print("formal:   rows never matched in %s (%d of %d matched)%s: %s" %
                  (name, len(facts["matched"]), len(facts["matched"]) +
                   len(facts["never_matched"]),
                   "" if args.bound else " (not judged: no --bound)",
                   " ".join(facts["never_matched"]) or "none"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
