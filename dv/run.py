#!/usr/bin/env python3
"""Ermine-HN top-level test runner (cocotb + pyuvm on Verilator).

  build/venv/bin/python dv/run.py [--config NAME]... [--test NAME]... [--seed N] [--jobs N]
                                  [--list] [--coverage [CONFIG ...]]

With no --config every shipped configuration runs (rtl/top/configs/*.f). Each
configuration's simulator is built once, in build/sim/<config>/, from rtl/ehn_top.f,
rtl/common/common_sim.f, dv/assertions/assertions.f (when present; a file it lists that is
missing fails the build) and the wrapper dv/tb/ehn_tb.v, with --assert, --x-assign unique
and --x-initial unique; the configurations build at the same time. Every test then runs
against its configuration's build in its own simulation process, with
+verilator+rand+reset+2 and its fixed seed (SEED = N in the test file; --seed N overrides it
for the tests selected). The simulations run in parallel, --jobs at a time (default
os.cpu_count()), longest first by the durations of the last run (build/sim/<config>/
durations.json). The pure-Python tests in dv/tests/selftest, dv/tests/model and
dv/tests/litmus run under pytest in one more process beside them.

A test is a file dv/tests/top/test_<name>.py; its name in reports is <config>::<name>.
Known failures: lines "- test `<config>::<name>`: <reason>" under the heading
"## Known issues" of README.md. A listed test that fails is reported as known and does not
fail the run; a listed test that passes prints a notice; any other failure, a build error,
a crash, a missing results file, a failing pure-Python test or zero tests run makes the exit
status non-zero. Every METRIC line a test emits is printed at the end, one per line, and so
is the run's wall-clock time.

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
import json
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TOP_TESTS = ROOT / "dv" / "tests" / "top"
# Pure-Python tests: runner and agent self-tests, the reference model's tests, the litmus
# parser, enumerator and runner.
PY_TESTS = [ROOT / "dv" / "tests" / d for d in ("selftest", "model", "litmus")]
CONFIG_DIR = ROOT / "rtl" / "top" / "configs"
SIM_DIR = ROOT / "build" / "sim"
HDL_TOP = "ehn_tb"
WRAPPER = ROOT / "dv" / "tb" / "ehn_tb.v"
RTL_F = ROOT / "rtl" / "ehn_top.f"
SIM_F = ROOT / "rtl" / "common" / "common_sim.f"
ASSERT_F = ROOT / "dv" / "assertions" / "assertions.f"
KNOWN_RE = re.compile(r"^- test `([\w.-]+)::(\w+)`: (.+)$")
SEED_RE = re.compile(r"^SEED = (\d+)\s*$", re.M)
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O3",
              "-Wno-fatal"]
# C++ optimisation, passed to the generated Makefile: -O2 for the per-cycle code, -O0 for
# Verilator's "slow" files (constructors, initial values, the coverage set-up), which run once
# and whose -O2 compile took most of a build's time (a coverage build's set-up is one large
# function per module).
MAKE_OPT = "-- OPT_FAST=-O2 OPT_SLOW=-O0"
# A compiler cache for the simulator builds, where the machine has ccache: kept in the build
# folder (CCACHE_DIR in the environment names another), so that a rebuild of unchanged C++
# (the same RTL and testbench) compiles nothing.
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
# File lists, configurations, tests, known issues (plain functions: the self-tests use them)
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


def parse_known_issues(text):
    """{'config::test': reason} from the README's '## Known issues' section."""
    known = {}
    inside = False
    for line in text.splitlines():
        if line.startswith("## "):
            inside = line.strip() == "## Known issues"
            continue
        if inside:
            m = KNOWN_RE.match(line.strip())
            if m:
                known[f"{m.group(1)}::{m.group(2)}"] = m.group(3)
    return known


def read_known_issues():
    # EHN_README names another file in the same format (used to try the runner's handling)
    readme = Path(os.environ.get("EHN_README", ROOT / "README.md"))
    return parse_known_issues(readme.read_text()) if readme.is_file() else {}


def verdict(results, known):
    """results: {case: 'pass'|'fail'}. -> (exit status, report lines)."""
    lines = []
    status = 0
    if not results:
        return 1, ["FAIL: no test ran"]
    for case in sorted(results):
        res = results[case]
        if res == "pass":
            if case in known:
                lines.append(f"NOTICE: {case} passes but is listed as a known issue "
                             f"({known[case]}): remove its line from README.md")
            else:
                lines.append(f"PASS  {case}")
        elif case in known:
            lines.append(f"KNOWN {case}: {known[case]}")
        else:
            lines.append(f"FAIL  {case}")
            status = 1
    return status, lines


