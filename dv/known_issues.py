#!/usr/bin/env python3
"""Known issues and METRIC lines: the one parser that every gate of the build uses.

Plain Python 3 (no package), so that the Makefile can call it with any python3:

  python3 dv/known_issues.py check                    parse the section; exit 1 on a bad line
  python3 dv/known_issues.py test CASE --pass         a listed CASE that passes fails
  python3 dv/known_issues.py test CASE --fail TEXT    exit 0 only when the line of CASE
                                                      excuses TEXT (each line of it)
  python3 dv/known_issues.py metric "METRIC ..."      judge one METRIC line

Each prints its verdict on one line (PASS, KNOWN or FAIL). EHN_README names another file in
the format of README.md (the self-tests use it).

METRIC lines (every make target that measures a figure prints it on one line):

  METRIC <name> <value> <unit> target <op><target> <met|MISSED> config <config>

README.md's section "## Known issues" excuses a failure only in one of three forms, one line
per failure (other lines of the section, the features not built and the weaknesses, excuse
nothing):

  - test `<case>`: fails with "<text>"[ or "<text>"...]: <reason>
  - test `<case>`: misses `<metric>` at <value>: <reason>
  - metric `<name>` in `<config>` at <value>: <reason>

<case> is <config>::<test> (formal-blocks::<task>, unit-<bench>-<set>::<module> likewise).
A listed test is excused when it fails and every failure it reports holds one of the listed
texts ("fails with"), or when its only failures are the named metric's check and that
metric's value in the test's configuration is no worse than the listed one ("misses").
A listed metric is excused when it is missed by no more than its listed value. Any other
failure of a listed test, a worse value, a listed test or metric that passes, and a line of
the forms above that does not parse, fail; so does a line whose test or metric a gate ran
and did not see (check_unseen).
"""

import os
import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SECTION = "## Known issues"
OPS = {"<=": lambda a, b: a <= b, ">=": lambda a, b: a >= b, "<": lambda a, b: a < b,
       ">": lambda a, b: a > b, "==": lambda a, b: a == b}
METRIC_RE = re.compile(r"^METRIC (\S+) (\S+) (\S+) target (<=|>=|==|<|>)(\S+) (met|MISSED) "
                       r"config (\S+)$")
CASE = r"`([\w.+-]+::\w+)`"
TEST_FAILS_RE = re.compile(rf'^- test {CASE}: fails with ((?:"[^"]+"(?: or )?)+): (.+)$')
TEST_MISSES_RE = re.compile(rf"^- test {CASE}: misses `(\w+)` at (\S+): (.+)$")
METRIC_KNOWN_RE = re.compile(r"^- metric `(\w+)` in `([\w.+-]+)` at (\S+): (.+)$")
QUOTED_RE = re.compile(r'"([^"]+)"')


class KnownIssueError(ValueError):
    """A known-issue line that does not parse, or one listed twice."""


# ---------------------------------------------------------------------------
# METRIC lines
# ---------------------------------------------------------------------------
@dataclass
class Metric:
    name: str
    value: float
    unit: str
    op: str
    target: float
    met: bool
    config: str


def metric_line(name, value, unit, op, target, config):
    """(METRIC line, met) of a figure; `unit` is one word."""
    ok = bool(OPS[op](value, target))
    return (f"METRIC {name} {value} {unit} target {op}{target} {'met' if ok else 'MISSED'} "
            f"config {config}"), ok


def parse_metric(line):
    """Metric of one METRIC line; raises ValueError when it is not in the format."""
    m = METRIC_RE.match(line.strip())
    if not m:
        raise ValueError(f"METRIC line not in the format '<name> <value> <unit> target "
                         f"<op><target> <met|MISSED> config <config>': {line.strip()!r}")
    try:
        value, target = float(m.group(2)), float(m.group(5))
    except ValueError:
        raise ValueError(f"METRIC line with a value that is not a number: {line!r}") from None
    return Metric(m.group(1), value, m.group(3), m.group(4), target, m.group(6) == "met",
                  m.group(7))


