#!/usr/bin/env python3
import argparse
import math
import re
import sys
from pathlib import Path

UTILIZATION = 0.40
CORE_MARGIN_UM = 2.0
# pin slots per micron of one die side with the pins on two layers, as the
# pin placer of the flow spaces them on M4 and M6 or M5 and M7, filled to 85%
PIN_SLOTS_PER_UM = 17.9
PIN_FILL = 0.85
# layout memory on ASAP7: 18 GB for 60,000 cells, and the detailed router of a
# unit with thousands of pins on a small die needs about 1 GB per 1,000 pins
MEMORY_GB_PER_KCELL = 0.3
MEMORY_GB_PER_KPIN = 1.0
MEMORY_BASE_GB = 1.0
CORNERS = ("WC", "BC")
CHECK_KEYS = ["unrouted", "drc", "instances", "macros", "die_um"] + [
    f"{kind}_{measure} {corner}" for kind in ("setup", "hold") for measure in ("wns", "tns")
    for corner in CORNERS]


def fail(message):
    print(f"pnr: {message}")
    sys.exit(1)


def synth_stat(path, top):
    """Cell count, area and port bits of the design from the Yosys statistics."""
    text = Path(path).read_text()
    areas = [float(value) for value in re.findall(r"Chip area[^:]*:\s*([0-9.]+)", text)]
    cells = [int(value) for value in re.findall(r"^\s*(\d+)\s+(?:[0-9.eE+-]+\s+)?cells\s*$", text, re.M)]
    section = text.split(f"=== {top} ===", 1)
    pins = re.search(r"^\s*(\d+)\s+(?:[0-9.eE+-]+\s+)?- port bits\s*$", section[-1], re.M)
    if not areas or not cells or len(section) < 2 or not pins:
        fail(f"{path} gives no chip area, cell count or port bits of {top}")
    return max(cells), max(areas), int(pins.group(1))


def die(args):
    cells, area, pins = synth_stat(args.stat, args.top)
    area_side = math.sqrt(area / UTILIZATION) + 2 * CORE_MARGIN_UM
    pin_side = pins / (PIN_SLOTS_PER_UM * PIN_FILL * 4)
    side = math.ceil(max(area_side, pin_side))
    memory_gb = MEMORY_BASE_GB + (MEMORY_GB_PER_KCELL * cells + MEMORY_GB_PER_KPIN * pins) / 1000
    limit_gb = args.memory_kb / 1e6
    print(f"cells={cells} area_um2={area:.1f} pins={pins} side_um={side} "
          f"limited_by={'pins' if pin_side > area_side else 'area'} "
          f"memory_gb={memory_gb:.1f} machine_gb={limit_gb:.1f} "
          f"fits={'yes' if memory_gb <= limit_gb else 'no'}")


def read_check(path):
    values = {}
    errors = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "error":
            errors.append(" ".join(fields[1:]))
        elif fields[0] in ("setup_wns", "setup_tns", "hold_wns", "hold_tns") and len(fields) == 3:
            values[f"{fields[0]} {fields[1]}"] = float(fields[2])
        elif fields[0] in ("unrouted", "drc", "instances", "macros") and len(fields) == 2:
            values[fields[0]] = int(fields[1])
        elif fields[0] == "die_um" and len(fields) == 3:
            values["die_um"] = f"{float(fields[1]):.1f} x {float(fields[2]):.1f}"
        else:
            errors.append(f"unparsed line: {line}")
    missing = [key for key in CHECK_KEYS if key not in values]
    if missing:
        errors.append("missing " + ", ".join(missing))
    return values, errors


def report(args):
    out = Path(args.pnr)
    layouts = args.layouts.split()
    everything = args.all.split()
    rows = []
    passed = 0
    for layout in layouts:
        status_file = out / layout / "status.txt"
        lines = status_file.read_text().splitlines() if status_file.exists() else []
        final = lines[-1] if lines else "fail no status"
        size = next((line[5:] for line in lines if line.startswith("size ")), "")
        cells = re.search(r"cells=(\d+)", size)
        row = {"layout": layout, "cells": f"{int(cells.group(1)):,}" if cells else "-"}
        problems = []
        if not final.startswith("done"):
            problems.append(final.removeprefix("fail "))
        else:
            check = out / layout / "check.txt"
            if not check.exists():
                problems.append("no check output")
            else:
                values, errors = read_check(check)
                problems += errors
                row.update({key: values.get(key) for key in CHECK_KEYS})
                if values.get("unrouted", 1):
                    problems.append(f"{values.get('unrouted')} nets unrouted")
                if values.get("drc", 1):
                    problems.append(f"{values.get('drc')} router DRC violations")
                for key in CHECK_KEYS:
                    if key.endswith(tuple(CORNERS)) and "wns" in key and values.get(key, -1) < 0:
                        problems.append(f"{key} {values.get(key)} ps")
        row["result"] = "PASS" if not problems else "FAIL " + "; ".join(problems)
        passed += not problems
        rows.append(row)

    def cell(value):
        if value is None:
            return "-"
        return f"{value:.1f}" if isinstance(value, float) else str(value)

    header = ["layout", "cells", "die_um", "unrouted", "drc", "setup_wns WC", "setup_wns BC",
              "hold_wns WC", "hold_wns BC", "result"]
    print(" | ".join(header))
    for row in rows:
        print(" | ".join(cell(row.get(key)) for key in header))

    gls_failed = 0
    gls = out / "gls.txt"
    gls_lines = gls.read_text().splitlines() if gls.exists() else []
    if not gls_lines:
        print("gate level: no results")
        gls_failed = 1
    for line in gls_lines:
        fields = line.split()
        if len(fields) < 3 or fields[2] not in ("PASS", "FAIL"):
            print(f"gate level: unparsed line: {line}")
            gls_failed += 1
            continue
        print(f"gate level: {line}")
        gls_failed += fields[2] != "PASS"

    subset = [layout for layout in everything if layout not in layouts]
    if subset:
        print(f"not run this time: {' '.join(subset)}")
    ok = passed == len(layouts) and not subset and not gls_failed and layouts
    print(f"pnr: {'PASS' if ok else 'FAIL'} ({passed} of {len(everything)} layouts pass, "
          f"{gls_failed} gate-level checks fail)")
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--die", action="store_true")
    parser.add_argument("--top")
    parser.add_argument("--stat")
    parser.add_argument("--memory-kb", type=int)
    parser.add_argument("--pnr")
    parser.add_argument("--layouts", default="")
    parser.add_argument("--all", default="")
    args = parser.parse_args()
    if args.die:
        die(args)
        return 0
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
