#!/usr/bin/env python3
import argparse
import json
import re
import sys
from collections import Counter

SRAM_TARGET = 6_000_000
CLOCK_PERIOD = 2604

# report name and the instance the unit sits at
UNITS = [
    ("parse0", "cro_parse$cro_tre.g_port[0].u_parse"),
    ("parse1", "cro_parse$cro_tre.g_port[1].u_parse"),
    ("flow", "cro_flow$cro_tre.u_flow"),
    ("fcache", "cro_fcache$cro_tre.u_fcache"),
    ("tcpst", "cro_tcpst$cro_tre.u_tcpst"),
    ("emit", "cro_emit$cro_tre.u_emit"),
    ("mem", "cro_mem$cro_tre.u_mem"),
    ("csr", "cro_csr$cro_tre.u_csr"),
    ("age", "cro_age$cro_tre.u_age"),
    ("sweep", "cro_age_sweep$cro_tre.u_sweep"),
    ("track", "cro_age_track$cro_tre.u_track"),
    ("seg", "cro_seg$cro_tre.u_seg"),
    ("buf", "cro_buf$cro_tre.u_buf"),
    ("frag", "cro_frag$cro_tre.u_frag"),
]
TOP = "cro_tre"
MACRO = re.compile(r"^fake(?:ram7|ram|regfile)_(\d+)x(\d+)$")
RAM_WRAPPERS = ("cro_ram_1rw", "cro_ram_1r1w")


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def read_stat(path):
    """Local leaf cells and submodule instances of every module in a yosys stat report."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")
    modules = {}
    module = None
    section = None
    for line in lines:
        header = re.match(r"^=== (.+) ===$", line.strip())
        if header:
            name = header.group(1)
            module = None if name == "design hierarchy" else name
            if module is not None:
                modules[module] = (Counter(), Counter())
            section = None
            continue
        fields = line.split()
        if module is None or not fields or not fields[0].isdigit():
            continue
        name = fields[-1]
        if name in ("cells", "submodules"):
            section = name
        elif name in ("wires", "bits", "ports", "memories", "processes"):
            section = None
        elif section is not None:
            cells, submodules = modules[module]
            (cells if section == "cells" else submodules)[name] += int(fields[0])
    if TOP not in modules:
        fail(f"{path} has no section for {TOP}")
    return modules


def expand(modules, name, memo, empty=()):
    """Leaf cells of a module with its submodules included."""
    if name in empty:
        return Counter()
    if name not in memo:
        if name not in modules:
            fail(f"the stat report has no section for module {name}")
        cells, submodules = modules[name]
        total = Counter({cell: count for cell, count in cells.items() if cell not in empty})
        for child, count in submodules.items():
            for cell, number in expand(modules, child, memo, empty).items():
                total[cell] += number * count
        memo[name] = total
    return memo[name]


def sram_bits(cells):
    bits = 0
    macros = 0
    for cell, count in cells.items():
        shape = MACRO.match(cell)
        if shape:
            bits += count * int(shape.group(1)) * int(shape.group(2))
            macros += count
    return bits, macros


def read_timing(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")
    units = {}
    paths = []
    ended = False
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "unit" and len(fields) == 5:
            units[fields[1]] = (float(fields[2]), int(fields[3]), int(fields[4]))
        elif fields[0] == "path" and len(fields) == 6:
            paths.append((fields[1], float(fields[2]), int(fields[3]), fields[4], fields[5]))
        elif fields[0] == "end" and len(fields) == 1:
            ended = True
        else:
            fail(f"unexpected line in {path}: {line[:80]}")
    if not ended:
        fail(f"{path} ends before its last section")
    return units, paths


def read_rams(dump):
    """Path, wrapper, depth and width of every RAM wrapper in a slang AST dump."""
    try:
        design = json.load(open(dump))["design"]
    except (OSError, ValueError, KeyError) as error:
        fail(f"cannot read the RAM wrappers from {dump}: {error}")
    rams = []

    def parameters(members):
        return {member["name"]: member.get("value") for member in members
                if isinstance(member, dict) and member.get("kind") == "Parameter"}

    def walk(node, path):
        if isinstance(node, list):
            for item in node:
                walk(item, path)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")
        if kind == "Instance":
            body = node["body"]
            if not isinstance(body, dict):
                fail(f"{path}.{node['name']} shares its body, so the dump needs "
                     "--disable-instance-caching")
            here = f"{path}.{node['name']}" if path else node["name"]
            definition = str(body.get("definition", "")).split()[-1]
            if definition in RAM_WRAPPERS:
                values = parameters(body.get("members", []))
                try:
                    depth = int(values["DEPTH"])
                    width = int(values["WIDTH"])
                    macro = values["MACRO"] == "1'b1"
                except (KeyError, TypeError, ValueError):
                    fail(f"{here} has no readable DEPTH, WIDTH and MACRO in {dump}")
                rams.append((here, definition, depth, width, macro))
                return
            walk(body.get("members", []), here)
        elif kind == "GenerateBlockArray":
            for block in node.get("members", []):
                if isinstance(block, dict) and block.get("kind") == "GenerateBlock":
                    index = parameters(block.get("members", [])[:1])
                    if len(index) != 1:
                        fail(f"{path}.{node['name']} has an element without its loop index")
                    walk(block, f"{path}.{node['name']}[{next(iter(index.values()))}]")
        elif kind == "GenerateBlock":
            if node.get("isUninstantiated"):
                return
            walk(node.get("members", []), f"{path}.{node['name']}" if node.get("name") else path)
        elif kind == "InstanceArray":
            bounds = re.match(r"^\[(\d+):(\d+)\]$", str(node.get("range")))
            elements = node.get("members", [])
            if not bounds:
                fail(f"instance array {path}.{node['name']} has no readable range")
            first, last = int(bounds.group(1)), int(bounds.group(2))
            step = 1 if last >= first else -1
            indices = range(first, last + step, step)
            if len(indices) != len(elements):
                fail(f"instance array {path}.{node['name']} has {len(elements)} elements")
            for index, element in zip(indices, elements):
                walk(dict(element, name=f"{node['name']}[{index}]"), path)
        elif "members" in node:
            walk(node["members"], path)

    walk(design.get("members", []), "")
    if not rams:
        fail(f"{dump} holds no RAM wrapper")
    return rams


def ram_lines(unit_path, rams, elaborated, memo):
    """One line for every RAM wrapper below an instance, and its macro bits."""
    lines = []
    macro_bits = 0
    for path, wrapper, depth, width, macro in rams:
        if not path.startswith(unit_path + "."):
            continue
        name = path[len(unit_path) + 1:]
        if not macro:
            lines.append(f"  {name:58} {depth:6,} {width:5,} {depth * width:9,} {'flops':>13} "
                         f"{0:10,}")
            continue
        module = f"{wrapper}_macro${path}.g_macro.u_macro"
        cells = {cell: count for cell, count in expand(elaborated, module, memo).items()
                 if MACRO.match(cell)}
        if len(cells) != 1:
            fail(f"{module} holds {len(cells)} macro shapes, one expected")
        (cell, count), = cells.items()
        bits, _ = sram_bits(cells)
        macro_bits += bits
        shape = f"{count} x {cell.split('_', 1)[1]}"
        lines.append(f"  {name:58} {depth:6,} {width:5,} {depth * width:9,} {shape:>13} {bits:10,}")
    return lines, macro_bits


def sram_report(elaborated, rams=None):
    """Macros and SRAM bits of every unit, from the elaborated design alone."""
    memo = {}
    left = Counter(expand(elaborated, TOP, memo))
    rows = []
    for unit, module in UNITS:
        macros = expand(elaborated, module, memo)
        left.subtract(macros)
        rows.append((unit, macros))
    rows.append(("top", +left))
    if rams is not None:
        print_rams(elaborated, rams, rows, memo)
    print("cro_tre on-chip SRAM from the elaborated design")
    print()
    print(f"{'unit':8} {'macros':>7} {'SRAM bits':>10}")
    total_bits = 0
    total_macros = 0
    for unit, macros in rows:
        bits, count = sram_bits(macros)
        total_bits += bits
        total_macros += count
        print(f"{unit:8} {count:7,} {bits:10,}")
    print(f"{'total':8} {total_macros:7,} {total_bits:10,}")
    print()
    verdict = "within" if total_bits <= SRAM_TARGET else "over"
    print(f"on-chip SRAM {total_bits:,} bits in macros, {verdict} the {SRAM_TARGET:,}-bit target")


def print_rams(elaborated, rams, rows, memo):
    print("RAM wrappers of every unit (array bits are depth times width, macro bits count the")
    print("whole macros; a wrapper of at most 4,096 bits stays in flops)")
    print()
    print(f"  {'instance':58} {'depth':>6} {'width':>5} {'array bits':>9} {'macros':>13} "
          f"{'macro bits':>10}")
    paths = dict(UNITS)
    listed = set()
    for unit, macros in rows:
        unit_path = TOP if unit == "top" else paths[unit].split("$", 1)[1]
        if unit == "top":
            below = [ram for ram in rams if ram[0] not in listed]
        else:
            below = [ram for ram in rams if ram[0].startswith(unit_path + ".")]
        listed.update(ram[0] for ram in below)
        lines, bits = ram_lines(unit_path, below, elaborated, memo)
        expected, _ = sram_bits(macros)
        if bits != expected:
            fail(f"the RAM wrappers of {unit} hold {bits:,} macro bits, the unit {expected:,}")
        if lines:
            print(f"{unit}")
            print("\n".join(lines))
    print()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--macros", required=True, help="yosys stat of the elaborated design")
    parser.add_argument("--blackbox", default="", help="units left out of synthesis")
    parser.add_argument("--stat", help="yosys stat of the synthesized netlist")
    parser.add_argument("--timing")
    parser.add_argument("--rams", help="slang AST dump of the elaborated design")
    args = parser.parse_args()
    if args.stat is None and args.timing is None:
        sram_report(read_stat(args.macros), None if args.rams is None else read_rams(args.rams))
        return
    if args.stat is None or args.timing is None:
        fail("--stat and --timing go together")

    blackbox = set(args.blackbox.split())
    empty = {module for _, module in UNITS if module.split("$")[0] in blackbox}
    synthesized = read_stat(args.stat)
    elaborated = read_stat(args.macros)
    timing, paths = read_timing(args.timing)
    cell_memo = {}
    macro_memo = {}
    design_cells = expand(synthesized, TOP, cell_memo, empty)
    design_macros = expand(elaborated, TOP, macro_memo)

    rows = []
    cells_left = Counter(design_cells)
    macros_left = Counter(design_macros)
    for unit, module in UNITS:
        cells = None if module in empty else expand(synthesized, module, cell_memo, empty)
        macros = expand(elaborated, module, macro_memo)
        if cells is not None:
            cells_left.subtract(cells)
        macros_left.subtract(macros)
        rows.append((unit, cells, macros))
    rows.append(("top", +cells_left, +macros_left))

    print(f"cro_tre synthesis at the ASAP7 slow corner (WC), clock period {CLOCK_PERIOD} ps")
    if blackbox:
        print(f"left out as black boxes: {', '.join(sorted(blackbox))}")
    print()
    print(f"{'unit':8} {'cells':>9} {'macros':>7} {'SRAM bits':>10} {'worst slack ps':>15} "
          f"{'failing endpoints':>18}")
    total_cells = 0
    total_bits = 0
    total_macros = 0
    worst = None
    for unit, cells, macros in rows:
        bits, count = sram_bits(macros)
        total_bits += bits
        total_macros += count
        if cells is None:
            print(f"{unit:8} {'-':>9} {count:7,} {bits:10,} {'not synthesized':>15}")
            continue
        if unit not in timing:
            fail(f"the timing report has no section for unit {unit}")
        slack, failing, endpoints = timing[unit]
        total_cells += sum(cells.values())
        worst = slack if worst is None else min(worst, slack)
        print(f"{unit:8} {sum(cells.values()):9,} {count:7,} {bits:10,} {slack:15.1f} "
              f"{failing:>8,} of {endpoints:<7,}")
    print(f"{'total':8} {total_cells:9,} {total_macros:7,} {total_bits:10,} {worst:15.1f}")
    print()
    verdict = "within" if total_bits <= SRAM_TARGET else "over"
    print(f"on-chip SRAM {total_bits:,} bits in macros, {verdict} the {SRAM_TARGET:,}-bit target")
    print(f"worst setup slack {worst:.1f} ps, {'met' if worst >= 0 else 'failing'}")
    print()
    print("worst paths (unit, slack ps, logic depth in cells, start, end)")
    for unit, slack, depth, start, end in paths:
        print(f"{unit:8} {slack:9.1f} {depth:4} {start} -> {end}")


if __name__ == "__main__":
    main()