def worse(value, listed, op, target):
    """True when `value` is further from meeting `op target` than `listed` is."""
    if op in (">=", ">"):
        return value < listed
    if op in ("<=", "<"):
        return value > listed
    return abs(value - target) > abs(listed - target)


# ---------------------------------------------------------------------------
# The known-issues section
# ---------------------------------------------------------------------------
@dataclass
class Issue:
    kind: str            # "fails", "misses" or "metric"
    key: str             # case, or "<metric>@<config>"
    reason: str
    line: int
    texts: list = field(default_factory=list)   # "fails": the excused failure texts
    metric: str = ""                            # "misses" and "metric"
    value: float = 0.0                          # the listed (last measured) value


def parse(text):
    """{key: Issue} of the section; raises KnownIssueError on a line that starts as a test or
    metric line but is not in one of the forms, or on a key listed twice."""
    issues = {}
    inside = False
    for n, raw in enumerate(text.splitlines(), 1):
        if raw.startswith("## "):
            inside = raw.strip() == SECTION
            continue
        line = raw.strip()
        if not inside or not (line.startswith("- test ") or line.startswith("- metric ")):
            continue
        issue = _parse_line(line, n)
        if issue.key in issues:
            raise KnownIssueError(f"README line {n}: {issue.key} is listed twice (line "
                                  f"{issues[issue.key].line})")
        issues[issue.key] = issue
    return issues


def _number(text, n):
    try:
        return float(text)
    except ValueError:
        raise KnownIssueError(f"README line {n}: {text!r} is not a number") from None


def _parse_line(line, n):
    m = TEST_FAILS_RE.match(line)
    if m:
        return Issue("fails", m.group(1), m.group(3), n, texts=QUOTED_RE.findall(m.group(2)))
    m = TEST_MISSES_RE.match(line)
    if m:
        return Issue("misses", m.group(1), m.group(4), n, metric=m.group(2),
                     value=_number(m.group(3), n))
    m = METRIC_KNOWN_RE.match(line)
    if m:
        return Issue("metric", f"{m.group(1)}@{m.group(2)}", m.group(4), n,
                     metric=m.group(1), value=_number(m.group(3), n))
    raise KnownIssueError(
        f"README line {n}: a known issue must read '- test `<case>`: fails with \"<text>\": "
        f"<reason>', '- test `<case>`: misses `<metric>` at <value>: <reason>' or "
        f"'- metric `<name>` in `<config>` at <value>: <reason>': {line[:120]!r}")


def readme_path():
    return Path(os.environ.get("EHN_README", ROOT / "README.md"))


def read():
    """The issues of README.md (or of EHN_README); a missing file raises KnownIssueError."""
    path = readme_path()
    if not path.is_file():
        raise KnownIssueError(f"{path} is missing: no known-issues section to read")
    return parse(path.read_text())


# ---------------------------------------------------------------------------
# Verdicts: (status, report line); status 0 passes
# ---------------------------------------------------------------------------
def failure_items(message):
    """The separate failures a test reported: the items of the environment's "N test
    error(s):" summary (two-space indented lines), else the message's first line."""
    lines = [ln for ln in (message or "").splitlines() if ln.strip()]
    for i, ln in enumerate(lines):
        if re.search(r"\d+ test error\(s\):\s*$", ln):
            items = []
            for x in lines[i + 1:]:      # the indented lines that follow, up to the traceback
                if not x.startswith("  "):
                    break
                items.append(x.strip())
            return items or [ln.strip()]
    return [lines[0].strip()] if lines else ["(no failure message)"]


