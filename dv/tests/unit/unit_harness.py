"""Shared harness of the unit-level cocotb tests (dv/tests/unit/<unit>/test_*_unit.py).

A unit's pytest entry describes its build (file lists, include folders, HDL top, Verilator
arguments, parameter sets) in a UnitBench and runs each of its cocotb test modules through it:

- read_filelist flattens a .f file list into source paths;
- tb_modules and read_seed find the test modules tb_*.py of a folder and the fixed seed each one
  states on a line 'SEED = N';
- UnitBench.build makes the Verilator simulator of one parameter set once per pytest session,
  in build/sim/<prefix>_<key>/, prints every %Warning line of its log and keeps a build error,
  so that every test of that set fails with it;
- UnitBench.run_now runs one test module in its own simulation, in <build dir>/<module>/, and returns
  an Outcome: whether results.xml was written, its test and failure counts, the first failure
  message, and the exception of a simulator or runner that stopped with an error;
- UnitBench.prefetch, called by an entry's first test with every case pytest selected, builds
  the parameter sets at the same time and then runs all those simulations in parallel
  processes, os.cpu_count() at a time (EHN_JOBS overrides it); outcome() returns a case's
  Outcome once its run has ended.

- each entry's pool_cases() lists its simulations as PoolCase objects, which dv/run.py --unit
  (make test) builds and runs in the pool of the top-level tests, with the same verdict;
- builds use the top-level runner's options (dv/run.py: parallel g++, split C++ functions,
  ccache) and make only the HDL top's signals visible to the tests (UNIT_BUILD_ARGS,
  PUBLIC_VLT), unless a bench's own build arguments name --public-flat-rw.

The pass/fail decision and its message stay in each entry: a test fails when the results file is
missing, holds no test, holds a failure, or the simulation ended with an error. A failure is an
expected one (pytest xfail) only when README.md's known issues name it (dv/known_issues.py), and a
listed test that passes fails.
"""

import copy
import os
import re
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

# Verilator's makefile of a small model runs verilator_includer as 'python3' from PATH, with
# the PYTHONPATH that cocotb's runner sets to this interpreter's sys.path; a python3 of another
# version then fails on this version's standard library ("SRE module mismatch"). The folder of
# this interpreter goes first on PATH, so that python3 is this one.
os.environ["PATH"] = str(Path(sys.executable).parent) + os.pathsep + os.environ.get("PATH", "")

ROOT = Path(__file__).resolve().parents[3]
SIM_DIR = ROOT / "build" / "sim"
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))
# the top-level runner's build options: its runner (parallel g++), split C++ and ccache
from dv.run import MAKE_OPT, verilator_runner  # noqa: E402
SEED_RE = re.compile(r"^SEED = (\d+)\s*$", re.M)
# Every unit build splits Verilator's C++ functions at 3,000 statements, as the top-level
# builds do (dv/run.py BUILD_ARGS), and leaves out cocotb's blanket --public-flat-rw: the
# benches reach only their HDL top's ports and signals, which a configuration file written
# into the build folder makes visible (PUBLIC_VLT). A bench that reaches further into the
# hierarchy names --public-flat-rw in its own build arguments (the snoop filter's ECC tests
# find its RAM arrays that way), which keeps every signal of that bench visible.
UNIT_BUILD_ARGS = ["--output-split-cfuncs", "3000"]
PUBLIC_VLT = '`verilator_config\npublic_flat_rw -module "{top}" -var "*"\n'


def read_filelist(path, skip_incdir=False):
    """Source paths of the .f file `path` (absolute, or relative to the repository root).

    Lines are repository-relative source paths with // comments; '-f <list>' nests another list.
    Any other option raises, as does a missing list or source, except that '+incdir+' lines are
    skipped when skip_incdir is set (the include folders are then given to the build directly).
    """
    path = ROOT / path
    if not path.is_file():
        raise FileNotFoundError(f"file list {path} is missing")
    out = []
    for line in path.read_text().splitlines():
        text = line.split("//")[0].strip()
        if not text or (skip_incdir and text.startswith("+incdir+")):
            continue
        if text.startswith("-f "):
            out += read_filelist(text[3:].strip(), skip_incdir)
        elif text.startswith("-"):
            raise ValueError(f"{path}: option {text!r} is not a source or -f")
        else:
            src = ROOT / text
            if not src.is_file():
                raise FileNotFoundError(f"{path}: {text} is missing")
            out.append(str(src))
    return out


