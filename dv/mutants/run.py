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
PROVE_COMMAND = f"{PROVED}: make mutants-prove"
PROVE_SETTINGS = ("ID", "HARNESS", "NOMATCH", "MERGE", "DEPTH")
PROVE_JOBS = 2
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "ci", "waiver"]
WAIVERS_MAX = 2

# order of the count line
RESULTS = ["killed", "survived", "proved equivalent", "not proved", "waived", "could not run"]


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


def proved(row):
    return row["waiver"].startswith(PROVED)


def argued(row):
    return row["waiver"] != "-" and not proved(row)


SETTING = re.compile(r'\s+([A-Z]+)=("[^"]*"|[^"\s]\S*)')


def proof_settings(row):
    """make variables of the proof named in a proved row's waiver, and the reason for a rejection"""
    text = row["waiver"]
    if not text.startswith(PROVE_COMMAND):
        return None, f"waiver does not begin with '{PROVE_COMMAND}'"
    settings = {}
    position = len(PROVE_COMMAND)
    while match := SETTING.match(text, position):
        name, value = match.groups()
        if name not in PROVE_SETTINGS:
            return None, f"the proof command sets {name}, which mutants-prove does not take"
        if name in settings:
            return None, f"the proof command sets {name} twice"
        settings[name] = value.strip('"')
        position = match.end()

    # a setting the pattern stops at, such as an open quote, would otherwise be read as prose
    if re.match(r"\s*[A-Z]+=", text[position:]) or text[position:position + 1] not in ("", " "):
        return None, f"the proof command does not parse after '{text[:position]}'"
    if settings.get("ID") != row["id"]:
        return None, f"the proof command names ID={settings.get('ID', '')}, not the row's own id"
    if "DEPTH" in settings and not re.fullmatch(r"[1-9][0-9]*", settings["DEPTH"]):
        return None, f"DEPTH={settings['DEPTH']} is no positive number"
    if "HARNESS" in settings and not (REPO / settings["HARNESS"]).is_file():
        return None, f"the harness {settings['HARNESS']} does not exist"
    for name in ("NOMATCH", "MERGE"):
        if name in settings and not settings[name].split():
            return None, f"{name} is empty"
    return settings, None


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


BUILD_ERROR = re.compile(r"^(%Error|make(\[\d+\])?: \*\*\*)", re.MULTILINE)


def build_failed(build):
    # The top-level benches build in sim/top and simulate in sim/top_<case>, so test.log is no
    # sign of a good build. The binary named by the default target of Vtop.mk is looked for instead.
    for log in (build / "sim").glob("*/build.log"):
        folder = log.parent
        makefile = folder / "Vtop.mk"
        target = re.search(r"^default:\s*(\S+)", makefile.read_text(), re.MULTILINE) if makefile.is_file() else None
        if target is None or not (folder / target.group(1)).is_file():
            return True
        if BUILD_ERROR.search(log.read_text(errors="replace")):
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


def end_group(process):
    # eqy runs every task in a process group of its own and stops them on SIGTERM, so the
    # group is given a few seconds before SIGKILL
    try:
        os.killpg(process.pid, signal.SIGTERM)
    except ProcessLookupError:
        pass
    limit = time.monotonic() + 10
    while time.monotonic() < limit:
        process.poll()
        try:
            os.killpg(process.pid, 0)
        except ProcessLookupError:
            break
        time.sleep(0.2)
    else:
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    process.wait()


def supervise(command, cwd, environment, handle, start, timeout, stop=lambda: None):
    """Exit status of the command, or None and the reason it was ended early."""
    process = subprocess.Popen(command, cwd=cwd, env=environment, stdout=handle,
                               stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                               start_new_session=True)
    while True:
        try:
            return process.wait(timeout=2), None
        except subprocess.TimeoutExpired:
            reason = stop()
            if reason is None and time.monotonic() - start > timeout:
                reason = "timeout"
            if reason is not None:
                end_group(process)
                return None, reason


