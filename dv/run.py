#!/usr/bin/env python3
"""Ermine-HN test runner (cocotb + pyuvm on Verilator): top-level tests, unit benches and
deliberate test bugs in one pool of simulation processes.

  build/venv/bin/python dv/run.py [--config NAME]... [--test NAME]... [--seed N] [--jobs N]
                                  [--list] [--coverage [CONFIG ...]] [--unit]
                                  [--mutants CONFIG] [--no-python]

With no --config every shipped configuration runs (rtl/top/configs/*.f). Each
configuration's simulator is built once, in build/sim/<config>/, from rtl/ehn_top.f,
rtl/common/common_sim.f, dv/assertions/assertions.f (when present; a file it lists that is
missing fails the build) and the wrapper dv/tb/ehn_tb.v, with --assert, --x-assign unique
and --x-initial unique, and without cocotb's blanket --public-flat-rw: only the signals that
dv/tb/ehn_tb_public.vlt lists are visible to the tests (the unit benches keep the blanket
flag). Every build of the run (the configurations, the unit benches' parameter sets with
--unit, the mutant copy with --mutants) starts at once; each build's g++ runs BUILD_JOBS of
Verilator's C++ files at a time (cocotb's runner caps that at four), through ccache where the
machine has it (its cache in build/ccache). Every test then runs against its build in its own simulation
process, with +verilator+rand+reset+2 and its fixed seed (SEED = N in the test file; --seed N
overrides it for the tests selected). All simulations of the run share one pool of --jobs
processes (default os.cpu_count()), the longest expected first (durations of the last run,
build/sim/<config>/durations.json, else those committed in dv/tests/top/durations.json,
which --save-durations writes; a test without one first of all). The pure-Python tests
in dv/tests/selftest, dv/tests/model and dv/tests/litmus run under pytest in one more
process beside them (--no-python leaves them out).

A top-level test is a file dv/tests/top/test_<name>.py, named <config>::<name> in reports.
--unit adds every unit bench of dv/tests/unit (<unit>/test_*_unit.py: the parameter sets
and test modules its pytest entry lists, named unit-<bench>-<set>::<module>). --mutants
CONFIG adds the deliberate test bugs of dv/mutants/deliberate_test_bugs.csv
(dv/mutants/run_mutants.py): the mutant copy is made and built once, and each row runs its
test with its plusarg as soon as that test has passed unmutated in this run (CONFIG must be
one of the configurations run, and every test of the table is run); the results go to
build/mutants/<config>/results.jsonl, which make mutants reads.

The verdict on every test follows README.md's "## Known issues" (dv/known_issues.py): an
unlisted test must pass; a listed one must fail with just the failure its line names (its
message, or its metric at no worse a value); a listed one that passes fails the run. A
build error, a crash, a missing results file, a failing pure-Python test or zero tests also
make the exit status non-zero. Every METRIC line is printed at the end, and so is the run's
wall-clock time.

--coverage [CONFIG ...] builds the named configurations (every selected one when none is
named) with Verilator's line and branch coverage (--coverage-line) and the
checkers' cover properties (--coverage-user), adds the port cover points of
dv/coverage/ehn_top_cover.sv, and each simulation writes its counts to
build/sim/<config>/<test>/coverage.dat (a stale file is removed before the run; a run that
leaves none fails). The build folder records the coverage flag in build_flags.txt, so that
make coverage can refuse data from a build without it.
"""

import argparse
import copy
import importlib.util
import itertools
import json
import os
import queue
import re
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from concurrent.futures import FIRST_COMPLETED, Future, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))
from dv import known_issues  # noqa: E402