def tb_modules(folder, pattern="tb_*.py"):
    """Sorted module names of the test files matching `pattern` in `folder`; none raises."""
    names = sorted(p.stem for p in Path(folder).glob(pattern))
    if not names:
        raise FileNotFoundError(f"no {pattern} test module in {folder}")
    return names


def read_seed(path):
    """The fixed seed of a test module: its line 'SEED = N'; a file without one raises."""
    m = SEED_RE.search(Path(path).read_text())
    if not m:
        raise ValueError(f"{path} has no 'SEED = N' line")
    return int(m.group(1))


def results_of(xml_path):
    """(tests, failures, first failure message) of a cocotb results file."""
    tests = fails = 0
    msg = ""
    for tc in ET.parse(xml_path).iter("testcase"):
        tests += 1
        bad = tc.find("failure")
        if bad is None:
            bad = tc.find("error")
        if bad is not None:
            fails += 1
            if not msg:
                msg = (bad.get("message") or "") + "\n" + (bad.text or "")
    return tests, fails, msg


def _known():
    """The known issues of README.md (or of EHN_README), through dv/known_issues.py."""
    if str(ROOT) not in sys.path:
        sys.path.insert(0, str(ROOT))
    from dv import known_issues

    return known_issues, known_issues.read()


def fail(case, text):
    """Fail a unit test, or mark it an expected failure (pytest xfail) when README.md's known
    issues name this failure of it (dv/known_issues.py: the same lines and rules as the
    top-level tests')."""
    import pytest

    ki, known = _known()
    status, line = ki.judge_test(case, False, ki.failure_items(text), [], known)
    if status == 0:
        pytest.xfail(f"{line}: {text[:500]}")
    pytest.fail(f"{line}\n{text}")


def check_listed_pass(case):
    """A unit test that passed fails when README.md still lists it as a known issue."""
    import pytest

    ki, known = _known()
    status, line = ki.judge_test(case, True, [], [], known)
    if status:
        pytest.fail(line)


def check_outcome(res, case, label):
    """Fail `case` (its name in README.md's known issues) unless its simulation `res` (an
    Outcome) left a results file in which at least one test ran and none failed, and the
    simulator raised nothing; `label` names the run in the message."""
    log = res.log
    if not res.found:
        fail(case, f"{label}: no results file ({res.error!r}); log {log}\n{tail(log)}")
    if res.tests == 0 or res.fails or res.error is not None:
        why = "zero tests ran" if res.tests == 0 else (res.msg.strip()[:4000] or repr(res.error))
        fail(case, f"{label} failed: {why}\nlog {log}\n{tail(log)}")
    check_listed_pass(case)


def tail(path, n=30):
    """The last n lines of a log file, or '' when it cannot be read."""
    try:
        return "\n".join(Path(path).read_text(errors="replace").splitlines()[-n:])
    except OSError:
        return ""


@dataclass
class Outcome:
    """What one simulation left: see UnitBench.run."""

    xml: Path
    log: Path
    found: bool  # results.xml was written
    tests: int
    fails: int
    msg: str  # first failure message, "" when none
    error: BaseException | None  # SystemExit or exception of the runner or simulator


@dataclass
class PoolCase:
    """One simulation of a unit bench, as dv/run.py runs it in its pool: its report name
    (unit-<bench>-<set>::<module>, as in README.md's known issues), the bench, the arguments
    of UnitBench.run_now (key, module, seed, plusargs, extra_env) and its METRIC file."""

    name: str
    bench: "UnitBench"
    args: tuple
    metrics: Path | None = None

    @property
    def key(self):
        return self.args[0]