def judge_test(case, passed, items, metrics, known):
    """Verdict on one test. items: its failures (failure_items); metrics: Metric objects it
    printed; known: parse() of the section."""
    issue = known.get(case)
    items = list(items) or ["(no failure message)"]
    if issue is None:
        return (0, f"PASS  {case}") if passed else (1, f"FAIL  {case}")
    if passed:
        return 1, (f"FAIL  {case} passes but README.md lists it as a known issue (line "
                   f"{issue.line}): remove its line")
    if issue.kind == "fails":
        other = [it for it in items if not any(t in it for t in issue.texts)]
        if other:
            return 1, (f"FAIL  {case}: a failure that its known-issue line (README line "
                       f"{issue.line}) does not name: {other[0][:300]}")
        return 0, f"KNOWN {case}: fails with {items[0][:160]!r} ({issue.reason[:80]}...)"
    # "misses": its only failures are the metric's check, at no worse a value
    mine = [m for m in metrics if m.name == issue.metric]
    if not mine:
        return 1, f"FAIL  {case}: printed no METRIC {issue.metric} (listed as missing it)"
    m = mine[-1]
    other = [it for it in items if issue.metric not in it]
    if other:
        return 1, (f"FAIL  {case}: a failure other than {issue.metric} (README line "
                   f"{issue.line}): {other[0][:300]}")
    why = _against_listed(m, issue)
    if why:
        return 1, f"FAIL  {case}: {why}"
    return 0, (f"KNOWN {case}: misses {issue.metric} at {m.value:g} (listed "
               f"{issue.value:g}, target {m.op}{m.target:g})")


def _against_listed(m, issue):
    """Why the missed-figure line `issue` does not excuse Metric `m`, or "" when it does: a
    figure that meets its target, or one worse than the listed value."""
    if m.met:
        return (f"{m.name} {m.value:g} meets its target {m.op}{m.target:g}, but README line "
                f"{issue.line} lists it as missed: remove or correct that line")
    if worse(m.value, issue.value, m.op, m.target):
        return (f"{m.name} {m.value:g} is worse than the {issue.value:g} of its known-issue "
                f"line (README line {issue.line})")
    return ""


def judge_metric(m, known):
    """Verdict on one METRIC line of a gate (coverage, mutants)."""
    issue = known.get(f"{m.name}@{m.config}")
    label = f"{m.name} {m.value:g} {m.unit} (target {m.op}{m.target:g}, {m.config})"
    if issue is None:
        return (0, f"PASS  metric {label}") if m.met else (1, f"FAIL  metric {label}")
    why = _against_listed(m, issue)
    if why:
        return 1, f"FAIL  metric {why}"
    return 0, f"KNOWN metric {label}: listed at {issue.value:g}"


def check_unseen(known, seen, scope):
    """[(1, line)] for every listed key that `scope(issue)` puts in a gate's reach but the
    gate did not see (a stale line, or a figure the gate failed to produce)."""
    return [(1, f"FAIL  {key}: README line {issue.line} lists it, but this run did not "
                f"report it")
            for key, issue in sorted(known.items()) if scope(issue) and key not in seen]


# ---------------------------------------------------------------------------
# Command line
# ---------------------------------------------------------------------------
def main(argv=None):
    argv = list(sys.argv[1:] if argv is None else argv)
    usage = ("usage: known_issues.py check | test CASE (--pass | --fail TEXT) | "
             "metric 'METRIC ...'")
    try:
        known = read()
        if argv == ["check"]:
            print(f"known issues: {len(known)} lines parsed in {readme_path()}")
            return 0
        if len(argv) >= 3 and argv[0] == "test" and argv[2] in ("--pass", "--fail"):
            passed = argv[2] == "--pass"
            if passed == (len(argv) != 3) or len(argv) > 4:
                print(usage)
                return 2
            items = [] if passed else [x.strip() for x in argv[3].splitlines() if x.strip()]
            status, line = judge_test(argv[1], passed, items, [], known)
        elif len(argv) == 2 and argv[0] == "metric":
            status, line = judge_metric(parse_metric(argv[1]), known)
        else:
            print(usage)
            return 2
    except ValueError as exc:      # KnownIssueError, or a METRIC line not in the format
        print(f"FAIL  {exc}")
        return 1
    print(line)
    return status


if __name__ == "__main__":
    sys.exit(main())
