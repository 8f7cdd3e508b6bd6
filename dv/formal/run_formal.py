#!/usr/bin/env python3
"""Run the formal checks of make formal in parallel and judge each one.

Jobs: SymbiYosys tasks of dv/formal/blocks/blocks.sby (--blocks TASK ...) and SPIN searches
(--spin NAME=ARGS: run_spin.py ARGS --bound NAME, once per directory mode). At most --jobs
run at a time. Each job prints one result line when it ends:

    PASS  formal-blocks::ing_crd (27 s)
    FAIL  formal-protocol::one-line/MESI: <why> (140 s; <log>)
    KNOWN formal-blocks::ing_crd_soc: <status> (600 s; listed in README.md)

Jobs start longest first: by their durations in the last run in this tree
(build/formal/durations.json, written after every run), else in the committed table
dv/formal/durations.json (--save-durations rewrites it from the run), a job with neither
first of all; each result line is printed as its job ends.

A job that does not end PASS (a proof FAIL, ERROR, UNKNOWN or TIMEOUT, no status, a search
that fails, a tool missing, a crash or the wall-clock limit) fails the run unless README.md
lists it in its "## Known issues" section as "- test `formal-blocks::<task>`: <reason>" (or
`formal-protocol::<bound>/<mode>`). Exit status 1 on any failure that is not listed.

Python 3 standard library only.
"""

import argparse
import concurrent.futures
import json
import os
import shlex
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
BLOCKS_DIR = os.path.join(HERE, "blocks")
RUN_SPIN = os.path.join(HERE, "protocol", "run_spin.py")
BUILD = os.path.join(ROOT, "build", "formal")
sys.path.insert(0, os.path.join(ROOT, "dv"))
import known_issues  # noqa: E402  (the shared gate, dv/known_issues.py)
MODES = ("MESI", "MOESI", "MESIF")
# expected seconds per job: of the last run here, else of a measured run (committed)
LOCAL_DURATIONS = os.path.join(BUILD, "durations.json")
DURATIONS_TABLE = os.path.join(HERE, "durations.json")


def expected_durations():
    """{job: seconds}: the committed table, overridden by the last run in this tree."""
    out = {}
    for path in (DURATIONS_TABLE, LOCAL_DURATIONS):
        try:
            with open(path, encoding="utf-8") as f:
                out.update({k: v for k, v in json.load(f).items() if not k.startswith("_")})
        except (OSError, ValueError):
            pass
    return out


def save_durations(secs, table):
    """Record this run's seconds per job in LOCAL_DURATIONS (and, with table, in the
    committed DURATIONS_TABLE)."""
    paths = [LOCAL_DURATIONS] + ([DURATIONS_TABLE] if table else [])
    for path in paths:
        try:
            with open(path, encoding="utf-8") as f:
                data = json.load(f)
        except (OSError, ValueError):
            data = {}
        data.update({k: round(v) for k, v in secs.items()})
        if path == DURATIONS_TABLE:
            data.pop("_source", None)    # the figures are this run's from now on
            data["_generated"] = ("by dv/formal/run_formal.py --save-durations: seconds per job "
                                  "of a measured run, for the order in which make formal "
                                  "starts its jobs")
        os.makedirs(os.path.dirname(path), exist_ok=True)
        with open(path, "w", encoding="utf-8") as f:
            json.dump(data, f, indent=1, sort_keys=True)
            f.write("\n")


def verdict(name, ok, status):
    """(failed, line) of one job by the shared known-issues gate (dv/known_issues.py): a
    failure passes only where README.md's Known issues section names it, and a listed job that
    passes fails until its line is removed."""
    known = known_issues.read()
    items = [] if ok else [status]
    failed, line = known_issues.judge_test(name, ok, items, [], known)
    return failed, line


