#!/usr/bin/env python3
"""Ermine-HN top-level test runner (cocotb + pyuvm on Verilator, under pytest).

  build/venv/bin/python dv/run.py [--config NAME]... [--test NAME]... [--seed N] [--list]

With no --config every shipped configuration runs (rtl/top/configs/*.f). Each
configuration's simulator is built once, in build/sim/<config>/, from rtl/ehn_top.f,
rtl/common/common_sim.f, dv/assertions/assertions.f (when present; a file it lists that is
missing fails the build) and the wrapper dv/tb/ehn_tb.v, with --assert, --x-assign unique
and --x-initial unique; every test then runs against that build in its own simulation,
with +verilator+rand+reset+2 and its fixed seed (SEED = N in the test file; --seed N
overrides it for the tests selected). The pure-Python tests in dv/tests/selftest, dv/tests/model
and dv/tests/litmus run in the same pytest session.

A test is a file dv/tests/top/test_<name>.py; its name in reports is <config>::<name>.
Known failures: lines "- test `<config>::<name>`: <reason>" under the heading
"## Known issues" of README.md. A listed test that fails is reported as known and does not
fail the run; a listed test that passes prints a notice; any other failure, a build error,
a crash, a missing results file or zero tests run makes the exit status non-zero.
Every METRIC line a test emits is printed at the end, one per line.
"""

import argparse
import json
import os
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TOP_TESTS = ROOT / "dv" / "tests" / "top"
# Pure-Python tests run in the same pytest session: runner and agent self-tests, the
# reference model's tests, the litmus parser, enumerator and runner.
PY_TESTS = [ROOT / "dv" / "tests" / d for d in ("selftest", "model", "litmus")]
CONFIG_DIR = ROOT / "rtl" / "top" / "configs"
SIM_DIR = ROOT / "build" / "sim"
# One results summary per invocation, so that runs of different configurations can go on
# at the same time (main() names it; run_case() appends to it).
SUMMARY = SIM_DIR / "summary.jsonl"
HDL_TOP = "ehn_tb"
WRAPPER = ROOT / "dv" / "tb" / "ehn_tb.v"
RTL_F = ROOT / "rtl" / "ehn_top.f"
SIM_F = ROOT / "rtl" / "common" / "common_sim.f"
ASSERT_F = ROOT / "dv" / "assertions" / "assertions.f"
KNOWN_RE = re.compile(r"^- test `([\w.-]+)::(\w+)`: (.+)$")
SEED_RE = re.compile(r"^SEED = (\d+)\s*$", re.M)
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O3",
              "-CFLAGS", "-O2", "-Wno-fatal"]
# -Wno-fatal: without it any of Verilator's default warnings (WIDTH and the like) in any
# compiled file, design or checker, stops the simulation build and with it every test.
# Warnings are the lint target's to fail on; here each one is printed after the build
# (WARNING lines below), never dropped.
PLUSARGS = ["+verilator+rand+reset+2"]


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
    lines = path.read_text().splitlines()
    i = 0
    while i < len(lines):
        text = lines[i].split("//")[0].strip()
        i += 1
        if not text:
            continue
        if text.startswith("-f "):
            sub = root / text[3:].strip()
            s, n = read_filelist(sub, root, seen)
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


# ---------------------------------------------------------------------------
# pytest side: one test per (configuration, test)
# ---------------------------------------------------------------------------
class SimFailure(Exception):
    """A top-level test failed in simulation (the only failure a known issue tolerates)."""


_BUILT = {}


def _build(config):
    if config in _BUILT:
        if isinstance(_BUILT[config], Exception):
            raise _BUILT[config]
        return _BUILT[config]
    from cocotb_tools.runner import get_runner

    try:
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
        srcs.append(str(WRAPPER))
        runner = get_runner("verilator")
        runner.build(sources=srcs, includes=sorted(set(incs)), hdl_toplevel=HDL_TOP,
                     build_args=BUILD_ARGS + ["-f", str(CONFIG_DIR / f"{config}.f")],
                     build_dir=build_dir,
                     timescale=("1ns", "1ps"), log_file=build_dir / "build.log")
        warnings = [ln for ln in (build_dir / "build.log").read_text(errors="replace")
                    .splitlines() if ln.startswith("%Warning")]
        for ln in warnings:
            print(f"WARNING (build {config}): {ln}", flush=True)
    except BaseException as exc:  # a build error fails every test of the configuration
        err = RuntimeError(f"build of {config} failed: {exc!r}; see "
                           f"build/sim/{config}/build.log")
        _BUILT[config] = err
        raise err from None
    _BUILT[config] = (runner, build_dir)
    return _BUILT[config]


def _summary_path():
    return Path(os.environ.get("EHN_SUMMARY", str(SUMMARY)))


def _record(case, result, seed, metrics):
    with open(_summary_path(), "a") as fh:
        fh.write(json.dumps({"case": case, "result": result, "seed": seed,
                             "metrics": metrics}) + "\n")