TOP_TESTS = ROOT / "dv" / "tests" / "top"
UNIT_TESTS = ROOT / "dv" / "tests" / "unit"
# Pure-Python tests: runner and agent self-tests, the reference model's tests, the litmus
# parser, enumerator and runner.
PY_TESTS = [ROOT / "dv" / "tests" / d for d in ("selftest", "model", "litmus")]
CONFIG_DIR = ROOT / "rtl" / "top" / "configs"
SIM_DIR = ROOT / "build" / "sim"
HDL_TOP = "ehn_tb"
WRAPPER = ROOT / "dv" / "tb" / "ehn_tb.v"
# the signals the top-level tests reach through the hierarchy (the builds leave out cocotb's
# blanket --public-flat-rw)
PUBLIC_VLT = ROOT / "dv" / "tb" / "ehn_tb_public.vlt"
RTL_F = ROOT / "rtl" / "ehn_top.f"
SIM_F = ROOT / "rtl" / "common" / "common_sim.f"
ASSERT_F = ROOT / "dv" / "assertions" / "assertions.f"
SEED_RE = re.compile(r"^SEED = (\d+)\s*$", re.M)
# Verilator's own output split (files of about 20,000 statements) is kept: a split at 4,000
# made soc-cluster's build 803 files, each of which reads the 17 MB root class header, and
# took far longer (69 files compiled in 25 minutes of a CI run) than the default's build.
# Functions are split at 3,000 statements (--output-split-cfuncs): one sequential-block
# function of soc-cluster's root module otherwise took g++ over 20 minutes at -O2 on its
# own (the whole build 2,293 s; with the split 391 s, four jobs, same tree).
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O3",
              "--output-split-cfuncs", "3000", "-Wno-fatal"]
BUILD_JOBS = int(os.environ.get("EHN_BUILD_JOBS", 0)) or os.cpu_count() or 1
# C++ optimisation, passed to the generated Makefile: -O2 for the per-cycle code, -O0 for
# Verilator's "slow" files (constructors, initial values, the coverage set-up), which run once
# and whose -O2 compile took most of a build's time (a coverage build's set-up is one large
# function per module).
MAKE_OPT = "-- OPT_FAST=-O2 OPT_SLOW=-O0"
# A compiler cache for the simulator builds, where the machine has ccache (.ci/run installs
# it): kept in the build folder (CCACHE_DIR in the environment names another), so that a
# rebuild of unchanged C++ compiles nothing and the builds of one run share the objects of
# Verilator's run-time library.
if shutil.which("ccache"):
    MAKE_OPT += " OBJCACHE=ccache"
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
# -Wno-fatal: without it any of Verilator's default warnings (WIDTH and the like) in any
# compiled file, design or checker, stops the simulation build and with it every test.
# Warnings are the lint target's to fail on; here each one is printed after the build
# (WARNING lines below), never dropped.
PLUSARGS = ["+verilator+rand+reset+2"]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
# functional cover points at the ports of ehn_top, compiled into coverage builds only
COVER_SV = ROOT / "dv" / "coverage" / "ehn_top_cover.sv"
COVERAGE_DAT = "coverage.dat"


# ---------------------------------------------------------------------------
# File lists, configurations, tests (plain functions: the self-tests use them)
# ---------------------------------------------------------------------------
def read_filelist(path, root=ROOT, seen=None):
    """Flatten a .f file: (sources, include dirs). Paths are relative to the repository."""
    path = Path(path)
    if not path.is_file():
        raise FileNotFoundError(f"file list {path} is missing")
    seen = set() if seen is None else seen
    sources, incs = [], []
    for line in path.read_text().splitlines():
        text = line.split("//")[0].strip()
        if not text:
            continue
        if text.startswith("-f "):
            s, n = read_filelist(root / text[3:].strip(), root, seen)
            sources += s
            incs += n
        elif text.startswith("+incdir+"):
            incs += [str(root / d) for d in text[len("+incdir+"):].split("+") if d]
        elif text.startswith("-"):
            raise ValueError(f"{path}: option {text!r} is not a source, -f or +incdir+")
        else:
            src = root / text
            if not src.is_file():
                raise FileNotFoundError(f"{path} lists {text}, which is missing")
            if src not in seen:
                seen.add(src)
                sources.append(str(src))
    return sources, incs


