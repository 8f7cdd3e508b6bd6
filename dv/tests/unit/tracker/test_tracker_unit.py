"""Unit testbench of the transaction tracker (ehn_trk) under pytest.

  cd <repo> && build/venv/bin/python -m pytest -q dv/tests/unit/tracker

Builds ehn_trk with Verilator through cocotb_tools.runner once per parameter set (below), in
build/sim/unit_tracker_<TRK_DEPTH>/, from rtl/tracker/tracker.f and rtl/common/common.f with
rtl/include, the checkers of dv/assertions/common/common_chk.f and this folder's
ehn_trk_unit_bind.sv (valid/ready checkers on the tracker's channels), with --assert and random
initial state (--x-assign unique, --x-initial unique, +verilator+rand+reset+2). Each cocotb test
module tb_<name>.py of this folder then runs in its own simulation with the fixed seed written
in it (SEED = N). A test fails when its results file is missing, has no test case, records a
failure, or the simulator exits non-zero (a failed bound assertion stops the simulation). The
build and run mechanics are in ../unit_harness.py.
"""

import json
import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
if str(HERE.parent) not in sys.path:
    sys.path.insert(0, str(HERE.parent))

import unit_harness  # noqa: E402  (found through the sys.path entry above)

ROOT = unit_harness.ROOT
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

# The bind file comes after the file lists; +incdir+ lines of the lists are skipped (the
# include folders are INCLUDES).
BENCH = unit_harness.UnitBench("unit_tracker", HDL_TOP, FILELISTS, INCLUDES, BUILD_ARGS,
                               CONFIGS, extra_sources=[BIND], skip_incdir=True)

_CASES = [(cfg, mod, unit_harness.read_seed(HERE / f"{mod}.py"))
          for cfg in CONFIGS for mod in unit_harness.tb_modules(HERE, "tb_*.py")]


def _case(cfg, module, seed):
    """(key, module, seed, plusargs, extra_env) of one simulation."""
    env = {
        "PYTHONPATH": os.pathsep.join([str(HERE), str(ROOT)]),
        "TRK_PARAMS": json.dumps(CONFIGS[cfg]),
        "TRK_SEED": str(seed),
    }
    return cfg, module, seed, ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"], env


def pool_cases():
    """Every case of this bench for dv/run.py's pool (dv/run.py --unit)."""
    return [unit_harness.PoolCase(f"unit-tracker-{c}::{m}", BENCH, _case(c, m, s))
            for c, m, s in _CASES]


@pytest.mark.parametrize("cfg,module,seed", _CASES,
                         ids=[f"trk{c}-{m}" for c, m, _ in _CASES])
def test_tracker(cfg, module, seed, request):
    # every selected case of this entry starts at the first one, in parallel processes
    BENCH.prefetch([_case(**it.callspec.params) for it in request.session.items
                    if it.originalname == "test_tracker"])
    res = BENCH.outcome(cfg, module)
    case = f"unit-tracker-{cfg}::{module}"    # its name in README.md's known issues
    unit_harness.check_outcome(res, case, f"trk{cfg} {module} (seed {seed})")
