#!/usr/bin/env python3
import argparse
import fnmatch
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from collections import Counter
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
HERE = REPO / "dv" / "coverage"
EXCLUSIONS = HERE / "exclusions.tsv"
SHORTFALL = HERE / "expected_shortfall.txt"
BENCH_WRITER = REPO / "dv" / "tests" / "top" / "top_cover.py"
TARGET = 90.0
FINGERPRINTED = ("rtl", "dv")
SKIPPED = {"__pycache__", ".pytest_cache"}


class Failure(Exception):
    pass


def fingerprint():
    paths = []
    for top in FINGERPRINTED:
        for folder, names, files in os.walk(REPO / top):
            # the exclusions and declared shortfalls are read at report time
            names[:] = [name for name in names if name not in SKIPPED and Path(folder) / name != HERE]
            paths += [Path(folder) / name for name in files if not name.endswith(".pyc")]
    digest = hashlib.sha256()
    for path in sorted(paths):
        digest.update(str(path.relative_to(REPO)).encode() + b"\0")
        digest.update(path.read_bytes())
    return digest.hexdigest()


def run_tool(command, log):
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except FileNotFoundError:
        raise Failure(f"{command[0]} is not on PATH")
    log.write(f"$ {' '.join(map(str, command))}\n{result.stdout}{result.stderr}\n")
    if result.returncode != 0:
        lines = (result.stderr + result.stdout).strip().splitlines()
        errors = [line for line in lines if "ERROR" in line or "Error" in line]
        raise Failure(f"{Path(command[0]).name} exit {result.returncode}: "
                      f"{(errors or lines or ['no output'])[0].strip()}")
    return result.stdout


# stamp written by make test
def start_run(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    (folder / "run.json").write_text(json.dumps({"tree": fingerprint(), "started": time.time()}))


def finish_run(folder, status):
    stamp = folder / "run.json"
    run = json.loads(stamp.read_text())
    run.update(status=status, finished=time.time())
    stamp.write_text(json.dumps(run))


def check_run(folder):
    stamp = folder / "run.json"
    if not stamp.exists():
        raise Failure(f"no coverage data, {stamp} is missing (run make test first)")
    try:
        run = json.loads(stamp.read_text())
        started, status, tree = run["started"], run["status"], run["tree"]
    except (ValueError, KeyError):
        raise Failure(f"{stamp} is incomplete, make test did not finish")
    if status != 0:
        raise Failure(f"the make test that collected the data ended with pytest exit {status}")
    if tree != fingerprint():
        raise Failure("the data is stale, rtl/ or dv/ changed after the make test that collected it")
    data = sorted(folder.glob("*.dat"))
    if not data:
        raise Failure(f"make test wrote no coverage data into {folder}")
    old = [path.name for path in data if path.stat().st_mtime < started]
    if old:
        raise Failure(f"{len(old)} data files are older than the make test, first {old[0]}")
    return data


# exclusions and declared shortfalls
def read_table(path, columns):
    rows = []
    if not path.exists():
        raise Failure(f"{path.relative_to(REPO)} is missing")
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("\t")]
        if len(fields) != columns or not all(fields):
            raise Failure(f"{path.relative_to(REPO)} line {number}: {columns} tab-separated fields "
                          f"expected, every one filled, the last the reason")
        rows.append((number, fields))
    return rows


def read_exclusions():
    files, lines = [], []
    for number, (kind, pattern, reason) in read_table(EXCLUSIONS, 3):
        if kind == "file":
            if not any(fnmatch.fnmatch(str(path.relative_to(REPO)), pattern)
                       for path in (REPO / "rtl").rglob("*.sv")):
                raise Failure(f"exclusions line {number}: {pattern} matches no file under rtl/")
            files.append((pattern, reason))
        elif kind == "lines":
            try:
                re.compile(pattern)
            except re.error as error:
                raise Failure(f"exclusions line {number}: {pattern} is no regular expression ({error})")
            lines.append((pattern, reason))
        else:
            raise Failure(f"exclusions line {number}: kind {kind!r} is neither file nor lines")
    return files, lines


def read_shortfalls():
    declared = {}
    for number, (item, measured, reason) in read_table(SHORTFALL, 3):
        if item in declared:
            raise Failure(f"expected_shortfall.txt line {number}: {item} is declared twice")
        declared[item] = (measured, reason)
    return declared


# line and branch totals
SUMMARY = re.compile(r"^\s*(lines|branches)\.+: (?:[\d.]+% \((\d+) of (\d+) \w+\)|no data found)$")


def summary(info, log):
    totals = {}
    for line in run_tool(["lcov", "--summary", str(info), "--branch-coverage"], log).splitlines():
        match = SUMMARY.match(line)
        if match:
            hit, found = match.group(2), match.group(3)
            totals[match.group(1)] = (int(hit), int(found)) if found else (0, 0)
    if set(totals) != {"lines", "branches"}:
        raise Failure(f"lcov --summary of {info.name} gave no line or branch total")
    return totals


