"""Parameters of the I/O bridge's unit build, from the pytest entry (EHN_IOB_PARAMS)."""

import os


def params():
    text = os.environ.get("EHN_IOB_PARAMS", "")
    if not text:
        raise RuntimeError("EHN_IOB_PARAMS is not set: run through test_iob_unit.py")
    return {k: int(v) for k, v in (kv.split("=") for kv in text.split(","))}