def run_block(task, limit):
    """One sby task in build/formal/blocks/<task>; (ok, status, lines, log path)."""
    out = os.path.join(BUILD, "blocks", task)
    log = os.path.join(out, "logfile.txt")
    cmd = ["sby", "-f", "-d", out, "blocks.sby", task]
    try:
        subprocess.run(cmd, cwd=BLOCKS_DIR, stdout=subprocess.DEVNULL,
                       stderr=subprocess.DEVNULL, timeout=limit)
    except subprocess.TimeoutExpired:
        return False, "wall-clock limit of %d s" % limit, [], log
    except OSError as exc:
        return False, "cannot run sby: %s" % exc, [], log
    if os.path.exists(os.path.join(out, "PASS")):
        return True, "", [], log
    try:
        with open(os.path.join(out, "status"), encoding="utf-8") as f:
            status = f.read().strip() or "empty status"
    except OSError:
        status = "no status"
    return False, status, [], log


def run_search(bound, args, mode, limit):
    """One SPIN search (run_spin.py at one bound and mode); (ok, status, lines, log path)."""
    log = os.path.join(BUILD, "protocol", "%s-%s.log" % (bound, mode.lower()))
    os.makedirs(os.path.dirname(log), exist_ok=True)
    cmd = [sys.executable, RUN_SPIN, "--mode", mode, "--bound", bound] + shlex.split(args)
    try:
        res = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             universal_newlines=True, timeout=limit)
    except subprocess.TimeoutExpired:
        return False, "wall-clock limit of %d s" % limit, [], log
    except OSError as exc:
        return False, "cannot run run_spin.py: %s" % exc, [], log
    with open(log, "w", encoding="utf-8") as f:
        f.write(res.stdout)
    # run_spin.py's own lines (result, figures, rows) are printed under the result line.
    status = "" if res.returncode == 0 else "run_spin.py exit status %d" % res.returncode
    return res.returncode == 0, status, res.stdout.splitlines(), log


def timed(fn, *fargs):
    """fn(*fargs) and its own wall-clock time (not the time it waited for a slot)."""
    t0 = time.time()
    return fn(*fargs), time.time() - t0


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    ap.add_argument("--blocks", nargs="*", default=[], metavar="TASK")
    ap.add_argument("--spin", action="append", default=[], metavar="NAME=ARGS")
    ap.add_argument("--limit", type=int, default=3600,
                    help="wall-clock limit per job, s (a job past it fails)")
    ap.add_argument("--save-durations", action="store_true",
                    help="also write this run's job times into dv/formal/durations.json")
    args = ap.parse_args()

    jobs = []
    for spec in args.spin:
        bound, sep, spin_args = spec.partition("=")
        if not sep or not bound:
            print("FAIL  formal: --spin takes NAME=ARGS, not '%s'" % spec)
            return 1
        for mode in MODES:
            jobs.append(("formal-protocol::%s/%s" % (bound, mode), run_search,
                         (bound, spin_args, mode, args.limit)))
    for task in args.blocks:
        jobs.append(("formal-blocks::%s" % task, run_block, (task, args.limit)))
    if not jobs:
        print("FAIL  formal: no jobs given")
        return 1

    # longest expected first, a job without a recorded time before all (the sort is stable:
    # the searches, then the block tasks, in the order given, among equals)
    expected = expected_durations()
    jobs.sort(key=lambda job: -expected.get(job[0], float("inf")))
    failed = 0
    secs_of = {}
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        started = {pool.submit(timed, fn, *fargs): name for name, fn, fargs in jobs}
        for fut in concurrent.futures.as_completed(started):
            name = started[fut]
            try:
                (ok, status, lines, log), secs = fut.result()
            except Exception as exc:  # a crash of the job is a failure like any other
                ok, status, lines, log, secs = False, "runner error: %r" % exc, [], ROOT, 0.0
            secs_of[name] = secs
            bad, line = verdict(name, ok, status)
            failed += bad
            where = "" if ok else "; %s" % os.path.relpath(log, ROOT)
            print("%s (%.0f s%s)" % (line, secs, where))
            for line in lines:
                print("      " + line)
            sys.stdout.flush()
    save_durations(secs_of, args.save_durations)
    print("formal: %d job(s), %d failed, %.0f s wall-clock with %d at a time" %
          (len(jobs), failed, time.time() - start, args.jobs))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