def results_of(xml_path):
    """(tests, failures, first failure message) of a cocotb results file."""
    tree = ET.parse(xml_path)
    tests = fails = 0
    msg = ""
    for tc in tree.iter("testcase"):
        tests += 1
        bad = tc.find("failure")
        if bad is None:
            bad = tc.find("error")
        if bad is not None:
            fails += 1
            if not msg:
                msg = (bad.get("message") or "") + "\n" + (bad.text or "")
    return tests, fails, msg


def schedule(cases, durations):
    """Cases longest first by their last recorded duration (unknown ones first of all)."""
    return sorted(cases, key=lambda c: -durations.get(c, float("inf")))


# ---------------------------------------------------------------------------
# Build and run
# ---------------------------------------------------------------------------
def build(config, coverage=False):
    """Build one configuration's simulator in build/sim/<config>/; raises on a build error."""
    from cocotb_tools.runner import get_runner

    build_dir = SIM_DIR / config
    build_dir.mkdir(parents=True, exist_ok=True)
    srcs, incs = read_filelist(RTL_F)
    s2, i2 = read_filelist(SIM_F)
    srcs += [s for s in s2 if s not in srcs]
    incs += i2
    if ASSERT_F.is_file():
        s3, i3 = read_filelist(ASSERT_F)
        srcs += [s for s in s3 if s not in srcs]
        incs += i3
    else:
        print(f"NOTICE: {ASSERT_F.relative_to(ROOT)} is absent: this build has no bound "
              f"protocol checkers", flush=True)
    if coverage:
        if not COVER_SV.is_file():
            raise RuntimeError(f"coverage build of {config}: {COVER_SV} is missing")
        srcs.append(str(COVER_SV))
    srcs.append(str(WRAPPER))
    runner = get_runner("verilator")
    os.environ["MAKEFLAGS"] = MAKE_OPT
    cov_args = COVERAGE_ARGS if coverage else []
    flags = build_dir / "build_flags.txt"
    if flags.exists():
        flags.unlink()
    try:
        runner.build(sources=srcs, includes=sorted(set(incs)), hdl_toplevel=HDL_TOP,
                     build_args=BUILD_ARGS + cov_args +
                     ["-f", str(CONFIG_DIR / f"{config}.f")],
                     build_dir=build_dir, timescale=("1ns", "1ps"),
                     log_file=build_dir / "build.log")
    except BaseException as exc:  # SystemExit from the runner, CalledProcessError, ...
        raise RuntimeError(f"build of {config} failed: {exc!r}; see "
                           f"build/sim/{config}/build.log\n{_tail(build_dir / 'build.log')}")
    for ln in (build_dir / "build.log").read_text(errors="replace").splitlines():
        if ln.startswith("%Warning"):
            print(f"WARNING (build {config}): {ln}", flush=True)
    flags.write_text(" ".join(BUILD_ARGS + cov_args) + "\n")
    return runner


def run_case(runner, case, seed, coverage=False):
    """One test in its own simulation: {'result', 'metrics', 'why', 'secs'}.

    `runner` is the configuration's built runner. Each call runs a shallow copy of it (the
    runner keeps per-run state in its attributes, and test() needs what build() left), so
    that calls from several threads share none; the simulator is a child process.
    """
    config, name = case.split("::")
    build_dir = SIM_DIR / config
    test_dir = build_dir / name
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
            plusargs=PLUSARGS + [f"+verilator+seed+{seed}"] + cov_plus,
            extra_env={"EHN_CONFIG": config, "EHN_METRICS_FILE": str(metrics_file),
                       "EHN_SEED": str(seed), "PYTHONPATH": str(ROOT)},
            log_file=log)
    except SystemExit as exc:
        exit_code = exc.code or 1
    except Exception as exc:     # the simulator or the runner stopped with an error
        exit_code = f"{exc!r}"
    secs = time.monotonic() - t0
    metrics = metrics_file.read_text().splitlines() if metrics_file.exists() else []
    out = {"result": "fail", "metrics": metrics, "why": "", "secs": secs}
    if not xml.exists():
        out["why"] = (f"no results file, simulator exit {exit_code}; log {log}\n"
                      f"{_tail(log)}")
        return out
    tests, fails, msg = results_of(xml)
    if tests == 0 or fails or exit_code:
        why = "zero tests ran" if tests == 0 else (msg.strip()[:3000] or
                                                    f"simulator exit {exit_code}")
        out["why"] = f"{why}\nlog {log}"
        return out
    if coverage and not cov_dat.is_file():
        out["why"] = f"coverage build, but the run wrote no {cov_dat}\nlog {log}"
        return out
    out["result"] = "pass"
    return out


def _tail(path, n=40):
    try:
        return "\n".join(Path(path).read_text(errors="replace").splitlines()[-n:])
    except OSError:
        return ""


def _durations(config):
    path = SIM_DIR / config / "durations.json"
    try:
        return {f"{config}::{k}": v for k, v in json.loads(path.read_text()).items()}
    except (OSError, ValueError):
        return {}