def config_args(name):
    path = CONFIG_DIR / f"{name}.f"
    if not path.is_file():
        raise FileNotFoundError(f"no configuration {name} ({path})")
    return [ln.strip() for ln in path.read_text().splitlines() if ln.strip().startswith("-G")]


def shipped_configs():
    return sorted(p.stem for p in CONFIG_DIR.glob("*.f"))


def top_tests():
    """{name: seed} of dv/tests/top/test_<name>.py; a file without SEED raises."""
    tests = {}
    for path in sorted(TOP_TESTS.glob("test_*.py")):
        m = SEED_RE.search(path.read_text())
        if not m:
            raise ValueError(f"{path} has no line 'SEED = <integer>'")
        tests[path.stem[len("test_"):]] = int(m.group(1))
    return tests


def results_of(xml_path):
    """(tests, failures, first failure message) of a cocotb results file; a skipped test
    counts as a failure whose message starts with "skipped:"."""
    tree = ET.parse(xml_path)
    tests = fails = 0
    msg = ""
    for tc in tree.iter("testcase"):
        tests += 1
        bad = tc.find("failure")
        if bad is None:
            bad = tc.find("error")
        if bad is None and tc.find("skipped") is not None:
            # a check that cannot run is no pass: a skipped test fails with its reason
            bad = tc.find("skipped")
            bad.set("message", "skipped: " + (bad.get("message") or bad.text or "no reason"))
        if bad is not None:
            fails += 1
            if not msg:
                msg = (bad.get("message") or "") + "\n" + (bad.text or "")
    return tests, fails, msg


def schedule_priority(seconds):
    """Pool priority of a job expected to take `seconds` (None: not known): the longest
    first, and an unknown one before every known one."""
    return -(1e9 if seconds is None else seconds)


def judge(case, res, known):
    """(status, report line) of one finished simulation (run_case or run_unit_case)."""
    try:
        metrics = [known_issues.parse_metric(m) for m in res["metrics"]]
    except ValueError as exc:
        return 1, f"FAIL  {case}: {exc}"
    return known_issues.judge_test(case, res["result"] == "pass", res["items"], metrics, known)


# an error the environment logged (EhnEnv.error): every one of them, where the results file
# holds only the first 20 of its "N test error(s)" summary
ENV_ERROR_RE = re.compile(r"\sERROR\s.*\[uvm_test_top\.env\]: (.*)$", re.M)


def failure_items(why, log):
    """The failures of a run, each a line: the simulator's %Error lines when a bound
    checker's assertion stopped the simulation before the test could report; otherwise the
    results file's message (the environment's error summary, or its first line) and every
    error the environment logged in the simulation log."""
    text = log.read_text(errors="replace") if log is not None and log.is_file() else ""
    stopped = [ln.strip() for ln in text.splitlines() if "%Error" in ln]
    if stopped and ("ended prematurely" in why or "no results file" in why):
        return stopped[:20]
    items = known_issues.failure_items(why)
    return items + [e.strip() for e in ENV_ERROR_RE.findall(text) if e.strip() not in items]


# ---------------------------------------------------------------------------
# Build and run
# ---------------------------------------------------------------------------
def verilator_runner(jobs=BUILD_JOBS, public_flat=True):
    """cocotb's Verilator runner with `jobs` parallel g++ in its build step (cocotb's own
    runner passes make -j of at most four). public_flat=False drops cocotb's blanket
    --public-flat-rw: the caller then lists the signals the tests reach in a .vlt file
    (PUBLIC_VLT for the top-level builds)."""
    from cocotb_tools.runner import Verilator

    class EhnVerilator(Verilator):
        def _build_command(self):
            cmds = super()._build_command()
            make = cmds[-1]
            make[make.index("-j") + 1] = str(jobs)
            if not public_flat:
                cmds[0] = [a for a in cmds[0] if a != "--public-flat-rw"]
            return cmds

    return EhnVerilator()