def guarded(task, row, output, log, *args):
    # any failure of the runner itself is reported as a check that could not run
    try:
        return task(row, output, *args)
    except Exception as error:
        with (output / log).open("a") as handle:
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

    # A bench module runs every case even after one has failed, so the first failed case
    # ends the run. It is a kill as the pytest failure would be, only sooner.
    failed = []

    def stop():
        failed[:] = [case_failed(build)]
        return "failed case" if failed[0] else None

    with log.open("w") as handle:
        status, reason = supervise(command, tree, environment, handle, start, timeout, stop)
        if reason == "failed case":
            handle.write(f"stopped after the failed case {failed[0]}\n")
    seconds = time.monotonic() - start
    if reason == "failed case":
        shutil.rmtree(tree, ignore_errors=True)
        return "killed", seconds
    if reason:
        return reason, seconds

    broken = status == 1 and build_failed(build)
    # a survivor's copy is kept to be looked at, every other copy only fills the disk
    if status == 1 and not broken or status == 0 and row["waiver"] != "-":
        shutil.rmtree(tree, ignore_errors=True)
    if status == 0:
        return "passed", seconds
    if broken:
        return "build error", seconds
    if status == 1:
        return "killed", seconds
    return f"pytest exit {status}", seconds


def run_proof(row, output, settings, timeout):
    start = time.monotonic()
    folder = output / "proofs"
    shutil.rmtree(folder / "mutants-prove" / row["id"], ignore_errors=True)
    folder.mkdir(parents=True, exist_ok=True)
    command = (["make", "--no-print-directory", "-C", str(REPO), "mutants-prove"]
               + [f"{name}={value}" for name, value in settings.items()]
               + [f"PYTHON={sys.executable}", f"JOBS={PROVE_JOBS}"])
    environment = dict(os.environ, CRO_BUILD=str(folder))
    log = output / f"{row['id']}.prove.log"
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        status, reason = supervise(command, REPO, environment, handle, start, timeout)
    seconds = time.monotonic() - start
    if reason:
        return reason, seconds

    # eqy exits with 0 only when every partition passed, and the summary line is asked for as well
    passed = status == 0 and "Successfully proved designs equivalent" in log.read_text(errors="replace")
    return ("passed" if passed else "failed"), seconds


def verdict(row, test, proof):
    """Result of a row and its count, from the outcomes of its test and its proof."""
    if test in ("killed", "passed") and proved(row):
        if proof != "passed":
            return "not proved", "not proved"
        if test == "killed":
            # an equivalence that a test disproves leaves the waiver or the harness wrong
            return "killed though proved", "not proved"
        return "proved equivalent", "proved equivalent"
    if test == "killed":
        return "killed", "killed"
    if test == "passed":
        if argued(row):
            return "waived", "waived"
        return "survived", "survived"
    if test == "waiver rejected":
        return test, "not proved"
    return test, "could not run"


def report(enabled, outcomes, output):
    """Prints a line per row run and returns the count of each result."""
    counts = dict.fromkeys(RESULTS, 0)
    print(f"{'id':<6} {'unit':<8} {'location':<36} {'operator':<12} {'class':<8} "
          f"{'test':<16} {'proof':<16} result")
    with (output / "results.tsv").open("w") as table:
        for row in enabled:
            (test, test_seconds), (proof, proof_seconds) = outcomes[row["id"]]
            result, count = verdict(row, test, proof)
            counts[count] += 1
            location = f"{row['file']}:{row['line']}"
            test_text = f"{test} {test_seconds:.0f}s" if test != "waiver rejected" else "-"
            proof_text = f"{proof} {proof_seconds:.0f}s" if proof else "-"
            print(f"{row['id']:<6} {row['unit']:<8} {location:<36} {row['operator']:<12} "
                  f"{row['class']:<8} {test_text:<16} {proof_text:<16} {result}")
            table.write(f"{row['id']}\t{result}\t{test}\t{test_seconds:.0f}\t{proof or '-'}\t{proof_seconds:.0f}\n")
            for outcome, log in ((test, f"{row['id']}.log"), (proof or "", f"{row['id']}.prove.log")):
                if outcome.startswith("error"):
                    lines = (output / log).read_text().splitlines()
                    print(f"       {lines[-1] if lines else 'no traceback written'}")
    return counts


