"""Snoop-filter unit tests: pytest entry.

Builds ehn_sf with Verilator through cocotb_tools.runner once per parameter set (edge-pair and
soc-cluster shapes, below) in build/sim/unit_sf_<n>/, from rtl/snoop_filter/snoop_filter.f,
rtl/common/common.f, rtl/common/common_sim.f (the RAM macro models) and
dv/assertions/common/common_chk.f, with include folder rtl/include, --assert, random initial
state (--x-assign unique --x-initial unique) and --public-flat-rw (the ECC tests reach the bank
RAMs through the simulator's hierarchy). Every cocotb test module tb_sf_*.py in this folder then
runs against each build, in its own simulation, with +verilator+rand+reset+2 and the test's fixed
seed (SEED = N in the file). A test fails here when its results file is missing, holds no test,
or holds a failure. METRIC lines a test prints are repeated in the pytest output.

  cd /work/main && build/venv/bin/python -m pytest -q dv/tests/unit/snoop_filter
"""

import os
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
SIM_DIR = ROOT / "build" / "sim"
FILELISTS = [
    ROOT / "rtl" / "snoop_filter" / "snoop_filter.f",
    ROOT / "rtl" / "common" / "common.f",
    ROOT / "rtl" / "common" / "common_sim.f",
    ROOT / "dv" / "assertions" / "common" / "common_chk.f",
]
INCLUDES = [ROOT / "rtl" / "include"]
HDL_TOP = "ehn_sf"
SEED_RE = re.compile(r"^SEED = (\d+)\s*$", re.M)
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "--public-flat-rw",
              "-O3", "-CFLAGS", "-O2", "-Wno-fatal"]
# -Wno-fatal: a default Verilator warning in any compiled file would otherwise stop the build
# and with it every test; the lint target fails on warnings, and each one is printed here.
PLUSARGS = ["+verilator+rand+reset+2"]

# Parameter sets: 1 = edge-pair shape, 2 = soc-cluster shape (doc/units/snoop_filter.rst,
# Configuration).
PARAM_SETS = {
    1: {"N_CCP": 2, "SF_SETS": 64, "SF_WAYS": 4, "PA_W": 40, "SIDE_W": 21},
    2: {"N_CCP": 8, "SF_SETS": 2048, "SF_WAYS": 16, "PA_W": 40, "SIDE_W": 24},
}

# The runner passes its own sys.path to the simulation as PYTHONPATH: the test modules and
# their helpers are found through it.
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

TESTS = sorted(p.stem for p in HERE.glob("tb_sf_*.py"))


def read_filelist(path):
    """Flatten a .f file into source paths (repository-relative lines, // comments)."""
    if not path.is_file():
        raise FileNotFoundError(f"file list {path} is missing")
    out = []
    for line in path.read_text().splitlines():
        text = line.split("//")[0].strip()
        if not text:
            continue
        if text.startswith("-f "):
            out += read_filelist(ROOT / text[3:].strip())
        elif text.startswith("-"):
            raise ValueError(f"{path}: option {text!r} is not a source or -f")
        else:
            src = ROOT / text
            if not src.is_file():
                raise FileNotFoundError(f"{path}: {text} is missing")
            out.append(str(src))
    return out


_BUILT = {}


def build(n):
    """Build parameter set n once per session; a build error fails every test of the set."""
    if n in _BUILT:
        if isinstance(_BUILT[n], Exception):
            raise _BUILT[n]
        return _BUILT[n]
    from cocotb_tools.runner import get_runner

    build_dir = SIM_DIR / f"unit_sf_{n}"
    try:
        build_dir.mkdir(parents=True, exist_ok=True)
        srcs = []
        for fl in FILELISTS:
            srcs += [s for s in read_filelist(fl) if s not in srcs]
        runner = get_runner("verilator")
        runner.build(sources=srcs, includes=[str(i) for i in INCLUDES], hdl_toplevel=HDL_TOP,
                     parameters=PARAM_SETS[n], build_args=BUILD_ARGS, build_dir=build_dir,
                     timescale=("1ns", "1ps"), log_file=build_dir / "build.log")
        for ln in (build_dir / "build.log").read_text(errors="replace").splitlines():
            if ln.startswith("%Warning"):
                print(f"WARNING (build unit_sf_{n}): {ln}", flush=True)
    except BaseException as exc:
        err = RuntimeError(f"build of unit_sf_{n} failed: {exc!r}; see {build_dir}/build.log")
        _BUILT[n] = err
        raise err from None
    _BUILT[n] = (runner, build_dir)
    return _BUILT[n]


def results_of(xml_path):
    """(tests, failures, first failure message) of a cocotb results file."""
    tests = fails = 0
    msg = ""
    for tc in ET.parse(xml_path).iter("testcase"):
        tests += 1
        bad = tc.find("failure")
        if bad is None:
            bad = tc.find("error")
        if bad is not None:
            fails += 1
            if not msg:
                msg = (bad.get("message") or "") + "\n" + (bad.text or "")
    return tests, fails, msg


def seed_of(name):
    m = SEED_RE.search((HERE / f"{name}.py").read_text())
    if not m:
        raise ValueError(f"{name}.py has no 'SEED = N' line")
    return int(m.group(1))


@pytest.mark.parametrize("n", sorted(PARAM_SETS))
@pytest.mark.parametrize("name", TESTS)
def test_sf(n, name):
    runner, build_dir = build(n)
    seed = seed_of(name)
    test_dir = build_dir / name
    test_dir.mkdir(parents=True, exist_ok=True)
    xml = test_dir / "results.xml"
    metrics_file = test_dir / "metrics.txt"
    log = test_dir / "sim.log"
    for f in (xml, metrics_file):
        if f.exists():
            f.unlink()
    params = ",".join(f"{k}={v}" for k, v in PARAM_SETS[n].items())
    saved = os.environ.pop("PYTEST_CURRENT_TEST", None)
    sim_error = ""
    try:
        runner.test(test_module=name, hdl_toplevel=HDL_TOP, build_dir=build_dir,
                    test_dir=test_dir, results_xml=str(xml), seed=seed,
                    plusargs=PLUSARGS + [f"+verilator+seed+{seed}"],
                    extra_env={"EHN_SF_PARAMS": params, "EHN_METRICS_FILE": str(metrics_file),
                               "PYTHONPATH": str(HERE)},
                    log_file=log)
    except SystemExit as exc:
        sim_error = f"runner exit {exc.code}"
    except RuntimeError as exc:  # the simulator exited non-zero
        sim_error = f"simulator: {exc}"
    finally:
        if saved is not None:
            os.environ["PYTEST_CURRENT_TEST"] = saved
    if metrics_file.exists():
        for m in metrics_file.read_text().splitlines():
            # The METRIC line stands alone on its line; the line before names its source.
            print(f"\nunit_sf_{n} ({params}) {name}:\n{m}", flush=True)
    assert xml.exists(), f"{name} (set {n}, seed {seed}): no results file ({sim_error}); {log}"
    tests, fails, msg = results_of(xml)
    assert tests > 0, f"{name} (set {n}, seed {seed}): no test ran; {log}"
    assert fails == 0, f"{name} (set {n}, seed {seed}) failed: {msg.strip()[:3000]}\nlog: {log}"
    assert not sim_error, f"{name} (set {n}, seed {seed}): {sim_error}; {log}"
