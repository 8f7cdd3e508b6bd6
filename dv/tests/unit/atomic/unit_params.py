"""Parameters of the atomic unit's build (from the pytest entry, EHN_AT_PARAMS) and the
METRIC line of the project's format (written to EHN_METRICS_FILE as well)."""

import os


def params():
    text = os.environ.get("EHN_AT_PARAMS", "")
    if not text:
        raise RuntimeError("EHN_AT_PARAMS is not set: run through test_atomic_unit.py")
    return {k: int(v) for k, v in (kv.split("=") for kv in text.split(","))}


def metric(name, value, unit, op, target):
    """Print (and append to EHN_METRICS_FILE) a METRIC line of this bench's parameter set,
    config unit-atomic-<TRK_DEPTH> (its name in README.md's known issues)."""
    ok = value >= target if op == ">=" else value <= target
    config = f"unit-atomic-{params()['TRK_DEPTH']}"
    line = (f"METRIC {name} {value} {unit} target {op}{target} {'met' if ok else 'MISSED'} "
            f"config {config}")
    print(line, flush=True)
    path = os.environ.get("EHN_METRICS_FILE")
    if path:
        with open(path, "a") as fh:
            fh.write(line + "\n")
    return ok
