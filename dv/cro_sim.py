import os
import random
import re
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[1]
BUILD = Path(os.environ.get("CRO_BUILD", REPO / "build"))

# make test sets CRO_COVERAGE=1, and every run then writes its own data file
COVERAGE = os.environ.get("CRO_COVERAGE", "") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# the runner caps its make at four jobs, and the top level has far more files than that
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = len(os.sched_getaffinity(0))


def read_filelist(path):
    path = Path(path)
    if not path.is_absolute():
        path = REPO / path
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += read_filelist(line[3:].strip())
        elif line.startswith("+incdir+") or line.startswith("-"):
            continue
        else:
            entry = Path(line)
            files.append(entry if entry.is_absolute() else REPO / entry)
    return files


def run(name, toplevel, filelists, test_module, parameters=None, defines=None,
        build_args=None, seed=None, plusargs=None, testcase=None, extra_env=None,
        waves=False, module_dir=None):
    sources = []
    for filelist in filelists:
        for entry in read_filelist(filelist):
            if entry not in sources:
                sources.append(entry)
    build_dir = BUILD / "sim" / name
    runner = get_runner("verilator")
    args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "-Wno-DECLFILENAME",
        "-O2",
        "-j", "2",
    ] + list(build_args or []) + coverage_build_args()
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        build_args=args,
        parameters=parameters or {},
        defines=defines or {},
        includes=[REPO / "rtl" / "pkg"],
        waves=waves,
        timescale=("1ns", "1ps"),
        log_file=build_dir / "build.log",
    )
    if seed is None:
        seed = int(os.environ.get("CRO_SEED", "12345"))
    random.seed(seed)
    _python_path(module_dir)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed & 0x7fffffff or 1}"]
        + list(plusargs or []) + coverage_plusargs(name),
        extra_env=dict(extra_env or {}),
        waves=waves,
        results_xml=str(build_dir / "results.xml"),
        log_file=build_dir / "test.log",
    )
    check_results(results)


def coverage_build_args():
    return list(COVERAGE_ARGS) if COVERAGE else []


def coverage_plusargs(name):
    if not COVERAGE:
        return []
    # one file per pytest node and simulation, so parallel workers never share one
    node = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" ", 1)[0]
    label = re.sub(r"[^A-Za-z0-9_.-]+", "_", f"{node}__{name}" if node else name).strip("_")
    folder = BUILD / "coverage"
    folder.mkdir(parents=True, exist_ok=True)
    return [f"+verilator+coverage+file+{folder / label}.dat"]


def _python_path(module_dir):
    # the runner hands sys.path to the simulator as PYTHONPATH
    paths = [REPO / "dv", REPO / "dv" / "model"]
    if module_dir is not None:
        paths.insert(0, Path(module_dir).resolve())
    for path in reversed(paths):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))


def check_results(results_xml):
    import xml.etree.ElementTree as ElementTree

    tree = ElementTree.parse(results_xml)
    cases = list(tree.iter("testcase"))
    if not cases:
        raise AssertionError(f"no cocotb test ran ({results_xml})")
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    if failed:
        raise AssertionError(f"cocotb tests failed: {', '.join(failed)}")


def run_known_failure(name, *args, **kwargs):
    """run() for a strict expected failure: only a failed check, or an assertion of the design
    stopping the simulation, raises AssertionError."""
    import xml.etree.ElementTree as ElementTree

    # its own build folder, so that under xdist it never shares results.xml with another test
    results = BUILD / "sim" / name / "results.xml"
    if results.exists():
        results.unlink()
    try:
        run(name, *args, **kwargs)
    except (SystemExit, RuntimeError) as failure:
        # The runner exits on a failed cocotb test, and raises when a design assertion stops the
        # simulator. A build error leaves no results and is no expected failure.
        if not results.exists():
            raise RuntimeError(f"{name} left no results") from failure
        for case in ElementTree.parse(results).iter("testcase"):
            found = case.find("failure")
            if found is None:
                found = case.find("error")
            if found is not None and found.get("type", "") in ("AssertionError", "SimFailure"):
                raise AssertionError(found.get("message", "")) from failure
        raise RuntimeError(f"{name} failed without a failed check") from failure