def run_case(case, seed):
    config, name = case.split("::")
    runner, build_dir = _build(config)
    test_dir = build_dir / name
    test_dir.mkdir(parents=True, exist_ok=True)
    xml = test_dir / "results.xml"
    metrics_file = test_dir / "metrics.txt"
    log = test_dir / "sim.log"
    for f in (xml, metrics_file):
        if f.exists():
            f.unlink()
    print(f"\n== {case} seed {seed}", flush=True)
    saved = os.environ.pop("PYTEST_CURRENT_TEST", None)
    exit_code = 0
    try:
        runner.test(test_module=f"dv.tests.top.test_{name}", hdl_toplevel=HDL_TOP,
                    build_dir=build_dir, test_dir=test_dir, results_xml=str(xml), seed=seed,
                    plusargs=PLUSARGS + [f"+verilator+seed+{seed}"],
                    extra_env={"EHN_CONFIG": config, "EHN_METRICS_FILE": str(metrics_file),
                               "EHN_SEED": str(seed), "PYTHONPATH": str(ROOT)},
                    log_file=log)
    except SystemExit as exc:
        exit_code = exc.code or 1
    except RuntimeError as exc:     # the simulator exited non-zero (e.g. an HDL $stop)
        print(f"simulator: {exc}", flush=True)
        exit_code = 1
    finally:
        if saved is not None:
            os.environ["PYTEST_CURRENT_TEST"] = saved
    metrics = metrics_file.read_text().splitlines() if metrics_file.exists() else []
    for m in metrics:
        print(m, flush=True)
    if not xml.exists():
        _record(case, "fail", seed, metrics)
        raise SimFailure(f"{case} (seed {seed}): no results file, simulator exit {exit_code}; "
                         f"log {log}\n{_tail(log)}")
    tests, fails, msg = results_of(xml)
    if tests == 0 or fails or exit_code:
        _record(case, "fail", seed, metrics)
        why = "zero tests ran" if tests == 0 else msg.strip()[:3000]
        raise SimFailure(f"{case} (seed {seed}) failed: {why}\nlog {log}")
    _record(case, "pass", seed, metrics)


def _tail(path, n=40):
    try:
        return "\n".join(Path(path).read_text(errors="replace").splitlines()[-n:])
    except OSError:
        return ""


def _cases():
    raw = os.environ.get("EHN_RUN_CASES", "")
    seeds = json.loads(os.environ.get("EHN_RUN_SEEDS", "{}"))
    return [(c, seeds[c]) for c in raw.split(",") if c]


def pytest_generate_tests(metafunc):
    if "case" in metafunc.fixturenames:
        import pytest

        known = read_known_issues()
        params = []
        for case, seed in _cases():
            marks = []
            if case in known:
                marks.append(pytest.mark.xfail(raises=SimFailure, strict=False,
                                               reason=known[case]))
            params.append(pytest.param(case, seed, id=case, marks=marks))
        metafunc.parametrize("case,seed", params)


def test_top(case, seed):
    run_case(case, seed)


# ---------------------------------------------------------------------------
# Command line
# ---------------------------------------------------------------------------
def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", action="append", help="configuration (repeatable)")
    ap.add_argument("--test", action="append", help="test name (repeatable)")
    ap.add_argument("--seed", type=int, help="seed for the selected tests")
    ap.add_argument("--list", action="store_true", help="list the tests and exit")
    args = ap.parse_args(argv)
    configs = args.config or shipped_configs()
    tests = top_tests()
    if args.list:
        for name, seed in tests.items():
            print(f"{name} (seed {seed})")
        return 0
    for name in args.test or []:
        if name not in tests:
            print(f"FAIL: no test {name!r} (tests: {', '.join(tests)})")
            return 1
    selected = args.test or list(tests)
    cases = [f"{c}::{t}" for c in configs for t in selected]
    for c in configs:
        config_args(c)
    seeds = {case: (args.seed if args.seed is not None else tests[case.split("::")[1]])
             for case in cases}
    if not cases:
        print("FAIL: zero tests selected")
        return 1
    SIM_DIR.mkdir(parents=True, exist_ok=True)
    summary = SIM_DIR / f"summary-{'-'.join(configs)}-{os.getpid()}.jsonl"
    os.environ["EHN_SUMMARY"] = str(summary)
    if summary.exists():
        summary.unlink()
    os.environ["EHN_RUN_CASES"] = ",".join(cases)
    os.environ["EHN_RUN_SEEDS"] = json.dumps(seeds)
    sys.path.insert(0, str(ROOT))
    import pytest

    args = [str(Path(__file__).resolve())] + [str(d) for d in PY_TESTS]
    rc = pytest.main(args + ["-v", "-rfEXx", "-p", "no:cacheprovider", f"--rootdir={ROOT}",
                             "-W", "ignore::DeprecationWarning"])
    results, metrics = {}, []
    if summary.exists():
        for line in summary.read_text().splitlines():
            rec = json.loads(line)
            results[rec["case"]] = rec["result"]
            metrics += rec["metrics"]
    for case in cases:
        results.setdefault(case, "fail")   # never ran (build error, crash): a failure
    status, report = verdict(results, read_known_issues())
    print("\n== summary")
    for line in report:
        print(line)
    for m in metrics:
        print(m)
    if rc == 5:
        print("FAIL: pytest collected no tests")
        status = 1
    elif rc not in (0, 1):
        print(f"FAIL: pytest exit status {rc}")
        status = 1
    elif rc == 1 and status == 0:
        # a self-test or an error outside the listed known failures
        status = 1
        print("FAIL: pytest reported failures outside the known issues")
    return status


if __name__ == "__main__":
    sys.exit(main())