class UnitBench:
    """Verilator builds of one HDL top, one per parameter set, and the runs of its tests.

    prefix names the build folders (build/sim/<prefix>_<key>/); param_sets maps each key to
    the HDL parameters of that build. Sources are the file lists in order (a source already
    listed is not repeated), then extra_sources.
    """

    def __init__(self, prefix, hdl_top, filelists, includes, build_args, param_sets,
                 extra_sources=(), skip_incdir=False):
        self.prefix = prefix
        self.hdl_top = hdl_top
        self.filelists = list(filelists)
        self.includes = [str(i) for i in includes]
        self.build_args = list(build_args)
        self.param_sets = param_sets
        self.extra_sources = [str(s) for s in extra_sources]
        self.skip_incdir = skip_incdir
        self._built = {}
        self._prefetched = None

    def build_dir(self, key):
        return SIM_DIR / f"{self.prefix}_{key}"

    def test_dir(self, key, module):
        """The folder of one test module's run (created)."""
        path = self.build_dir(key) / module
        path.mkdir(parents=True, exist_ok=True)
        return path

    def build(self, key):
        """The runner of parameter set `key`, built once; a kept build error is raised again."""
        if key in self._built:
            if isinstance(self._built[key], Exception):
                raise self._built[key]
            return self._built[key]
        name = f"{self.prefix}_{key}"
        build_dir = self.build_dir(key)
        try:
            build_dir.mkdir(parents=True, exist_ok=True)
            srcs = []
            for fl in self.filelists:
                srcs += [s for s in read_filelist(fl, self.skip_incdir) if s not in srcs]
            srcs += self.extra_sources
            # the runner drops every --public-flat-rw when public_flat is off, the bench's
            # own as well: a bench that names it keeps the blanket flag and needs no vlt
            blanket = "--public-flat-rw" in self.build_args
            vis = []
            if not blanket:
                vlt = build_dir / "public.vlt"
                vlt.write_text(PUBLIC_VLT.format(top=self.hdl_top))
                vis = [str(vlt)]
            runner = verilator_runner(public_flat=blanket)
            os.environ["MAKEFLAGS"] = MAKE_OPT
            runner.build(sources=srcs, includes=self.includes, hdl_toplevel=self.hdl_top,
                         parameters=self.param_sets[key],
                         build_args=self.build_args + UNIT_BUILD_ARGS + vis,
                         build_dir=build_dir, timescale=("1ns", "1ps"),
                         log_file=build_dir / "build.log")
            for ln in (build_dir / "build.log").read_text(errors="replace").splitlines():
                if ln.startswith("%Warning"):
                    print(f"WARNING (build {name}): {ln}", flush=True)
        except BaseException as exc:  # a build error fails every test of the parameter set
            err = RuntimeError(f"build of {name} failed: {exc!r}; see {build_dir}/build.log")
            self._built[key] = err
            raise err from None
        self._built[key] = runner
        return runner

    def prefetch(self, cases):
        """Run every case ((key, module, seed, plusargs, extra_env)) in parallel, once per
        session: the parameter sets are built first, all at once (a build error is kept and
        fails that set's cases), then the simulations go to a pool of EHN_JOBS or
        os.cpu_count() threads, each waiting on its own simulator process."""
        if self._prefetched is not None:
            return
        keys = sorted({c[0] for c in cases})
        with ThreadPoolExecutor(max_workers=max(1, len(keys))) as builders:
            list(builders.map(self._build_kept, keys))
        jobs = int(os.environ.get("EHN_JOBS", 0)) or os.cpu_count() or 1
        pool = ThreadPoolExecutor(max_workers=jobs)
        self._prefetched = {(c[0], c[1]): pool.submit(self.run_now, *c) for c in cases}

    def _build_kept(self, key):
        try:
            self.build(key)
        except Exception:  # kept in self._built; every case of the set fails with it
            pass

    def outcome(self, key, module):
        """Outcome of the prefetched run of test module `module` on build `key`."""
        fut = (self._prefetched or {}).get((key, module))
        if fut is None:
            raise RuntimeError(f"{self.prefix}_{key} {module} was not prefetched")
        return fut.result()

    def run_now(self, key, module, seed, plusargs, extra_env):
        """Run test module `module` on build `key` with `seed`; returns its Outcome.

        A results.xml left by an earlier run is removed first. Under pytest the runner also
        judges the results itself and stops with SystemExit on a failure or a missing file;
        that exception is kept in the Outcome, which the caller judges (it covers a missing
        file and a crash as well). os.environ is not changed: runs may be concurrent.
        """
        # a shallow copy per run: the runner keeps per-run state, and runs may be concurrent
        runner = copy.copy(self.build(key))
        test_dir = self.test_dir(key, module)
        xml = test_dir / "results.xml"
        if xml.exists():
            xml.unlink()
        log = test_dir / "sim.log"
        error = None
        try:
            runner.test(test_module=module, hdl_toplevel=self.hdl_top,
                        build_dir=self.build_dir(key), test_dir=test_dir,
                        results_xml=str(xml), seed=seed, plusargs=list(plusargs),
                        extra_env=dict(extra_env), log_file=log)
        except (Exception, SystemExit) as exc:  # the simulator exited non-zero, or the runner
            error = exc
        if not xml.exists():
            return Outcome(xml, log, False, 0, 0, "", error)
        tests, fails, msg = results_of(xml)
        return Outcome(xml, log, True, tests, fails, msg, error)