def build(config, coverage=False, root=ROOT, sim_dir=None):
    """Build one configuration's simulator from the tree `root` (the repository, or the
    mutant copy) in <sim_dir or root/build/sim>/<config>/; raises on a build error."""
    build_dir = Path(sim_dir or root / "build" / "sim") / config
    build_dir.mkdir(parents=True, exist_ok=True)
    rel = lambda p: root / p.relative_to(ROOT)  # noqa: E731  (this tree's copy of a file)
    srcs, incs = read_filelist(rel(RTL_F), root)
    s2, i2 = read_filelist(rel(SIM_F), root)
    srcs += [s for s in s2 if s not in srcs]
    incs += i2
    if rel(ASSERT_F).is_file():
        s3, i3 = read_filelist(rel(ASSERT_F), root)
        srcs += [s for s in s3 if s not in srcs]
        incs += i3
    else:
        print(f"NOTICE: {ASSERT_F.relative_to(ROOT)} is absent: this build has no bound "
              f"protocol checkers", flush=True)
    if coverage:
        if not rel(COVER_SV).is_file():
            raise RuntimeError(f"coverage build of {config}: {rel(COVER_SV)} is missing")
        srcs.append(str(rel(COVER_SV)))
    srcs.append(str(rel(WRAPPER)))
    runner = verilator_runner(public_flat=False)
    os.environ["MAKEFLAGS"] = MAKE_OPT
    cov_args = COVERAGE_ARGS if coverage else []
    flags = build_dir / "build_flags.txt"
    if flags.exists():
        flags.unlink()
    try:
        runner.build(sources=srcs, includes=sorted(set(incs)), hdl_toplevel=HDL_TOP,
                     build_args=BUILD_ARGS + cov_args + [str(rel(PUBLIC_VLT))] +
                     ["-f", str(rel(CONFIG_DIR) / f"{config}.f")],
                     build_dir=build_dir, timescale=("1ns", "1ps"),
                     log_file=build_dir / "build.log")
    except BaseException as exc:  # SystemExit from the runner, CalledProcessError, ...
        raise RuntimeError(f"build of {config} failed: {exc!r}; see "
                           f"{build_dir}/build.log\n{_tail(build_dir / 'build.log')}")
    for ln in (build_dir / "build.log").read_text(errors="replace").splitlines():
        if ln.startswith("%Warning"):
            print(f"WARNING (build {config}): {ln}", flush=True)
    flags.write_text(" ".join(BUILD_ARGS + cov_args) + "\n")
    return runner


def run_case(runner, case, seed, coverage=False, test_dir=None, plusargs=()):
    """One top-level test in its own simulation: {'result', 'metrics', 'why', 'items',
    'secs'}.

    `runner` is a built runner (build()); the simulation runs its build, in `test_dir`
    (default: <build dir>/<test>/), with the extra `plusargs`. Each call runs a shallow copy
    of the runner (it keeps per-run state in its attributes, and test() needs what build()
    left), so that calls from several threads share none; the simulator is a child process.
    """
    name = case.split("::")[1]
    build_dir = Path(runner.build_dir)
    test_dir = Path(test_dir or build_dir / name)
    test_dir.mkdir(parents=True, exist_ok=True)
    xml = test_dir / "results.xml"
    metrics_file = test_dir / "metrics.txt"
    log = test_dir / "sim.log"
    cov_dat = test_dir / COVERAGE_DAT
    for f in (xml, metrics_file, cov_dat):
        if f.exists():
            f.unlink()
    cov_plus = [f"+verilator+coverage+file+{cov_dat}"] if coverage else []
    t0 = time.monotonic()
    exit_code = 0
    try:
        copy.copy(runner).test(
            test_module=f"dv.tests.top.test_{name}", hdl_toplevel=HDL_TOP,
            build_dir=build_dir, test_dir=test_dir, results_xml=str(xml), seed=seed,
            plusargs=PLUSARGS + [f"+verilator+seed+{seed}"] + cov_plus + list(plusargs),
            extra_env={"EHN_CONFIG": case.split("::")[0], "EHN_METRICS_FILE": str(metrics_file),
                       "EHN_SEED": str(seed), "PYTHONPATH": str(ROOT)},
            log_file=log)
    except SystemExit as exc:
        exit_code = exc.code or 1
    except Exception as exc:     # the simulator or the runner stopped with an error
        exit_code = f"{exc!r}"
    secs = time.monotonic() - t0
    metrics = metrics_file.read_text().splitlines() if metrics_file.exists() else []
    out = {"result": "fail", "metrics": metrics, "why": "", "items": [], "secs": secs}
    if not xml.exists():
        out["why"] = (f"no results file, simulator exit {exit_code}; log {log}\n"
                      f"{_tail(log)}")
    else:
        tests, fails, msg = results_of(xml)
        if tests == 0 or fails or exit_code:
            why = "zero tests ran" if tests == 0 else (msg.strip()[:3000] or
                                                        f"simulator exit {exit_code}")
            out["why"] = f"{why}\nlog {log}"
        elif coverage and not cov_dat.is_file():
            out["why"] = f"coverage build, but the run wrote no {cov_dat}\nlog {log}"
        else:
            out["result"] = "pass"
    if out["result"] != "pass":
        out["items"] = failure_items(out["why"], log)
    return out


