"""The runner's own decisions, without a simulator: known-issue parsing, the verdict on
listed and unlisted failures and on zero tests, file lists and test discovery."""

import pytest

from dv import run

README = """# Ermine-HN

## Known issues

- test `edge-pair::random_mix`: snoops not built
- test `soc-cluster::ar_latency_idle`: 7 cycles
- something else that is not a test line

## Results

- test `edge-pair::read_miss`: not in the known-issues section
"""


def test_parse_known_issues():
    known = run.parse_known_issues(README)
    assert known == {"edge-pair::random_mix": "snoops not built",
                     "soc-cluster::ar_latency_idle": "7 cycles"}


def test_verdict_listed_failure_tolerated():
    known = run.parse_known_issues(README)
    status, lines = run.verdict({"edge-pair::random_mix": "fail",
                                 "edge-pair::read_miss": "pass"}, known)
    assert status == 0
    assert any(ln.startswith("KNOWN edge-pair::random_mix") for ln in lines)


def test_verdict_unlisted_failure_fails():
    status, _ = run.verdict({"edge-pair::read_miss": "fail"}, run.parse_known_issues(README))
    assert status == 1


def test_verdict_listed_pass_notice():
    status, lines = run.verdict({"soc-cluster::ar_latency_idle": "pass"},
                                run.parse_known_issues(README))
    assert status == 0
    assert any(ln.startswith("NOTICE") for ln in lines)


def test_verdict_zero_tests_fails():
    status, _ = run.verdict({}, {})
    assert status == 1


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
