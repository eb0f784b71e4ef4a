"""Build and run a cocotb test on Verilator from the project's file lists."""

import fcntl
import hashlib
import os
import re
import shutil
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.check_results import get_results
import cocotb_tools.runner

# Several builds run side by side under pytest-xdist, but the dsc_top build is
# the longest item of a run and the small builds are done before it gets far,
# so every build may use each core that this process is allowed to run on.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = max(2, len(os.sched_getaffinity(0)))

# Verilator compiles the model's hot code with -Os. On dsc_top -O1 compiles
# one such file four times faster and simulates as fast, so it is used instead.
OPT_FAST = "-O1"

ROOT = Path(__file__).resolve().parents[2]
# a mutant run points these at a patched copy of rtl/ and its own build folder
RTL = Path(os.environ.get("DSC_RTL_ROOT", ROOT / "rtl")).resolve()
BUILD = Path(os.environ.get("DSC_BUILD_ROOT", ROOT / "build")).resolve()
BUILD_FAILED = "build_failed.txt"
# Line, branch and cover-point counts of every run go to one folder, which make
# test clears and make coverage merges. A mutant run writes them under its own
# build root, and DSC_COVERAGE=0 switches them off.
COVERAGE = os.environ.get("DSC_COVERAGE", "1") != "0"
COVERAGE_DIR = BUILD / "coverage"
# one compiler cache for every build of this checkout, mutant copies included, so
# the Verilator runtime and unchanged model files are compiled once
CCACHE = shutil.which("ccache")
CCACHE_DIR = ROOT / "build" / "ccache"


class BuildError(RuntimeError):
    """A Verilator build failed, which says nothing about the design's behaviour."""


class Verilator(cocotb_tools.runner.Verilator):
    def _build_command(self):
        commands = super()._build_command()
        # Verilator writes the source names into the C++ of assertions and
        # coverage points. They are given relative to the folder above rtl/, so
        # a mutant copy generates the same C++ as rtl/ outside the mutated module
        # and takes those objects from the compiler cache.
        commands[0] = [relative_source(arg) for arg in commands[0]]
        commands[-1] = commands[-1] + [f"OPT_FAST={OPT_FAST}"]
        if CCACHE:
            commands[-1] += [f"OBJCACHE={CCACHE}"]
            self.env["CCACHE_DIR"] = str(CCACHE_DIR)
        return commands


def relative_source(arg):
    """A path under the folder above rtl/, or an include option naming one, relative to that folder."""
    prefix = "-I" if arg.startswith("-I") else ""
    path = Path(arg[len(prefix):])
    if not path.is_absolute() or not path.is_relative_to(RTL.parent):
        return arg
    return prefix + path.relative_to(RTL.parent).as_posix()


def read_filelist(name):
    """Return the source paths of rtl/<name>.f, following -f lines."""
    sources = []
    path = RTL / name if name.endswith(".f") else RTL / f"{name}.f"
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f"):
            sources += read_filelist(line[2:].strip())
        elif line.startswith("+incdir") or line.startswith("-"):
            continue
        else:
            sources.append(str(RTL / line))
    return sources


def with_checkers(sources):
    """Drop repeated files and add rtl/sva/<module>_chk.sv for each module that has one.

    A bind file may instantiate a checker shared by several modules (the MIMO,
    frequency and carrier recovery bind dsc_pipe_chk), so the file that defines
    each bound checker module is added ahead of the bind.
    """
    unique = list(dict.fromkeys(sources))
    checkers = []
    for source in unique:
        checker = RTL / "sva" / (Path(source).stem + "_chk.sv")
        if not checker.exists():
            continue
        for bound in re.findall(r"^\s*bind\s+\w+\s+(\w+)", checker.read_text(), re.M):
            shared = RTL / "sva" / f"{bound}.sv"
            if shared.exists() and shared != checker:
                checkers.append(str(shared))
        checkers.append(str(checker))
    return list(dict.fromkeys(unique + checkers))


def shared_build_dir(toplevel, sources, parameters, defines, args):
    """One build folder per distinct build, shared by every test that uses it."""
    key = repr((sources, sorted(parameters.items()), sorted(defines.items()), args))
    digest = hashlib.sha256(key.encode()).hexdigest()[:10]
    sizes = "_".join(f"{name}{value}" for name, value in sorted(parameters.items()))
    return BUILD / "sim" / f"{toplevel}_{sizes}_{digest}"