def _save_durations(config, done):
    path = SIM_DIR / config / "durations.json"
    old = {k.split("::")[1]: v for k, v in _durations(config).items()}
    old.update({c.split("::")[1]: r["secs"] for c, r in done.items()
                if c.startswith(f"{config}::")})
    path.write_text(json.dumps(old, indent=1, sort_keys=True) + "\n")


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
def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", action="append", help="configuration (repeatable)")
    ap.add_argument("--test", action="append", help="test name (repeatable)")
    ap.add_argument("--seed", type=int, help="seed for the selected tests")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                    help="simulations at a time (default: os.cpu_count())")
    ap.add_argument("--list", action="store_true", help="list the tests and exit")
    ap.add_argument("--coverage", nargs="*", metavar="CONFIG", default=None,
                    help="build with line, branch and cover-property coverage (the named "
                         "configurations, or every selected one when none is named); each "
                         "run writes build/sim/<config>/<test>/coverage.dat")
    args = ap.parse_args(argv)
    t_start = time.monotonic()
    configs = args.config or shipped_configs()
    if args.coverage is None:
        cov_configs = set()
    else:
        cov_configs = set(args.coverage) if args.coverage else set(configs)
    tests = top_tests()
    if args.list:
        for name, seed in tests.items():
            print(f"{name} (seed {seed})")
        return 0
    for name in args.test or []:
        if name not in tests:
            print(f"FAIL: no test {name!r} (tests: {', '.join(tests)})")
            return 1
    for c in configs:
        config_args(c)
    selected = args.test or list(tests)
    cases = [f"{c}::{t}" for c in configs for t in selected]
    if not cases:
        print("FAIL: zero tests selected")
        return 1
    seeds = {case: (args.seed if args.seed is not None else tests[case.split("::")[1]])
             for case in cases}
    jobs = max(1, args.jobs)
    # the runner passes sys.path to each simulation as its PYTHONPATH: the test modules are
    # imported as dv.tests.top.test_<name>
    if str(ROOT) not in sys.path:
        sys.path.insert(0, str(ROOT))
    SIM_DIR.mkdir(parents=True, exist_ok=True)
    py_proc, py_fh, py_log = _start_python_tests()
    done = {}
    build_err = {}
    with ThreadPoolExecutor(max_workers=len(configs)) as builders, \
            ThreadPoolExecutor(max_workers=jobs) as sims:
        pending = {builders.submit(build, c, c in cov_configs): c for c in configs}
        running = {}
        for fut in as_completed(pending):
            config = pending[fut]
            try:
                runner = fut.result()
            except Exception as exc:
                build_err[config] = str(exc)
                print(f"BUILD FAILED {config}: {exc}", flush=True)
                continue
            print(f"== built {config} ({time.monotonic() - t_start:.0f} s); running its "
                  f"tests, {jobs} at a time", flush=True)
            mine = [c for c in cases if c.startswith(f"{config}::")]
            for case in schedule(mine, _durations(config)):
                running[sims.submit(run_case, runner, case, seeds[case],
                                    config in cov_configs)] = case
        for fut in as_completed(running):
            case = running[fut]
            try:
                res = fut.result()
            except Exception as exc:     # a fault of this script: the case fails
                res = {"result": "fail", "metrics": [], "why": f"runner: {exc!r}",
                       "secs": 0.0}
            done[case] = res
            print(f"{'PASS' if res['result'] == 'pass' else 'FAIL'}  {case} seed "
                  f"{seeds[case]} ({res['secs']:.0f} s)", flush=True)
            if res["result"] != "pass":
                print(f"  {res['why']}", flush=True)
    for config in configs:
        if config not in build_err:
            _save_durations(config, done)
    py_rc = py_proc.wait()
    py_fh.close()
    results = {case: done.get(case, {"result": "fail"})["result"] for case in cases}
    status, report = verdict(results, read_known_issues())
    print("\n== pure-Python tests (dv/tests/selftest, model, litmus): "
          f"{'passed' if py_rc == 0 else 'FAILED'}; log {py_log.relative_to(ROOT)}")
    if py_rc != 0:
        print(_tail(py_log, 60))
        status = 1
    print("\n== summary")
    for config, err in build_err.items():
        print(f"FAIL  build of {config}: every test of it fails")
    for line in report:
        print(line)
    for case in cases:
        for m in done.get(case, {"metrics": []})["metrics"]:
            print(m)
    from dv.tests.top.ehn_fault_totals import campaign_totals
    for m in campaign_totals({c: done.get(c, {"metrics": []})["metrics"] for c in cases}):
        print(m)
    print(f"run.py wall-clock time {time.monotonic() - t_start:.0f} s for {len(cases)} "
          f"simulations, {jobs} at a time, configurations {' '.join(configs)}")
    return status


if __name__ == "__main__":
    sys.exit(main())
