import math
import os
import re
from pathlib import Path

from cro_model import layout as L

TRACE = bool(os.environ.get("SEG_RANDOM_TRACE"))
PACKAGE = Path(__file__).resolve().parents[4] / "rtl" / "seg" / "cro_seg_pkg.sv"

# widths of the named types and parameters the segment-array structs use
TYPES = {"logic": 1, "seq_t": 32, "node_ptr_t": 21, "block_ptr_t": 23, "flow_id_t": 32,
         "leaf_entry_index_t": 5, "node_word_t": 5, "drain_state_e": 2, "policy_e": 1,
         "seg_ptr_t": 18, "plan_t": 8, "slot_t": 8, "frame_len_t": 14, "handle_t": 22,
         "gen_t": 10, "action_e": 2, "reason_e": 6, "free_kind_e": 2, "mem_addr_t": 40}
KNOWN = {"SEG_BLOCKS_MAX": 961, "BLOCK_BYTES": 256, "SEG_ENTRIES": 8, "BLOCK_PTR_W": 23,
         "LEAF_SPAN_W": 13, "FRAME_LEN_W": 14, "SEQ_W": 32,
         "NODE_WORDS": 32, "PLAN_W": 8, "DATA_W": 512}


def _evaluate(text, values):
    expression = text.replace("$clog2", "clog2")
    for name in sorted(values, key=len, reverse=True):
        expression = re.sub(rf"\b{name}\b", str(values[name]), expression)
    if re.search(r"[A-Za-z_]\w*", expression.replace("clog2", "")):
        raise ValueError(f"cannot evaluate {text!r}")
    return int(eval(expression, {"clog2": lambda n: math.ceil(math.log2(n))}))


def _parameters(source):
    values = dict(KNOWN)
    for name, text in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", source):
        try:
            values[name] = _evaluate(text, values)
        except (ValueError, SyntaxError):
            pass
    return values


def _struct(source, name, values, types):
    end = re.search(r"\}\s*" + name + r"\s*;", source)
    if end is None:
        raise ValueError(f"{name} not found in {PACKAGE}")
    begin = source.rfind("typedef struct packed", 0, end.start())
    body = source[source.index("{", begin) + 1:end.start()]
    fields = []
    for line in body.splitlines():
        line = line.split("//")[0].strip().rstrip(";")
        if not line:
            continue
        declared = re.match(r"(\w+)\s*(\[([^:\]]+):0\])?\s+(\w+)$", line)
        if declared is None:
            raise ValueError(f"{name}: cannot read {line!r}")
        kind, _, high, field = declared.groups()
        if high is not None:
            width = _evaluate(high, values) + 1
        elif kind in types:
            width = types[kind]
        else:
            raise ValueError(f"{name}: unknown type {kind}")
        fields.append((field, width))
    return L.Struct(name, fields)


def array_layout():
    """The entry and header structs of a segment array, read from the package."""
    source = PACKAGE.read_text()
    values = _parameters(source)
    types = dict(TYPES)
    types["plan_seq_t"] = values["PLAN_W"] + 1
    entry = _struct(source, "seg_entry_t", values, types)
    header = _struct(source, "seg_header_t", values, types)
    entries = values.get("ARRAY_ENTRIES", values["SEG_ENTRIES"])
    if header.width + entries * entry.width > 2048:
        raise ValueError("segment array larger than 256 bytes")
    return header, entry, entries
