import os
import random
import shutil
import subprocess
from pathlib import Path

import pytest

from cro_model import layout

REPO = Path(__file__).resolve().parents[3]
BUILD = Path(os.environ.get("CRO_BUILD", REPO / "build")) / "model_layout"

CHECKED = ["desc_t", "verdict_t", "flow_record_t", "cfg_t", "event_t", "pt_user_t",
           "scan_user_t", "pay_meta_t", "tcpst_in_t", "tcpst_out_t", "pipe_req_t", "ctl_req_t"]


def random_value(kind, rng):
    if isinstance(kind, int):
        return rng.getrandbits(kind)
    if isinstance(kind, layout.Array):
        return [random_value(kind.element, rng) for _ in range(kind.count)]
    return {field: random_value(sub, rng) for field, sub in kind.fields}


def leaf_paths(kind, prefix=()):
    if isinstance(kind, int):
        yield prefix, kind
    elif isinstance(kind, layout.Array):
        for index in range(kind.count):
            yield from leaf_paths(kind.element, prefix + (index,))
    else:
        for field, sub in kind.fields:
            yield from leaf_paths(sub, prefix + (field,))


def sv_path(path):
    text = ""
    for step in path:
        text += f"[{step}]" if isinstance(step, int) else f".{step}"
    return text


def test_expected_widths():
    assert layout.self_test()
    for name, width in layout.EXPECTED_WIDTHS.items():
        assert layout.STRUCTS[name].width == width, name


@pytest.mark.parametrize("name", CHECKED)
def test_round_trip(name):
    struct = layout.STRUCTS[name]
    rng = random.Random(hash(name) & 0xFFFF)
    for _ in range(20):
        value = random_value(struct, rng)
        word = struct.pack(value)
        assert word >> struct.width == 0
        assert struct.unpack(word) == value
        assert struct.pack(struct.unpack(word)) == word


def test_field_ranges():
    # every leaf owns its own bits and together they cover the struct
    for name in CHECKED:
        struct = layout.STRUCTS[name]
        covered = 0
        for path, width in leaf_paths(struct):
            high, low = struct.field_range(*path)
            assert high - low + 1 == width
            bits = ((1 << width) - 1) << low
            assert covered & bits == 0, (name, path)
            covered |= bits
        assert covered == (1 << struct.width) - 1, name


def test_layout_against_package():
    verilator = shutil.which("verilator")
    assert verilator, "verilator is not on PATH"
    BUILD.mkdir(parents=True, exist_ok=True)

    # one display per struct width and per leaf field set to ones
    lines = ["module layout_probe;", "  import cro_pkg::*;"]
    probes = []
    for index, name in enumerate(CHECKED):
        lines.append(f"  {name} v{index};")
    lines.append("  initial begin")
    for index, name in enumerate(CHECKED):
        struct = layout.STRUCTS[name]
        lines.append(f'    $display("W {name} %0d", $bits({name}));')
        for path, width in leaf_paths(struct):
            lines.append(f"    v{index} = '0;")
            lines.append(f"    v{index}{sv_path(path)} = '1;")
            lines.append(f'    $display("F {len(probes)} %h", v{index});')
            probes.append((name, path))
    lines += ["    $finish;", "  end", "endmodule", ""]
    probe_file = BUILD / "layout_probe.sv"
    probe_file.write_text("\n".join(lines))

    subprocess.run(
        [verilator, "--binary", "-Wno-fatal", "-Wno-WIDTH", "-Wno-ENUMVALUE",
         "--top-module", "layout_probe", "-Mdir", str(BUILD / "obj"),
         str(REPO / "rtl/pkg/cro_pkg.sv"), str(probe_file)],
        check=True, capture_output=True, text=True)
    result = subprocess.run([str(BUILD / "obj" / "Vlayout_probe")], check=True,
                            capture_output=True, text=True)

    widths = {}
    mismatches = []
    for line in result.stdout.splitlines():
        parts = line.split()
        if len(parts) != 3:
            continue
        if parts[0] == "W":
            widths[parts[1]] = int(parts[2])
        elif parts[0] == "F":
            name, path = probes[int(parts[1])]
            high, low = layout.STRUCTS[name].field_range(*path)
            expected = ((1 << (high - low + 1)) - 1) << low
            if int(parts[2], 16) != expected:
                mismatches.append(f"{name}{sv_path(path)}")
    for name in CHECKED:
        assert widths.get(name) == layout.STRUCTS[name].width, name
    assert not mismatches, mismatches[:20]
    assert len(probes) > 0
