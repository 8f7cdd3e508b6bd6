"""The pass/fail gate (dv/known_issues.py) and the gates built on it: a known-issue line
excuses only the failure it names. Each test below feeds the gate a failure its line does
not name, a worse figure, a listed check that passes or a third waived mutant, and expects
it to fail; and the failure or figure the line names, and expects it to pass."""

import subprocess
import sys

import pytest

from dv import known_issues as ki
from dv.coverage import cov_report
from dv.mutants import run_mutants

README = """# Ermine-HN

## Measured results

- test `edge-pair::read_miss`: fails with "anything": outside the section, excuses nothing

## Known issues

Failing tests:
- test `edge-pair::fault_dir_state`: fails with "DIR_STATE not raised": the mode rule is not built
- test `soc-cluster::deep_outstanding`: fails with "starvation bound" or "took": by reasoning
- test `soc-cluster::atomic_throughput`: misses `atomic_throughput` at 0.2435: not traced
- test `formal-blocks::ing_crd`: fails with "TIMEOUT": 6 properties undecided
- metric `cover_points_hit` in `edge-pair` at 44: four points need two MESI-class ports
- metric `mutants_killed` in `edge-pair` at 21: nine survivors
- Full-rate eviction is not built (a feature line: excuses nothing)

## Set-up
"""


@pytest.fixture
def known():
    return ki.parse(README)


def metric(name, value, op, target, config="edge-pair", unit="points"):
    return ki.parse_metric(ki.metric_line(name, value, unit, op, target, config)[0])


# -- the section and its lines ------------------------------------------------------------
def test_only_the_section_is_read(known):
    assert "edge-pair::read_miss" not in known
    assert set(known) == {"edge-pair::fault_dir_state", "soc-cluster::deep_outstanding",
                          "soc-cluster::atomic_throughput", "formal-blocks::ing_crd",
                          "cover_points_hit@edge-pair", "mutants_killed@edge-pair"}
    assert known["soc-cluster::deep_outstanding"].texts == ["starvation bound", "took"]


def test_line_without_the_failure_it_excuses_is_refused():
    with pytest.raises(ki.KnownIssueError):
        ki.parse("## Known issues\n- test `edge-pair::read_miss`: the old form, a reason only\n")
    with pytest.raises(ki.KnownIssueError):
        ki.parse("## Known issues\n- metric `coverage_line`: 92 %, no configuration\n")


def test_line_listed_twice_is_refused():
    line = '- test `edge-pair::x`: fails with "a": r\n'
    with pytest.raises(ki.KnownIssueError):
        ki.parse("## Known issues\n" + line + line)


# -- tests ----------------------------------------------------------------------------------
def test_named_failure_is_excused(known):
    status, line = ki.judge_test("edge-pair::fault_dir_state", False,
                                 ["injection 3: DIR_STATE not raised for way 2"], [], known)
    assert status == 0 and line.startswith("KNOWN")


def test_different_message_fails(known):
    items = ["injection 3: DIR_STATE not raised for way 2",
             "uvm_test_top.env.scoreboard: data delivered differs from the memory image"]
    status, line = ki.judge_test("edge-pair::fault_dir_state", False, items, [], known)
    assert status == 1 and "does not name" in line


def test_listed_test_that_passes_fails(known):
    status, line = ki.judge_test("edge-pair::fault_dir_state", True, [], [], known)
    assert status == 1 and "remove" in line


def test_unlisted_failure_fails(known):
    assert ki.judge_test("edge-pair::read_miss", False, ["x"], [], known)[0] == 1
    assert ki.judge_test("edge-pair::read_miss", True, [], [], known)[0] == 0


def test_missed_metric_of_a_test(known):
    case = "soc-cluster::atomic_throughput"
    msg = ["atomic_throughput 0.2440 atomics/cycle misses >= 0.2549"]
    same = metric("atomic_throughput", 0.244, ">=", 0.2549, "soc-cluster")
    worse = metric("atomic_throughput", 0.2, ">=", 0.2549, "soc-cluster")
    met = metric("atomic_throughput", 0.26, ">=", 0.2549, "soc-cluster")
    assert ki.judge_test(case, False, msg, [same], known)[0] == 0
    assert ki.judge_test(case, False, msg, [worse], known)[0] == 1
    assert ki.judge_test(case, False, msg, [met], known)[0] == 1
    assert ki.judge_test(case, False, msg + ["watchdog: no transaction completed"],
                         [same], known)[0] == 1
    assert ki.judge_test(case, False, msg, [], known)[0] == 1     # no METRIC line at all


# -- metrics --------------------------------------------------------------------------------
def test_metric_format_ends_with_config():
    line, ok = ki.metric_line("coverage_line", 92.0, "%", ">=", 90, "edge-pair")
    assert line == "METRIC coverage_line 92.0 % target >=90 met config edge-pair" and ok
    with pytest.raises(ValueError):
        ki.parse_metric("METRIC coverage_line 92.0 % target >=90 met")


