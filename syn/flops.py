#!/usr/bin/env python3
import argparse
import functools
import json
import os
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))


def fail(message):
    print(f"flops: {message}")
    sys.exit(1)


def macro_libs():
    flow = ["make", "-C", str(FLOW_HOME), f"DESIGN_CONFIG={REPO}/syn/config.mk",
            f"WORK_HOME={tempfile.gettempdir()}/cro_flops", "--no-print-directory",
            "print-ADDITIONAL_LIBS"]
    result = subprocess.run(flow, capture_output=True, text=True)
    for line in result.stdout.splitlines():
        if line.startswith("ADDITIONAL_LIBS: "):
            return line.split(": ", 1)[1].split()
    fail("the OpenROAD flow gave no ADDITIONAL_LIBS")


def elaborate(netlist):
    # the same elaboration syn/synth.sh makes for its macro count, with processes lowered
    sources = subprocess.run(
        ["bash", "-c", "source dv/scripts/builds.sh && build_sources rtl/cro_tre.f rtl/common/macros.f"],
        cwd=REPO, capture_output=True, text=True, check=True).stdout.split()
    script = "".join(f"read_liberty -lib {lib}; " for lib in macro_libs())
    script += ("read_slang -D CRO_RAM_MACROS --ignore-assertions --keep-hierarchy --top cro_tre "
               f"-I rtl/pkg {' '.join(sources)}; hierarchy -top cro_tre; proc; opt_clean; "
               f"write_json {netlist}")
    result = subprocess.run(["yosys", "-q", "-p", script], cwd=REPO, capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0:
        fail("elaboration failed: " + (result.stderr or result.stdout).strip()[-400:])


def number(value):
    return int(value, 2) if isinstance(value, str) else int(value)


def main():
    parser = argparse.ArgumentParser(description="flip-flop bits of instances of cro_tre")
    parser.add_argument("instances", nargs="+", help="instance names under cro_tre, e.g. u_fcache")
    parser.add_argument("--depth", type=int, default=1, help="levels of children to list")
    args = parser.parse_args()

    with tempfile.TemporaryDirectory() as work:
        netlist = Path(work) / "cro_tre.json"
        elaborate(netlist)
        modules = json.loads(netlist.read_text())["modules"]

    def child(cell):
        module = modules.get(cell["type"])
        return module is not None and not module.get("attributes", {}).get("blackbox")

    # flip-flop cell widths plus arrays left in flops, over the instance and its children
    @functools.lru_cache(None)
    def bits(name):
        module = modules[name]
        total = 0
        for cell in module["cells"].values():
            kind = cell["type"]
            if kind.startswith("$") and "dff" in kind:
                total += number(cell["parameters"]["WIDTH"])
            elif kind in ("$mem", "$mem_v2"):
                total += number(cell["parameters"]["WIDTH"]) * number(cell["parameters"]["SIZE"])
            elif child(cell):
                total += bits(kind)
        for memory in module.get("memories", {}).values():
            total += number(memory["width"]) * number(memory["size"])
        return total

    def show(name, path, depth):
        print(f"{path:40s} {bits(name):9,d}")
        if depth < args.depth:
            for cell_name, cell in modules[name]["cells"].items():
                if child(cell):
                    show(cell["type"], f"{path}.{cell_name}", depth + 1)

    top = next(name for name, module in modules.items() if module.get("attributes", {}).get("top"))
    cells = modules[top]["cells"]
    for instance in args.instances:
        if instance not in cells or not child(cells[instance]):
            fail(f"no instance {instance} in cro_tre")
        show(cells[instance]["type"], instance, 0)


if __name__ == "__main__":
    main()