def run(
    toplevel,
    filelist,
    test_module,
    build_name,
    parameters=None,
    defines=None,
    extra_sources=(),
    testcase=None,
    extra_env=None,
    seed=None,
    random_init=True,
    assertions=True,
    build_args=(),
    sources=None,
):
    """Build `toplevel` and run `test_module` on it in build/<build_name>.

    `sources` replaces the file list, as for a netlist and its cell models.

    Tests that ask for the same sources, parameters and options share one
    build under build/sim/, taken under a file lock so parallel workers wait
    for it instead of compiling it twice.
    """
    test_dir = BUILD / build_name
    netlist = sources is not None
    sources = read_filelist(filelist) if sources is None else [str(s) for s in sources]
    if assertions:
        sources = with_checkers(sources)
    else:
        sources = list(dict.fromkeys(sources))
    sources += [str(s) for s in extra_sources]
    args = [
        "-Wno-fatal",
        "-Wno-WIDTHEXPAND",
        "-Wno-WIDTHTRUNC",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "-O2",
        "--output-split",
        "20000",
    ]
    if assertions:
        args.append("--assert")
    args += list(build_args)
    parameters = parameters or {}
    defines = defines or {}
    full_top = toplevel == "dsc_top" and parameters.get("P", 0) >= 160
    # Inlining the repeated MIMO, transform and adaptation instances nearly
    # doubles the C++ of dsc_top at the reduced size and triples it at full size.
    # A build that takes netlists in place of RTL stays inlined, so its cell instances are flattened.
    if toplevel == "dsc_top" and not netlist:
        args.append("-fno-inline")
    # the coverage figure is taken at the reduced size, so the full-size dsc_top is built without it
    coverage = COVERAGE and not full_top
    if coverage:
        args += ["--coverage-line", "--coverage-user"]
    build_dir = shared_build_dir(toplevel, sources, parameters, defines, args + [f"OPT_FAST={OPT_FAST}"])
    build_dir.mkdir(parents=True, exist_ok=True)
    test_dir.mkdir(parents=True, exist_ok=True)
    runner = Verilator()
    with open(build_dir.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            runner.build(
                sources=sources,
                includes=[str(RTL / "include")],
                hdl_toplevel=toplevel,
                parameters=parameters,
                defines=defines,
                build_args=args,
                build_dir=str(build_dir),
                cwd=str(RTL.parent),
                always=False,
                timescale=("1ns", "1ps"),
            )
        except RuntimeError as error:
            # left for scripts/mutants.py, which must not count a failed build as a kill
            with open(BUILD / BUILD_FAILED, "a") as record:
                record.write(f"{toplevel} {build_dir}: {error}\n")
            raise BuildError(f"verilator build of {toplevel} in {build_dir} failed: {error}") from None
    plusargs = ["+verilator+rand+reset+2"] if random_init else []
    if coverage:
        data = coverage_file(build_name, test_module, testcase, seed, extra_env)
        plusargs.append(f"+verilator+coverage+file+{data}")
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(ROOT / "dv" / "tests")])}
    env.update(extra_env or {})
    results = runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        testcase=testcase,
        build_dir=str(build_dir),
        test_dir=str(test_dir),
        plusargs=plusargs,
        extra_env=env,
        seed=seed,
    )
    tests, failed = get_results(results)
    assert tests > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {tests} failed"
    return results


def coverage_file(build_name, test_module, testcase, seed, extra_env=None):
    """Name the coverage data file of one run and record that the run was started.

    Runs that share a build folder differ in their cases, seed or environment,
    so those go into the name. The record (.run) lets make coverage fail on a
    run whose data file is missing.
    """
    cases = testcase if isinstance(testcase, str) or testcase is None else ",".join(testcase)
    key = repr((build_name, test_module, cases, seed, sorted((extra_env or {}).items())))
    name = build_name.replace("/", "_") + "_" + hashlib.sha256(key.encode()).hexdigest()[:8]
    COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
    data = COVERAGE_DIR / f"{name}.dat"
    data.unlink(missing_ok=True)
    test = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    (COVERAGE_DIR / f"{name}.run").write_text((test or f"{test_module} {cases} seed {seed}") + "\n")
    return data


def read_outcomes(results):
    """Map each test case of a cocotb results file to its failure text, or to None where it passed."""
    outcomes = {}
    for case in ElementTree.parse(results).iter("testcase"):
        problems = [child for child in case if child.tag in ("failure", "error")]
        text = "; ".join((child.get("message") or child.text or child.tag) for child in problems)
        outcomes[case.get("name")] = text or None
    return outcomes


def run_cases(toplevel, filelist, test_module, build_name, **options):
    """Run the selected cases of a bench in one simulation and report each case on its own.

    Returns the outcome of every case that ran, as read_outcomes() gives it,
    and the failure of the run as a whole (None if it passed). A case missing
    from the outcomes did not run. A failed build is raised, not reported.
    """
    folder = BUILD / build_name
    folder.mkdir(parents=True, exist_ok=True)
    for stale in folder.glob("*result*.xml"):
        stale.unlink()
    crash = None
    try:
        run(toplevel, filelist, test_module, build_name, **options)
    except BuildError:
        raise
    except (AssertionError, RuntimeError, SystemExit) as error:
        crash = str(error) or "simulation failed"
    outcomes = {}
    for results in folder.glob("*result*.xml"):
        outcomes.update(read_outcomes(results))
    return outcomes, crash
