"""Snoop-filter unit tests: pytest entry.

Builds ehn_sf with Verilator through cocotb_tools.runner once per parameter set (edge-pair and
soc-cluster shapes, below) in build/sim/unit_sf_<n>/, from rtl/snoop_filter/snoop_filter.f,
rtl/common/common.f, rtl/common/common_sim.f (the RAM macro models),
dv/assertions/common/common_chk.f and dv/assertions/snoop_filter/sf_chk.f (the store's
checker), with include folder rtl/include, --assert, random initial state (--x-assign unique
--x-initial unique) and --public-flat-rw (the ECC tests reach the bank RAMs through the
simulator's hierarchy). Every cocotb test module tb_sf_*.py in this folder then
runs against each build, in its own simulation, with +verilator+rand+reset+2 and the test's fixed
seed (SEED = N in the file). A test fails here when its results file is missing, holds no test,
holds a failure, or the simulator or runner stopped with an error. METRIC lines a test prints
are repeated in the pytest output. The build and run mechanics are in ../unit_harness.py.

  build/venv/bin/python -m pytest -q dv/tests/unit/snoop_filter   (from the repository root)
"""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
if str(HERE.parent) not in sys.path:
    sys.path.insert(0, str(HERE.parent))

import unit_harness  # noqa: E402  (found through the sys.path entry above)

ROOT = unit_harness.ROOT
FILELISTS = [
    ROOT / "rtl" / "snoop_filter" / "snoop_filter.f",
    ROOT / "rtl" / "common" / "common.f",
    ROOT / "rtl" / "common" / "common_sim.f",
    ROOT / "dv" / "assertions" / "common" / "common_chk.f",
    ROOT / "dv" / "assertions" / "snoop_filter" / "sf_chk.f",
]
INCLUDES = [ROOT / "rtl" / "include"]
HDL_TOP = "ehn_sf"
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

BENCH = unit_harness.UnitBench("unit_sf", HDL_TOP, FILELISTS, INCLUDES, BUILD_ARGS, PARAM_SETS)
TESTS = unit_harness.tb_modules(HERE, "tb_sf_*.py")


def _error_text(exc):
    """How the run's exception is named in a failure message ("" when the run ended cleanly)."""
    if exc is None:
        return ""
    if isinstance(exc, SystemExit):
        return f"runner exit {exc.code}"
    if isinstance(exc, RuntimeError):  # the simulator exited non-zero
        return f"simulator: {exc}"
    return f"runner: {exc!r}"


def _case(n, name):
    """(key, module, seed, plusargs, extra_env) of one simulation; its old metrics go."""
    seed = unit_harness.read_seed(HERE / f"{name}.py")
    metrics_file = BENCH.test_dir(n, name) / "metrics.txt"
    if metrics_file.exists():
        metrics_file.unlink()
    params = ",".join(f"{k}={v}" for k, v in PARAM_SETS[n].items())
    return (n, name, seed, PLUSARGS + [f"+verilator+seed+{seed}"],
            {"EHN_SF_PARAMS": params, "EHN_METRICS_FILE": str(metrics_file),
             "EHN_UNIT_CONFIG": f"unit-sf-{n}", "PYTHONPATH": str(HERE)})


def pool_cases():
    """Every case of this bench for dv/run.py's pool (dv/run.py --unit)."""
    return [unit_harness.PoolCase(f"unit-sf-{n}::{name}", BENCH, _case(n, name),
                                  BENCH.test_dir(n, name) / "metrics.txt")
            for n in sorted(PARAM_SETS) for name in TESTS]


@pytest.mark.parametrize("n", sorted(PARAM_SETS))
@pytest.mark.parametrize("name", TESTS)
def test_sf(n, name, request):
    # every selected case of this entry starts at the first one, in parallel processes
    BENCH.prefetch([_case(**it.callspec.params) for it in request.session.items
                    if it.originalname == "test_sf"])
    BENCH.build(n)
    seed = unit_harness.read_seed(HERE / f"{name}.py")
    metrics_file = BENCH.test_dir(n, name) / "metrics.txt"
    params = ",".join(f"{k}={v}" for k, v in PARAM_SETS[n].items())
    res = BENCH.outcome(n, name)
    sim_error = _error_text(res.error)
    log = res.log
    if metrics_file.exists():
        for m in metrics_file.read_text().splitlines():
            # The METRIC line stands alone on its line; the line before names its source.
            print(f"\nunit_sf_{n} ({params}) {name}:\n{m}", flush=True)
    assert res.found, f"{name} (set {n}, seed {seed}): no results file ({sim_error}); {log}"
    assert res.tests > 0, f"{name} (set {n}, seed {seed}): no test ran; {log}"
    assert res.fails == 0, \
        f"{name} (set {n}, seed {seed}) failed: {res.msg.strip()[:3000]}\nlog: {log}"
    assert not sim_error, f"{name} (set {n}, seed {seed}): {sim_error}; {log}"
