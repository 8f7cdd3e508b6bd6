"""The runner's own decisions, without a simulator: file lists, test discovery, the pool's
order, failure texts and the verdict on listed and unlisted tests (dv/known_issues.py's
gate itself is tried in test_gate.py)."""

import threading

import pytest

from dv import known_issues, run

README = """# Ermine-HN

## Known issues

- test `edge-pair::random_mix`: fails with "snoop queue full": snoops not built
- something else that is not a test line
"""


def _res(result, items=(), metrics=()):
    return {"result": result, "items": list(items), "metrics": list(metrics), "why": "",
            "secs": 1.0}


def test_judge_listed_failure_tolerated():
    known = known_issues.parse(README)
    status, line = run.judge("edge-pair::random_mix",
                             _res("fail", ["port 0: snoop queue full at cycle 9"]), known)
    assert status == 0 and line.startswith("KNOWN edge-pair::random_mix")


def test_judge_unlisted_failure_fails():
    status, _ = run.judge("edge-pair::read_miss", _res("fail", ["x"]), {})
    assert status == 1


def test_judge_unparsed_metric_line_fails():
    status, line = run.judge("edge-pair::read_miss",
                             _res("pass", metrics=["METRIC x 1 cycles target <=2 met"]), {})
    assert status == 1 and "format" in line


def test_verdict_zero_tests_fails():
    class Args:
        test = None

    r = run.Run.__new__(run.Run)
    r.cases, r.unit, r.args = [], [], Args()
    status, _ = r.verdict()
    assert status == 1


def test_failure_items_from_assertion_stop(tmp_path):
    log = tmp_path / "sim.log"
    log.write_text("noise\n[120] %Error: chk.sv:10: Assertion failed in TOP.ehn_tb: lost beat\n")
    items = run.failure_items("cocotb expected it would shut down the simulation, but the "
                              "simulation ended prematurely", log)
    assert items == ["[120] %Error: chk.sv:10: Assertion failed in TOP.ehn_tb: lost beat"]


def test_pool_runs_longest_first():
    pool = run.SimPool(1)
    gate = threading.Event()
    order = []
    first = pool.submit(0, gate.wait)         # holds the one worker
    futs = [pool.submit(run.schedule_priority(s), order.append, s) for s in (5, None, 50)]
    gate.set()
    for f in [first] + futs:
        f.result(timeout=10)
    pool.close()
    assert order == [None, 50, 5]


def test_filelist(tmp_path):
    (tmp_path / "a.v").write_text("")
    (tmp_path / "b.v").write_text("")
    (tmp_path / "sub.f").write_text("b.v\n")
    (tmp_path / "top.f").write_text("+incdir+inc\n-f sub.f\na.v // comment\n")
    srcs, incs = run.read_filelist(tmp_path / "top.f", root=tmp_path)
    assert srcs == [str(tmp_path / "b.v"), str(tmp_path / "a.v")]
    assert incs == [str(tmp_path / "inc")]
    (tmp_path / "bad.f").write_text("missing.v\n")
    with pytest.raises(FileNotFoundError):
        run.read_filelist(tmp_path / "bad.f", root=tmp_path)


def test_top_tests_have_seeds():
    tests = run.top_tests()
    assert tests, "no top-level tests found"
    assert len(set(tests.values())) == len(tests), "two tests share a seed"
    for name in ("read_miss", "write_back", "read_after_write_back", "random_mix",
                 "reset_traffic", "reg_bringup", "ar_latency_idle"):
        assert name in tests


def test_configs():
    assert {"soc-cluster", "edge-pair"} <= set(run.shipped_configs())
    assert any(a.startswith("-GN_CCP=") for a in run.config_args("edge-pair"))