def unit_cases():
    """Every case of the unit benches: unit_harness.PoolCase objects from the pool_cases()
    of each pytest entry dv/tests/unit/<unit>/test_*_unit.py."""
    cases = []
    for path in sorted(UNIT_TESTS.glob("*/test_*_unit.py")):
        # cocotb's runner gives each simulation this process's sys.path as its PYTHONPATH
        # (whatever the entry's extra_env says): the bench's folder holds its test modules
        if str(path.parent) not in sys.path:
            sys.path.append(str(path.parent))
        spec = importlib.util.spec_from_file_location(f"ehn_unit_{path.parent.name}", path)
        mod = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(mod)
        cases += mod.pool_cases()
    return cases


def run_unit_case(pc):
    """One unit-bench simulation (a unit_harness.PoolCase), as run_case reports it."""
    t0 = time.monotonic()
    res = pc.bench.run_now(*pc.args)
    out = {"result": "fail", "why": "", "items": [], "secs": time.monotonic() - t0,
           "metrics": (pc.metrics.read_text().splitlines()
                       if pc.metrics is not None and pc.metrics.is_file() else [])}
    if not res.found:
        out["why"] = f"no results file ({res.error!r}); log {res.log}\n{_tail(res.log)}"
    elif res.tests == 0 or res.fails or res.error is not None:
        why = "zero tests ran" if res.tests == 0 else (res.msg.strip()[:3000] or
                                                        repr(res.error))
        out["why"] = f"{why}\nlog {res.log}"
    else:
        out["result"] = "pass"
    if out["result"] != "pass":
        out["items"] = failure_items(out["why"], res.log)
    return out


class SimPool:
    """Every simulation of a run in one set of `jobs` worker threads, each waiting on one
    simulator process. A job starts in order of its priority (lowest first), then of its
    submission; submit() returns a concurrent.futures.Future."""

    def __init__(self, jobs):
        self._queue = queue.PriorityQueue()
        self._order = itertools.count()
        self._threads = [threading.Thread(target=self._work, daemon=True)
                         for _ in range(jobs)]
        for t in self._threads:
            t.start()

    def submit(self, priority, fn, *args):
        fut = Future()
        self._queue.put((priority, next(self._order), fut, fn, args))
        return fut

    def _work(self):
        while True:
            _prio, _n, fut, fn, args = self._queue.get()
            if fut is None:
                return
            if fut.set_running_or_notify_cancel():
                try:
                    fut.set_result(fn(*args))
                except BaseException as exc:  # noqa: B902  (the job's failure, kept)
                    fut.set_exception(exc)

    def close(self):
        for _ in self._threads:
            self._queue.put((float("inf"), next(self._order), None, None, None))
        for t in self._threads:
            t.join()


def _tail(path, n=40):
    try:
        return "\n".join(Path(path).read_text(errors="replace").splitlines()[-n:])
    except OSError:
        return ""


