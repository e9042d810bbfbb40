#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import traceback
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
PROVED = "equivalent by eqy"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "ci", "waiver"]
WAIVERS_MAX = 2


def read_rows(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: {path.name} line {number} has {len(fields)} columns, expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def copy_tree(destination):
    def ignore(folder, names):
        skipped = ["__pycache__", ".pytest_cache"]
        if Path(folder) == REPO:
            skipped += ["build", ".git"]
        return [name for name in names if name in skipped]

    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(REPO, destination, ignore=ignore, symlinks=True)


def locate(row, tree):
    path = tree / row["file"]
    if not path.is_file():
        return "file gone"
    lines = path.read_text().splitlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    return None


def apply(row, tree):
    problem = locate(row, tree)
    if problem:
        return problem
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def build_failed(build):
    # cro_sim writes build.log before and test.log only after a good build
    for log in (build / "sim").glob("*/build.log"):
        if not (log.parent / "test.log").exists():
            return True
    return False


FAILED_CASE = re.compile(r"cocotb\.regression\s+(\S+) failed\s*$")


def case_failed(build):
    """Name of the first cocotb case reported failed in a simulation log of the copy, if any."""
    for log in sorted((build / "sim").glob("*/test.log")):
        try:
            text = log.read_text(errors="replace")
        except OSError:
            continue
        for line in text.splitlines():
            match = FAILED_CASE.search(line)
            if match:
                return match.group(1)
    return None


def run_row(row, output, timeout):
    # any failure of the runner itself is reported as a row that could not run
    try:
        return run_mutant(row, output, timeout)
    except Exception as error:
        with (output / f"{row['id']}.log").open("a") as handle:
            traceback.print_exc(file=handle)
        return f"error {type(error).__name__}", 0.0


def run_mutant(row, output, timeout):
    start = time.monotonic()
    tree = output / row["id"]
    log = output / f"{row['id']}.log"
    copy_tree(tree)
    problem = apply(row, tree)
    if problem:
        return problem, 0.0

    build = tree / "build"
    # paths relative to the copy, so that copies of one unit share their unchanged objects in ccache
    environment = dict(os.environ, CRO_BUILD=str(build), PYTHONDONTWRITEBYTECODE="1",
                       CCACHE_BASEDIR=str(tree))
    environment.pop("CRO_COVERAGE", None)
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]]
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=tree, env=environment, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        # A bench module runs every case even after one has failed, so the first failed case
        # ends the run. It is a kill as the pytest failure would be, only sooner.
        status = None
        while status is None:
            try:
                status = process.wait(timeout=2)
            except subprocess.TimeoutExpired:
                failed = case_failed(build)
                if failed or time.monotonic() - start > timeout:
                    try:
                        os.killpg(process.pid, signal.SIGKILL)
                    except ProcessLookupError:
                        pass
                    process.wait()
                    seconds = time.monotonic() - start
                    if failed:
                        handle.write(f"stopped after the failed case {failed}\n")
                        shutil.rmtree(tree, ignore_errors=True)
                        return "killed", seconds
                    return "timeout", seconds
    seconds = time.monotonic() - start

    # a survivor's copy is kept to be looked at, every other copy only fills the disk
    if status == 1 and not build_failed(build) or status == 0 and row["waiver"] != "-":
        shutil.rmtree(tree, ignore_errors=True)
    if status == 0:
        if row["waiver"].startswith(PROVED):
            return "equivalent", seconds
        return ("waived" if row["waiver"] != "-" else "survived"), seconds
    if status == 1 and build_failed(build):
        return "build error", seconds
    if status == 1:
        return "killed", seconds
    return f"pytest exit {status}", seconds


def main():
    parser = argparse.ArgumentParser(description="run the mutants enabled in CI")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=float, default=600, help="seconds per mutant")
    parser.add_argument("--only", nargs="*", help="run these ids whatever their ci column says")
    parser.add_argument("--output", type=Path, default=Path(os.environ.get("CRO_BUILD", REPO / "build")) / "mutants")
    parser.add_argument("--check", action="store_true", help="only check that every row still finds its line")
    args = parser.parse_args()

    rows = read_rows(args.table)
    if args.check:
        stale = [f"{row['id']} {row['file']}:{row['line']}" for row in rows if locate(row, REPO)]
        for entry in stale:
            print(f"mutants: {entry} no longer holds its original text")
        print(f"mutants: {len(rows) - len(stale)} of {len(rows)} rows find their line")
        sys.exit(1 if stale else 0)
    # rows proved equivalent by eqy (make mutants-prove) are not waivers
    waived = [row for row in rows if row["waiver"] != "-" and not row["waiver"].startswith(PROVED)]
    if args.only:
        enabled = [row for row in rows if row["id"] in args.only]
    else:
        enabled = [row for row in rows if row["ci"] == "yes"]
    problems = []
    for row in rows:
        if row["old"] == row["new"]:
            problems.append(f"{row['id']} does not change its line")
    if len(waived) > WAIVERS_MAX:
        problems.append(f"{len(waived)} waivers, at most {WAIVERS_MAX} allowed")

    if not enabled:
        print(f"mutants: none of {len(rows)} rows enabled in CI, nothing run")
        for problem in problems:
            print(f"mutants: {problem}")
        sys.exit(1 if problems else 0)

    args.output = args.output.resolve()
    args.output.mkdir(parents=True, exist_ok=True)
    # rows that survive by design run their whole test, so they start first
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        started = {row["id"]: pool.submit(run_row, row, args.output, args.timeout)
                   for row in sorted(enabled, key=lambda row: row["waiver"] == "-")}
        results = [started[row["id"]].result() for row in enabled]

    print(f"{'id':<6} {'unit':<8} {'location':<36} {'operator':<12} {'class':<8} {'result':<14} time")
    with (args.output / "results.tsv").open("w") as table:
        for row, (result, seconds) in zip(enabled, results):
            location = f"{row['file']}:{row['line']}"
            print(f"{row['id']:<6} {row['unit']:<8} {location:<36} {row['operator']:<12} "
                  f"{row['class']:<8} {result:<14} {seconds:.0f}s")
            table.write(f"{row['id']}\t{result}\t{seconds:.0f}\n")
            if result.startswith("error"):
                lines = (args.output / f"{row['id']}.log").read_text().splitlines()
                print(f"       {lines[-1] if lines else 'no traceback written'}")

    counts = {}
    for result, _ in results:
        counts[result] = counts.get(result, 0) + 1
    killed = counts.pop("killed", 0)
    survived = counts.pop("survived", 0)
    waived_count = counts.pop("waived", 0)
    equivalent = counts.pop("equivalent", 0)
    errors = sum(counts.values())
    print(f"mutants: {killed} killed, {survived} survived, {equivalent} proved equivalent, "
          f"{waived_count} waived, "
          f"{errors} could not run, {len(rows) - len(enabled)} not in CI (logs in {args.output})")
    for problem in problems:
        print(f"mutants: {problem}")
    sys.exit(1 if survived or errors or problems else 0)


if __name__ == "__main__":
    main()