def main():
    parser = argparse.ArgumentParser(description="run the mutants enabled in CI")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=float, default=900, help="seconds per mutant and per proof")
    parser.add_argument("--only", nargs="*", help="run these ids whatever their ci column says")
    parser.add_argument("--output", type=Path, default=Path(os.environ.get("CRO_BUILD", REPO / "build")) / "mutants")
    parser.add_argument("--check", action="store_true",
                        help="only check that every row still finds its line and every proof command parses")
    args = parser.parse_args()

    rows = read_rows(args.table)
    settings = {}
    rejected = {}
    for row in rows:
        if proved(row):
            settings[row["id"]], problem = proof_settings(row)
            if problem:
                rejected[row["id"]] = problem

    if args.check:
        stale = [f"{row['id']} {row['file']}:{row['line']}" for row in rows if locate(row, REPO)]
        for entry in stale:
            print(f"mutants: {entry} no longer holds its original text")
        for name, problem in rejected.items():
            print(f"mutants: {name}: {problem}")
        print(f"mutants: {len(rows) - len(stale)} of {len(rows)} rows find their line, "
              f"{len(settings) - len(rejected)} of {len(settings)} proof commands parse")
        sys.exit(1 if stale or rejected else 0)

    # table checks, which fail the run whichever rows are chosen
    problems = [f"{name}: {problem}" for name, problem in rejected.items()]
    for row in rows:
        if row["old"] == row["new"]:
            problems.append(f"{row['id']} does not change its line")
    waived = [row["id"] for row in rows if argued(row)]
    if len(waived) > WAIVERS_MAX:
        problems.append(f"{len(waived)} rows waived on an argument, at most {WAIVERS_MAX} allowed")

    if args.only:
        known = {row["id"] for row in rows}
        problems += [f"{name} is not in the table" for name in args.only if name not in known]
        enabled = [row for row in rows if row["id"] in args.only]
    else:
        enabled = [row for row in rows if row["ci"] == "yes"]
    chosen = {row["id"] for row in enabled}
    outside = [row["id"] for row in rows if row["ci"] != "yes" and row["id"] not in chosen]
    left_out = len(rows) - len(enabled) - len(outside)

    proofs = [row for row in enabled if proved(row) and row["id"] not in rejected]
    if proofs and shutil.which("eqy") is None:
        print(f"mutants: eqy is not on PATH, so the proofs of {' '.join(row['id'] for row in proofs)} cannot run")
        sys.exit(1)

    counts = dict.fromkeys(RESULTS, 0)
    args.output = args.output.resolve()
    if enabled:
        args.output.mkdir(parents=True, exist_ok=True)
        # proofs first, then the tests that run whole because their rows survive by design
        with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            proving = {row["id"]: pool.submit(guarded, run_proof, row, args.output, f"{row['id']}.prove.log",
                                              settings[row["id"]], args.timeout) for row in proofs}
            testing = {row["id"]: pool.submit(guarded, run_mutant, row, args.output, f"{row['id']}.log",
                                              args.timeout)
                       for row in sorted(enabled, key=lambda row: row["waiver"] == "-")
                       if row["id"] not in rejected}
            outcomes = {}
            for row in enabled:
                name = row["id"]
                test = testing[name].result() if name in testing else ("waiver rejected", 0.0)
                proof = proving[name].result() if name in proving else (None, 0.0)
                outcomes[name] = (test, proof)
        counts = report(enabled, outcomes, args.output)

    if outside:
        print(f"mutants: not in CI: {' '.join(outside)}")
    if waived:
        print(f"mutants: waived on an argument: {' '.join(waived)}")
    for problem in problems:
        print(f"mutants: {problem}")
    results = ", ".join(f"{counts[name]} {name}" for name in RESULTS)
    table = f"{len(rows)} row" + ("" if len(rows) == 1 else "s")
    print(f"mutants: {table}, {len(enabled)} run ({results}), {left_out} left out by --only, "
          f"{len(outside)} not in CI, {len(waived)} of at most {WAIVERS_MAX} waived on an argument"
          + (f" (logs in {args.output})" if enabled else ""))
    failed = counts["survived"] + counts["not proved"] + counts["could not run"]
    sys.exit(1 if failed or problems else 0)


if __name__ == "__main__":
    main()