# Durations of a measured run, committed so that a fresh clone (whose build/sim holds none)
# also starts its longest simulations first; written by dv/run.py --save-durations.
DURATIONS_TABLE = ROOT / "dv" / "tests" / "top" / "durations.json"


def _durations(config):
    """{case: seconds} of `config`'s tests: build/sim/<config>/durations.json (the last run
    here), else the committed table DURATIONS_TABLE, else nothing."""
    try:
        return {f"{config}::{k}": v
                for k, v in json.loads((SIM_DIR / config / "durations.json").read_text()).items()}
    except (OSError, ValueError):
        pass
    try:
        table = json.loads(DURATIONS_TABLE.read_text())
    except (OSError, ValueError):
        return {}
    return {f"{config}::{k}": v for k, v in table.get(config, {}).items()}


def _save_durations(config, done, table=False):
    """Record this run's durations of `config` in build/sim/<config>/durations.json (and, with
    table, in the committed DURATIONS_TABLE)."""
    mine = {c.split("::")[1]: round(r["secs"], 1) for c, r in done.items()
            if c.startswith(f"{config}::")}
    path = SIM_DIR / config / "durations.json"
    old = {k.split("::")[1]: v for k, v in _durations(config).items()}
    old.update(mine)
    path.write_text(json.dumps(old, indent=1, sort_keys=True) + "\n")
    if table:
        try:
            data = json.loads(DURATIONS_TABLE.read_text())
        except (OSError, ValueError):
            data = {}
        data["_generated"] = ("by dv/run.py --save-durations: seconds per test of a measured "
                              "run, for the order of a fresh clone's simulations")
        data.setdefault(config, {}).update(mine)
        DURATIONS_TABLE.write_text(json.dumps(data, indent=1, sort_keys=True) + "\n")


def _start_python_tests():
    log = SIM_DIR / "python_tests.log"
    cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", f"--rootdir={ROOT}",
           "-W", "ignore::DeprecationWarning"] + [str(d) for d in PY_TESTS]
    fh = open(log, "w")
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT,
                            env=dict(os.environ, PYTHONPATH=str(ROOT)))
    return proc, fh, log


# ---------------------------------------------------------------------------
# Command line
# ---------------------------------------------------------------------------
def parse_args(argv):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", action="append", help="configuration (repeatable)")
    ap.add_argument("--test", action="append", help="top-level test name (repeatable)")
    ap.add_argument("--seed", type=int, help="seed for the selected tests")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                    help="simulations at a time (default: os.cpu_count())")
    ap.add_argument("--list", action="store_true", help="list the tests and exit")
    ap.add_argument("--coverage", nargs="*", metavar="CONFIG", default=None,
                    help="build with line, branch and cover-property coverage (the named "
                         "configurations, or every selected one when none is named); each "
                         "run writes build/sim/<config>/<test>/coverage.dat")
    ap.add_argument("--unit", action="store_true",
                    help="run the unit benches of dv/tests/unit in the same pool")
    ap.add_argument("--mutants", metavar="CONFIG",
                    help="build the mutant copy of CONFIG and run the deliberate test bugs "
                         "in the same pool, each after its test passed unmutated")
    ap.add_argument("--no-python", action="store_true",
                    help="leave out the pure-Python tests")
    ap.add_argument("--save-durations", action="store_true",
                    help="also write this run's test durations into dv/tests/top/"
                         "durations.json, the order of a fresh clone's runs")
    return ap.parse_args(argv)


