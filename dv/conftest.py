"""pytest collection for dv/: the cocotb test modules in dv/tests/top run only inside a
simulation (through dv/run.py), never as pytest modules."""

collect_ignore_glob = ["tests/top/*"]
