"""Unit testbench of the atomic unit (ehn_atomic) under pytest.

  cd <repo> && build/venv/bin/python -m pytest -q dv/tests/unit/atomic

Builds ehn_atomic with Verilator through cocotb_tools.runner once per parameter set (below),
in build/sim/unit_atomic_<TRK_DEPTH>/, from rtl/atomic/atomic.f, rtl/common/common.f and
rtl/common/common_sim.f (the RAM wrapper's models), with rtl/include, --assert and random
initial state (--x-assign unique, --x-initial unique, +verilator+rand+reset+2). Each cocotb
test module tb_at_*.py of this folder then runs in its own simulation with the fixed seed
written in it (SEED = N). A test fails when its results file is missing, has no test case,
records a failure, or the simulator exits non-zero; it is an expected failure when README.md
lists it as ``unit-atomic-<TRK_DEPTH>::<module>``. METRIC lines a test prints are repeated in
the pytest output. The bench is written from doc/units/atomic.rst (at_bench.py).
"""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
if str(HERE.parent) not in sys.path:
    sys.path.insert(0, str(HERE.parent))

import unit_harness  # noqa: E402  (found through the sys.path entry above)

ROOT = unit_harness.ROOT
FILELISTS = ["rtl/atomic/atomic.f", "rtl/common/common.f", "rtl/common/common_sim.f"]
INCLUDES = [ROOT / "rtl" / "include", ROOT / "rtl" / "atomic"]
HDL_TOP = "ehn_atomic"
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O3",
              "-CFLAGS", "-O2", "-Wno-fatal"]
# -Wno-fatal: a default Verilator warning would otherwise stop the build of every test; the
# warnings are printed after the build and are the lint target's to fail on.

# Parameter sets: edge-pair's and soc-cluster's tracker depth (doc/units/atomic.rst,
# Configuration).
CONFIGS = {
    "16": {"TRK_DEPTH": 16, "PA_W": 40},
    "128": {"TRK_DEPTH": 128, "PA_W": 40},
}

BENCH = unit_harness.UnitBench("unit_atomic", HDL_TOP, FILELISTS, INCLUDES, BUILD_ARGS,
                               CONFIGS, skip_incdir=True)

_CASES = [(cfg, mod, unit_harness.read_seed(HERE / f"{mod}.py"))
          for cfg in CONFIGS for mod in unit_harness.tb_modules(HERE, "tb_at_*.py")]


def _metrics(cfg, module):
    return BENCH.test_dir(cfg, module) / "metrics.txt"


_CLEARED = set()


def _case(cfg, module, seed):
    """(key, module, seed, plusargs, extra_env) of one simulation; its old metrics go (once
    per session: every test builds the whole case list again)."""
    if (cfg, module) not in _CLEARED and _metrics(cfg, module).exists():
        _metrics(cfg, module).unlink()
    _CLEARED.add((cfg, module))
    env = {
        "PYTHONPATH": os.pathsep.join([str(HERE), str(ROOT)]),
        "EHN_AT_PARAMS": ",".join(f"{k}={v}" for k, v in CONFIGS[cfg].items()),
        "EHN_METRICS_FILE": str(_metrics(cfg, module)),
    }
    return cfg, module, seed, ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"], env


def pool_cases():
    """Every case of this bench for dv/run.py's pool (dv/run.py --unit)."""
    return [unit_harness.PoolCase(f"unit-atomic-{c}::{m}", BENCH, _case(c, m, s), _metrics(c, m))
            for c, m, s in _CASES]


@pytest.mark.parametrize("cfg,module,seed", _CASES,
                         ids=[f"at{c}-{m}" for c, m, _ in _CASES])
def test_atomic(cfg, module, seed, request):
    # every selected case of this entry starts at the first one, in parallel processes
    BENCH.prefetch([_case(**it.callspec.params) for it in request.session.items
                    if it.originalname == "test_atomic"])
    res = BENCH.outcome(cfg, module)
    case = f"unit-atomic-{cfg}::{module}"    # its name in README.md's known issues
    if _metrics(cfg, module).exists():
        for m in _metrics(cfg, module).read_text().splitlines():
            print(f"\nunit_atomic_{cfg} {module}:\n{m}", flush=True)
    unit_harness.check_outcome(res, case, f"at{cfg} {module} (seed {seed})")