class Run:
    """The state of one run: its builds, its simulations and their results."""

    def __init__(self, args, known):
        self.args = args
        self.known = known
        self.t_start = time.monotonic()
        self.configs = args.config or shipped_configs()
        self.cov_configs = (set() if args.coverage is None else
                            set(args.coverage) if args.coverage else set(self.configs))
        self.tests = top_tests()
        self.selected = args.test or list(self.tests)
        self.cases = [f"{c}::{t}" for c in self.configs for t in self.selected]
        self.seeds = {case: (args.seed if args.seed is not None else
                             self.tests[case.split("::")[1]]) for case in self.cases}
        self.jobs = max(1, args.jobs)
        self.pool = SimPool(self.jobs)
        self.waiting = {}      # future -> (kind, what)
        self.done = {}         # case -> result of run_case / run_unit_case
        self.unit = unit_cases() if args.unit else []   # PoolCase objects of the run
        self.build_err = {}
        self.mut = None        # MutantRun when --mutants

    def start_builds(self, builders):
        for c in self.configs:
            fut = builders.submit(build, c, c in self.cov_configs)
            self.waiting[fut] = ("build-top", c)
        for bench, key in self.unit_builds():
            fut = builders.submit(bench.build, key)
            self.waiting[fut] = ("build-unit", (bench, key))
        if self.mut is not None:
            fut = builders.submit(self.mut.build)
            self.waiting[fut] = ("build-mut", None)

    def unit_builds(self):
        """(bench, parameter-set key) of every unit build the run needs, in a fixed order."""
        seen = []
        for pc in self.unit:
            if (pc.bench, pc.key) not in seen:
                seen.append((pc.bench, pc.key))
        return seen

    def elapsed(self):
        return time.monotonic() - self.t_start

    def on_build_top(self, fut, config):
        try:
            runner = fut.result()
        except Exception as exc:
            self.build_err[config] = str(exc)
            print(f"BUILD FAILED {config}: {exc}", flush=True)
            return
        print(f"== built {config} ({self.elapsed():.0f} s); running its tests, "
              f"{self.jobs} simulations at a time", flush=True)
        durations = _durations(config)
        for case in [c for c in self.cases if c.startswith(f"{config}::")]:
            fut = self.pool.submit(schedule_priority(durations.get(case)), run_case, runner,
                                   case, self.seeds[case], config in self.cov_configs)
            self.waiting[fut] = ("top", case)

    def on_build_unit(self, fut, bench_key):
        bench, key = bench_key
        mine = [pc for pc in self.unit if pc.bench is bench and pc.key == key]
        try:
            fut.result()
        except Exception as exc:
            self.build_err[f"{bench.prefix}_{key}"] = str(exc)
            print(f"BUILD FAILED {bench.prefix}_{key}: {exc}", flush=True)
            for pc in mine:
                self.done[pc.name] = {"result": "fail", "metrics": [], "secs": 0.0,
                                      "why": str(exc), "items": [f"build failed: {exc}"]}
            return
        print(f"== built {bench.prefix}_{key} ({self.elapsed():.0f} s)", flush=True)
        for pc in mine:
            fut = self.pool.submit(schedule_priority(None), run_unit_case, pc)
            self.waiting[fut] = ("unit", pc.name)

    def on_sim(self, fut, case):
        try:
            res = fut.result()
        except Exception as exc:     # a fault of this script: the case fails
            res = {"result": "fail", "metrics": [], "why": f"runner: {exc!r}",
                   "items": [f"runner: {exc!r}"], "secs": 0.0}
        self.done[case] = res
        seed = f" seed {self.seeds[case]}" if case in self.seeds else ""
        print(f"{'PASS' if res['result'] == 'pass' else 'FAIL'}  {case}{seed} "
              f"({res['secs']:.0f} s)", flush=True)
        if res["result"] != "pass":
            print(f"  {res['why']}", flush=True)
        if self.mut is not None:
            self.submit_all(self.mut.on_top_result(case, res))

    def submit_all(self, jobs):
        for prio, fn, args, tag in jobs:
            self.waiting[self.pool.submit(prio, fn, *args)] = tag

    def loop(self):
        handlers = {"build-top": self.on_build_top, "build-unit": self.on_build_unit,
                    "top": self.on_sim, "unit": self.on_sim}
        while self.waiting:
            finished, _ = wait(list(self.waiting), return_when=FIRST_COMPLETED)
            for fut in finished:
                kind, what = self.waiting.pop(fut)
                if kind == "build-mut":
                    self.submit_all(self.mut.on_built(fut))
                elif kind == "mut":
                    self.mut.on_row_result(what, fut)
                else:
                    handlers[kind](fut, what)

    def verdict(self):
        """(status, report lines) of every simulation of the run."""
        lines = []
        status = 0
        if not self.cases:
            return 1, ["FAIL: no test ran"]
        names = self.cases + [pc.name for pc in self.unit]
        for case in names:
            res = self.done.get(case, {"result": "fail", "metrics": [], "why": "not run",
                                       "items": ["not run"]})
            st, line = judge(case, res, self.known)
            status |= st
            lines.append(line)
        # A listed test of a configuration or bench this run covered that it did not run
        # (a stale line: the test is gone or renamed) fails; with --test only the tests named.
        scope_configs = set(self.configs) if self.args.test is None else set()
        units = {pc.name.split("::")[0] for pc in self.unit}
        in_scope = (lambda issue: issue.kind in ("fails", "misses") and
                    issue.key.split("::")[0] in scope_configs | units)
        for st, line in known_issues.check_unseen(self.known, set(names), in_scope):
            status |= st
            lines.append(line)
        return status, lines


