"""Unit testbench of the transaction tracker (ehn_trk) under pytest.

  cd <repo> && build/venv/bin/python -m pytest -q dv/tests/unit/tracker

Builds ehn_trk with Verilator through cocotb_tools.runner once per parameter set (below), in
build/sim/unit_tracker_<TRK_DEPTH>/, from rtl/tracker/tracker.f and rtl/common/common.f with
rtl/include, the checkers of dv/assertions/common/common_chk.f and this folder's
ehn_trk_unit_bind.sv (valid/ready checkers on the tracker's channels), with --assert and random
initial state (--x-assign unique, --x-initial unique, +verilator+rand+reset+2). Each cocotb test
module tb_<name>.py of this folder then runs in its own simulation with the fixed seed written
in it (SEED = N). A test fails when its results file is missing, has no test case, records a
failure, or the simulator exits non-zero (a failed bound assertion stops the simulation).
"""

import json
import os
import re
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
SIM_DIR = ROOT / "build" / "sim"
FILELISTS = ["rtl/tracker/tracker.f", "rtl/common/common.f",
             "dv/assertions/common/common_chk.f"]
BIND = HERE / "ehn_trk_unit_bind.sv"
INCLUDES = [ROOT / "rtl" / "include"]
HDL_TOP = "ehn_trk"
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O3",
              "-CFLAGS", "-O2", "-Wno-fatal"]
# -Wno-fatal: a default Verilator warning in any compiled file would otherwise stop the build of
# every test; the warnings are printed after the build and are the lint target's to fail on.

# Parameter sets: edge-pair's tracker and soc-cluster's tracker (doc/architecture.rst).
CONFIGS = {
    "16": {"TRK_DEPTH": 16, "N_CCP": 2, "N_MEM": 1, "PA_W": 40},
    "128": {"TRK_DEPTH": 128, "N_CCP": 8, "N_MEM": 2, "PA_W": 40},
}
SEED_RE = re.compile(r"^SEED = (\d+)\s*$", re.M)


def read_filelist(path):
    """Sources of a .f file (repository-relative lines, nested -f, +incdir+ skipped)."""
    srcs = []
    for line in (ROOT / path).read_text().splitlines():
        text = line.split("//")[0].strip()
        if not text or text.startswith("+incdir+"):
            continue
        if text.startswith("-f "):
            srcs += read_filelist(text[3:].strip())
            continue
        src = ROOT / text
        if not src.is_file():
            raise FileNotFoundError(f"{path} lists {text}, which is missing")
        srcs.append(str(src))
    return srcs


def unit_tests():
    """{module: seed} of this folder's tb_<name>.py; a file without SEED raises."""
    tests = {}
    for path in sorted(HERE.glob("tb_*.py")):
        m = SEED_RE.search(path.read_text())
        if not m:
            raise ValueError(f"{path} has no line 'SEED = <integer>'")
        tests[path.stem] = int(m.group(1))
    if not tests:
        raise FileNotFoundError(f"no tb_*.py test module in {HERE}")
    return tests


_BUILT = {}


def _build(cfg):
    if cfg in _BUILT:
        if isinstance(_BUILT[cfg], Exception):
            raise _BUILT[cfg]
        return _BUILT[cfg]
    from cocotb_tools.runner import get_runner

    build_dir = SIM_DIR / f"unit_tracker_{cfg}"
    try:
        build_dir.mkdir(parents=True, exist_ok=True)
        srcs = []
        for fl in FILELISTS:
            srcs += [s for s in read_filelist(fl) if s not in srcs]
        srcs.append(str(BIND))
        runner = get_runner("verilator")
        runner.build(sources=srcs, includes=[str(i) for i in INCLUDES], hdl_toplevel=HDL_TOP,
                     parameters=CONFIGS[cfg], build_args=BUILD_ARGS, build_dir=build_dir,
                     timescale=("1ns", "1ps"), log_file=build_dir / "build.log")
        for ln in (build_dir / "build.log").read_text(errors="replace").splitlines():
            if ln.startswith("%Warning"):
                print(f"WARNING (build unit_tracker_{cfg}): {ln}", flush=True)
    except BaseException as exc:  # a build error fails every test of the parameter set
        err = RuntimeError(f"build of unit_tracker_{cfg} failed: {exc!r}; see "
                           f"{build_dir / 'build.log'}")
        _BUILT[cfg] = err
        raise err from None
    _BUILT[cfg] = (runner, build_dir)
    return _BUILT[cfg]


def _results(xml_path):
    tests = fails = 0
    msg = ""
    for tc in ET.parse(xml_path).iter("testcase"):
        tests += 1
        bad = tc.find("failure")
        if bad is None:
            bad = tc.find("error")
        if bad is not None:
            fails += 1
            msg = msg or ((bad.get("message") or "") + "\n" + (bad.text or ""))
    return tests, fails, msg


def _tail(path, n=30):
    try:
        return "\n".join(Path(path).read_text(errors="replace").splitlines()[-n:])
    except OSError:
        return ""


_CASES = [(cfg, mod, seed) for cfg in CONFIGS for mod, seed in unit_tests().items()]


@pytest.mark.parametrize("cfg,module,seed", _CASES,
                         ids=[f"trk{c}-{m}" for c, m, _ in _CASES])
def test_tracker(cfg, module, seed):
    runner, build_dir = _build(cfg)
    test_dir = build_dir / module
    test_dir.mkdir(parents=True, exist_ok=True)
    xml = test_dir / "results.xml"
    if xml.exists():
        xml.unlink()
    log = test_dir / "sim.log"
    env = {
        "PYTHONPATH": os.pathsep.join([str(HERE), str(ROOT)]),
        "TRK_PARAMS": json.dumps(CONFIGS[cfg]),
        "TRK_SEED": str(seed),
    }
    # The runner raises on failures itself only when it sees pytest; the results file is
    # checked here instead, so that every failure path (missing file, crash) is covered.
    saved = os.environ.pop("PYTEST_CURRENT_TEST", None)
    exit_error = None
    try:
        runner.test(test_module=module, hdl_toplevel=HDL_TOP, build_dir=build_dir,
                    test_dir=test_dir, results_xml=str(xml), seed=seed,
                    plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                    extra_env=env, log_file=log)
    except Exception as exc:  # the simulator exited non-zero (a bound assertion's $stop)
        exit_error = exc
    finally:
        if saved is not None:
            os.environ["PYTEST_CURRENT_TEST"] = saved
    if not xml.exists():
        pytest.fail(f"trk{cfg} {module} (seed {seed}): no results file ({exit_error!r}); "
                    f"log {log}\n{_tail(log)}")
    tests, fails, msg = _results(xml)
    if tests == 0 or fails or exit_error is not None:
        why = "zero tests ran" if tests == 0 else (msg.strip()[:4000] or repr(exit_error))
        pytest.fail(f"trk{cfg} {module} (seed {seed}) failed: {why}\nlog {log}\n{_tail(log)}")