def percent(hit, found):
    return 100.0 * hit / found if found else 0.0


# cover properties in the merged database
def read_points(merged):
    points = Counter()
    for number, line in enumerate(merged.read_text(errors="replace").splitlines(), start=1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise Failure(f"{merged.name} line {number} cannot be parsed")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("t") != "user":
            continue
        # a parameterized checker is named with its specialization, cro_x_chk__W8
        module = fields.get("page", "").rsplit("/", 1)[-1].split("__")[0]
        points[f"{module}.{fields.get('o', '?')}"] += int(match.group(2))
    return points


def declared_points():
    names = set()
    for path in sorted((REPO / "dv" / "chk").glob("*.sv")):
        text = re.sub(r"//.*", "", path.read_text())
        module = re.search(r"^\s*module\s+(\w+)", text, re.M)
        for label in re.findall(r"(\w+)\s*:\s*cover\s+property\b", text):
            names.add(f"{module.group(1)}.{label}")
    return names


# counts of the top-level bench
def read_bench(folder, data, build):
    bench = folder / "bench"
    if not BENCH_WRITER.exists():
        return None
    wanted = set()
    for path in data:
        case = re.search(r"__(top_[\w.-]+)\.dat$", path.name)
        if not case:
            continue
        results = build / "sim" / case.group(1) / "results.xml"
        if not results.exists():
            raise Failure(f"{results} is missing, so the bench counts of {case.group(1)} cannot be matched")
        wanted.update(testcase.get("name") for testcase in ElementTree.parse(results).iter("testcase")
                      if testcase.find("skipped") is None)
    files = sorted(bench.glob("*.json")) if bench.exists() else []
    if not files:
        raise Failure(f"no bench counts in {bench}")
    missing = sorted(wanted - {path.stem for path in files})
    if missing:
        raise Failure(f"{len(missing)} top-level tests wrote no bench counts, first {missing[0]}")
    total = {}
    for path in files:
        try:
            table = json.loads(path.read_text())
            for point, bins in table.items():
                for name, count in bins.items():
                    if not isinstance(count, int) or count < 0:
                        raise ValueError(f"{point}: {name} is {count!r}")
                    total.setdefault(point, Counter())[name] += count
        except (ValueError, AttributeError) as error:
            raise Failure(f"bench counts {path.name} cannot be read: {error}")
    return total


class Verdicts:
    def __init__(self, declared):
        self.declared = declared
        self.used = set()
        self.failures = []
        self.known = []

    def judge(self, item, met, value):
        self.used.add(item)
        if item in self.declared:
            if met:
                self.failures.append(f"{item} is declared short ({self.declared[item][0]}) but "
                                     f"measures {value}")
                return "met, declared short"
            self.known.append(f"{item}: {value}, {self.declared[item][1]}")
            return "not met, known issue"
        if not met:
            self.failures.append(f"{item} measures {value}")
            return "not met"
        return "met"

    def unused(self):
        return sorted(set(self.declared) - self.used)


def report(build, output, jobs):
    folder = build / "coverage"
    work = folder / "report"
    data = check_run(folder)
    exclusions, omitted = read_exclusions()
    verdicts = Verdicts(read_shortfalls())
    if work.exists():
        shutil.rmtree(work)
    work.mkdir()
    log = (work / "tools.log").open("w")

    merged = work / "merged.dat"
    run_tool(["verilator_coverage", "--write", str(merged)] + [str(path) for path in data], log)
    everything = work / "all.info"
    run_tool(["verilator_coverage", "--write-info", str(everything), str(merged)], log)

    # shipped rtl only, then the exclusions
    shipped = work / "rtl.info"
    run_tool(["lcov", "--branch-coverage", "--extract", str(everything), f"{REPO}/rtl/*",
              "-o", str(shipped)], log)
    # a module that no simulation built would otherwise count as nothing rather than as missed
    present = {line[3:].strip() for line in shipped.read_text().splitlines() if line.startswith("SF:")}
    unseen = [str(path.relative_to(REPO)) for path in sorted((REPO / "rtl").rglob("*.sv"))
              if str(path) not in present and not any(
                  fnmatch.fnmatch(str(path.relative_to(REPO)), pattern) for pattern, _ in exclusions)]
    if unseen:
        raise Failure(f"no coverage data for {len(unseen)} files under rtl/, first {unseen[0]}")
    removed = work / "removed.info"
    command = ["lcov", "--branch-coverage", "--add-tracefile", str(shipped), "-o", str(removed)]
    if exclusions:
        # a file without data (none of its builds ran) leaves its pattern unused
        command = ["lcov", "--branch-coverage", "--ignore-errors", "unused", "--remove", str(shipped)]
        command += [f"{REPO}/{pattern}" for pattern, _ in exclusions] + ["-o", str(removed)]
    run_tool(command, log)
    kept = work / "kept.info"
    command = ["lcov", "--branch-coverage", "--add-tracefile", str(removed), "-o", str(kept)]
    # lcov reads the source for --omit-lines only in the languages it knows, so .sv is named as one
    if omitted:
        command += ["--rc", "c_file_extensions=sv"]
    for pattern, _ in omitted:
        command += ["--omit-lines", pattern]
    run_tool(command, log)

    totals = summary(kept, log)
    sources = sorted({line[3:].strip() for line in kept.read_text().splitlines()
                      if line.startswith("SF:")})
    units = sorted({Path(source).relative_to(REPO / "rtl").parts[0] for source in sources})

    def unit_totals(unit):
        extract = work / f"unit_{unit}.info"
        run_tool(["lcov", "--branch-coverage", "--extract", str(kept), f"{REPO}/rtl/{unit}/*",
                  "-o", str(extract)], log)
        return unit, summary(extract, log)

    with ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        per_unit = dict(pool.map(unit_totals, units))
    run_tool(["lcov", "--list", str(kept), "--branch-coverage"], log)
    run_tool(["genhtml", "--branch-coverage", "-q", "-o", str(work / "html"), str(kept)], log)

    lines = [f"coverage of the shipped RTL under rtl/ from {len(data)} simulations of make test",
             f"target {TARGET:.0f}% of lines and of branches", ""]
    lines.append(f"{'figure':<12} {'hit':>8} {'of':>8} {'percent':>8}  result")
    for figure in ("lines", "branches"):
        hit, found = totals[figure]
        value = f"{percent(hit, found):.1f}%"
        verdict = verdicts.judge(figure, found > 0 and percent(hit, found) >= TARGET, value)
        lines.append(f"{figure:<12} {hit:>8} {found:>8} {value:>8}  {verdict}")

    lines += ["", f"{'unit':<10} {'lines':>16} {'percent':>8} {'branches':>16} {'percent':>8}"]
    for unit, unit_total in per_unit.items():
        line_hit, line_found = unit_total["lines"]
        branch_hit, branch_found = unit_total["branches"]
        lines.append(f"{unit:<10} {f'{line_hit} of {line_found}':>16} "
                     f"{percent(line_hit, line_found):>7.1f}% "
                     f"{f'{branch_hit} of {branch_found}':>16} "
                     f"{percent(branch_hit, branch_found):>7.1f}%")

    lines += ["", "excluded (dv/coverage/exclusions.tsv)"]
    lines += [f"  {pattern}: {reason}" for pattern, reason in exclusions + omitted]

    # cover properties of the bound checkers
    points = read_points(merged)
    missing = sorted(declared_points() - set(points))
    if missing:
        raise Failure(f"{len(missing)} cover properties have no data, first {missing[0]}")
    lines += ["", f"{'cover property':<58} {'hits':>10}  result"]
    for name in sorted(points):
        verdict = verdicts.judge(f"cover {name}", points[name] > 0, points[name])
        lines.append(f"{name:<58} {points[name]:>10}  {verdict}")

    bench = read_bench(folder, data, build)
    if bench is None:
        lines += ["", f"bench counts: none read, {BENCH_WRITER.relative_to(REPO)} is not in this tree"]
    else:
        lines += ["", f"{'bench point and bin':<58} {'count':>10}  result"]
        for point in sorted(bench):
            for name, count in bench[point].items():
                verdict = verdicts.judge(f"bench {point}: {name}", count > 0, count)
                lines.append(f"{f'{point}: {name}':<58} {count:>10}  {verdict}")

    for item in verdicts.unused():
        verdicts.failures.append(f"{item} is declared short but was not measured")
    lines.append("")
    for known in verdicts.known:
        lines.append(f"known issue: {known}")
    for failure in verdicts.failures:
        lines.append(f"FAIL: {failure}")
    lines.append(f"coverage: {'FAIL' if verdicts.failures else 'ok'}, lines "
                 f"{percent(*totals['lines']):.1f}%, branches {percent(*totals['branches']):.1f}%, "
                 f"{sum(1 for count in points.values() if count)} of {len(points)} cover properties "
                 f"hit, {len(verdicts.known)} known issues")
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text("\n".join(lines) + "\n")
    log.close()
    return lines, not verdicts.failures


def main():
    parser = argparse.ArgumentParser(description="line, branch and cover-point report of make test")
    parser.add_argument("--build", type=Path, default=Path(os.environ.get("CRO_BUILD", REPO / "build")))
    parser.add_argument("--start", action="store_true", help="clear the data and stamp the tree")
    parser.add_argument("--finish", type=int, metavar="STATUS", help="record the pytest exit status")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    build = args.build.resolve()
    folder = build / "coverage"
    if args.start:
        start_run(folder)
        return 0
    if args.finish is not None:
        finish_run(folder, args.finish)
        return 0
    output = build / "results" / "coverage.txt"
    try:
        lines, passed = report(build, output, args.jobs)
    except Failure as error:
        print(f"coverage: FAIL: {error}")
        return 1
    for line in lines:
        if line.startswith(("lines ", "branches ", "known issue", "FAIL", "coverage:")):
            print(line)
    print(f"coverage: report in {output}, annotated sources in {build / 'coverage' / 'report' / 'html'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