def test_worse_metric_fails(known):
    assert ki.judge_metric(metric("cover_points_hit", 44, "==", 48), known)[0] == 0
    assert ki.judge_metric(metric("cover_points_hit", 46, "==", 48), known)[0] == 0
    status, line = ki.judge_metric(metric("cover_points_hit", 43, "==", 48), known)
    assert status == 1 and "worse" in line


def test_listed_metric_that_is_met_fails(known):
    status, line = ki.judge_metric(metric("cover_points_hit", 48, "==", 48), known)
    assert status == 1 and "remove" in line


def test_listed_metric_of_another_config_excuses_nothing(known):
    assert ki.judge_metric(metric("cover_points_hit", 44, "==", 48, "soc-cluster"), known)[0] == 1


def test_worse_direction_follows_the_operator():
    assert ki.worse(0.3, 0.2, "<=", 0.1) and not ki.worse(0.1, 0.2, "<=", 0.1)
    assert ki.worse(3, 1, "==", 0) and not ki.worse(1, 3, "==", 0)


def test_coverage_gate_uses_the_listed_value(known):
    assert cov_report.judge("cover_points_hit", 44, "points", "==", 48, "edge-pair", known) == 0
    assert cov_report.judge("cover_points_hit", 40, "points", "==", 48, "edge-pair", known) == 1
    assert cov_report.judge("coverage_line", 80.0, "%", ">=", 90, "edge-pair", known) == 1


# -- mutants --------------------------------------------------------------------------------
def _rows(n, waived=()):
    return [{"id": str(i), "kind": "control", "file": "rtl/x.v", "test": "t",
             "result": "waived: proved equivalent" if i in waived else ""}
            for i in range(1, n + 1)]


def _done(rows, survivors):
    done = {"base:t": {"result": "pass", "why": "", "secs": 1}}
    for r in rows:
        done[f"mut:{r['id']}"] = {"result": "pass" if int(r["id"]) in survivors else "fail",
                                  "why": "", "secs": 1}
    return done


@pytest.fixture
def no_locate(monkeypatch):
    monkeypatch.setattr(run_mutants, "locate", lambda row: (0, 0))


def test_mutants_all_killed_pass(no_locate):
    rows = _rows(30)
    assert run_mutants.report("edge-pair", rows, _done(rows, set()), {}) == 0


def test_two_waived_mutants_pass(no_locate):
    rows = _rows(30, waived={3, 4})
    assert run_mutants.report("edge-pair", rows, _done(rows, {3, 4}), {}) == 0


def test_unwaived_survivor_fails(no_locate):
    rows = _rows(30)
    assert run_mutants.report("edge-pair", rows, _done(rows, {3, 4}), {}) == 1


def test_third_waived_mutant_fails(no_locate):
    rows = _rows(30, waived={3, 4, 5})
    assert run_mutants.report("edge-pair", rows, _done(rows, {3, 4, 5}), {}) == 1


def test_mutant_survivors_excused_only_at_the_listed_count(no_locate, known):
    rows = _rows(30)
    nine = {1, 6, 11, 16, 17, 18, 22, 28, 29}
    assert run_mutants.report("edge-pair", rows, _done(rows, nine), known) == 0
    assert run_mutants.report("edge-pair", rows, _done(rows, nine | {2}), known) == 1
    assert run_mutants.report("edge-pair", rows, _done(rows, set()), known) == 1   # met: listed


def test_mutant_not_run_or_base_failing_fails(no_locate):
    rows = _rows(30)
    done = _done(rows, set())
    del done["mut:7"]
    assert run_mutants.report("edge-pair", rows, done, {}) == 1
    done = _done(rows, set())
    done["base:t"]["result"] = "fail"
    assert run_mutants.report("edge-pair", rows, done, {}) == 1


# -- the command line the Makefile calls (formal-blocks) -----------------------------------
def _cli(tmp_path, *args):
    readme = tmp_path / "README.md"
    readme.write_text(README)
    return subprocess.run([sys.executable, str(ki.ROOT / "dv" / "known_issues.py"), *args],
                          env={"EHN_README": str(readme)}, capture_output=True, text=True)


def test_cli_formal_task(tmp_path):
    assert _cli(tmp_path, "test", "formal-blocks::ing_crd", "--fail", "TIMEOUT 8 900").returncode == 0
    assert _cli(tmp_path, "test", "formal-blocks::ing_crd", "--fail", "FAIL 2 30").returncode == 1
    assert _cli(tmp_path, "test", "formal-blocks::ing_crd", "--fail", "").returncode == 1
    assert _cli(tmp_path, "test", "formal-blocks::ing_crd", "--pass").returncode == 1
    assert _cli(tmp_path, "test", "formal-blocks::skid", "--pass").returncode == 0
    assert _cli(tmp_path, "test", "formal-blocks::skid", "--fail", "FAIL").returncode == 1


def test_cli_bad_readme_fails(tmp_path):
    readme = tmp_path / "README.md"
    readme.write_text("## Known issues\n- test `formal-blocks::skid`: no named failure\n")
    out = subprocess.run([sys.executable, str(ki.ROOT / "dv" / "known_issues.py"), "check"],
                         env={"EHN_README": str(readme)}, capture_output=True, text=True)
    assert out.returncode == 1