def main(argv=None):
    args = parse_args(argv)
    try:
        known = known_issues.read()
    except known_issues.KnownIssueError as exc:
        print(f"FAIL: {exc}")
        return 1
    tests = top_tests()
    if args.list:
        for name, seed in tests.items():
            print(f"{name} (seed {seed})")
        return 0
    for name in args.test or []:
        if name not in tests:
            print(f"FAIL: no test {name!r} (tests: {', '.join(tests)})")
            return 1
    for c in args.config or shipped_configs():
        config_args(c)
    SIM_DIR.mkdir(parents=True, exist_ok=True)
    run = Run(args, known)
    if not run.cases:
        print("FAIL: zero tests selected")
        return 1
    if args.mutants:
        from dv.mutants.run_mutants import MutantRun
        try:
            run.mut = MutantRun(args.mutants, run)
        except (ValueError, RuntimeError) as exc:
            print(f"FAIL: mutants: {exc}")
            return 1
    py = None if args.no_python else _start_python_tests()
    n_builds = len(run.configs) + len(run.unit_builds()) + (1 if run.mut else 0)
    with ThreadPoolExecutor(max_workers=n_builds) as builders:
        run.start_builds(builders)
        run.loop()
    run.pool.close()
    for config in run.configs:
        if config not in run.build_err:
            _save_durations(config, run.done, args.save_durations)
    status, report = run.verdict()
    if py is not None:
        py_proc, py_fh, py_log = py
        py_rc = py_proc.wait()
        py_fh.close()
        print("\n== pure-Python tests (dv/tests/selftest, model, litmus): "
              f"{'passed' if py_rc == 0 else 'FAILED'}; log {py_log.relative_to(ROOT)}")
        if py_rc != 0:
            print(_tail(py_log, 60))
            status = 1
    print("\n== summary")
    for what, err in run.build_err.items():
        print(f"FAIL  build of {what}: every test of it fails")
        status = 1
    for line in report:
        print(line)
    if run.mut is not None:
        status |= run.mut.finish()
    for case in run.cases + [pc.name for pc in run.unit]:
        for m in run.done.get(case, {"metrics": []})["metrics"]:
            print(m)
    from dv.tests.top.ehn_fault_totals import campaign_totals
    totals = campaign_totals({c: run.done.get(c, {"metrics": []})["metrics"]
                              for c in run.cases}, "+".join(run.configs))
    for m in totals:
        print(m)
    if totals:
        print("NOTICE: the campaign totals above are not judged here: each kind's test is "
              "(its known-issue line, if any, names its failure)")
    print(f"run.py wall-clock time {run.elapsed():.0f} s for {len(run.done)} simulations, "
          f"{run.jobs} at a time, configurations {' '.join(run.configs)}"
          f"{', unit benches' if args.unit else ''}"
          f"{', mutants of ' + args.mutants if args.mutants else ''}")
    return status


if __name__ == "__main__":
    sys.exit(main())
