from cro_model import layout as L
from seg_random_layout import array_layout

MASK32 = 0xFFFFFFFF
LANES = 2
PLAN_W = 8
PLAN_SEQ_W = 9
ITEM_INDEX_W = 10
ITEMS = 1024
NODE_PTR_W = 21
BLOCK_PTR_W = 23
SEG_PTR_W = 18
ENTRY_W = 5
LEAF_SPAN_W = 13
SEG_ENTRIES = 8
SEG_BLOCKS_W = 10
SEG_COUNT_W = 4
NODE_WORDS = 32

ITEM_WRITE, ITEM_COMPARE, ITEM_OVERWRITE, ITEM_WORD, ITEM_COPY = range(5)
FREE_BLOCK, FREE_NODE, FREE_ARRAY = range(3)
DRAIN_NONE, DRAIN_WAIT, DRAIN_QUEUED, DRAIN_RUNNING = range(4)

seg_op_t = L.Struct("seg_op_t", [
    ("op", 3),
    ("tag", 4),
    ("flow_id", L.flow_id_t),
    ("dir", 1),
    ("port", 1),
    ("slot", L.SLOT_W),
    ("lane", 1),
    ("seg_ptr", SEG_PTR_W),
    ("seg_valid", 1),
    ("next_seq", 32),
    ("isn", 32),
    ("peer_seg_ptr", SEG_PTR_W),
    ("peer_seg_valid", 1),
    ("peer_next_seq", 32),
    ("peer_isn", 32),
    ("peer_lane", 1),
    ("peer_ctx_valid", 1),
    ("peer_cut_count", 32),
    ("open", 1),
    ("peer_open", 1),
    ("seq", 32),
    ("length", L.FRAME_LEN_W),
    ("fin", 1),
    ("policy", 1),
    ("ctx_valid", 1),
    ("cut_count", 32),
    ("detail", 32),
    ("gap", 1),
])

seg_res_t = L.Struct("seg_res_t", [
    ("tag", 4),
    ("seg_ptr", SEG_PTR_W),
    ("seg_valid", 1),
    ("next_seq", 32),
    ("action", 2),
    ("reason", L.REASON_W),
    ("plan", PLAN_W),
    ("gap", 1),
    ("end_of_stream", 1),
    ("count_needed", 1),
    ("hold_handle", 1),
    ("fin_reached", 1),
    ("stream_begun", 1),
    ("event_valid", 1),
    ("event_data", L.event_t),
])

drain_t = L.Struct("drain_t", [
    ("flow_id", L.flow_id_t),
    ("dir", 1),
    ("seg_ptr", SEG_PTR_W),
    ("leaf", NODE_PTR_W),
    ("entry", ENTRY_W),
    ("skip", 8),
    ("start", 32),
    ("stop", 32),
    ("offset", 32),
    ("cut_count", 32),
    ("gap", 1),
    ("gap_bytes", 32),
    ("end_of_stream", 1),
    ("abort", 1),
    ("dying", 1),
    ("ctx_valid", 1),
])

plan_head_t = L.Struct("plan_head_t", [
    ("flow_id", L.flow_id_t),
    ("dir", 1),
    ("array", SEG_PTR_W),
    ("seq", 32),
    ("length", L.FRAME_LEN_W),
    ("policy", 1),
    ("overlap", 1),
    ("first", ITEM_INDEX_W),
    ("items", 6),
    ("after_valid", 1),
    ("after", PLAN_SEQ_W),
])

gram_job_t = L.Struct("gram_job_t", [
    ("plan", PLAN_W),
    ("port", 1),
    ("chain", NODE_PTR_W),
    ("chain_blocks", 6),
    ("length", L.FRAME_LEN_W),
    ("after_valid", 1),
    ("after", PLAN_SEQ_W),
])

leaf_header_t = L.Struct("leaf_header_t", [
    ("spare", 64 - NODE_PTR_W - ENTRY_W - 1),
    ("next_valid", 1),
    ("next", NODE_PTR_W),
    ("count", ENTRY_W),
])

leaf_entry_t = L.Struct("leaf_entry_t", [
    ("spare", 64 - BLOCK_PTR_W - 8 - 9 - LEAF_SPAN_W),
    ("span_offset", LEAF_SPAN_W),
    ("bytes", 9),
    ("first", 8),
    ("block", BLOCK_PTR_W),
])

root_entry_t = L.Struct("root_entry_t", [
    ("spare", 64 - NODE_PTR_W - 32 - ENTRY_W),
    ("count", ENTRY_W),
    ("start", 32),
    ("leaf", NODE_PTR_W),
])

ITEM_BODY_W = 124

item_write_t = L.Struct("item_write_t", [
    ("spare", ITEM_BODY_W - L.FRAME_LEN_W - 9 - 8 - 64 - ENTRY_W - NODE_PTR_W),
    ("leaf", NODE_PTR_W),
    ("word", ENTRY_W),
    ("entry", leaf_entry_t),
    ("offset", 8),
    ("bytes", 9),
    ("src", L.FRAME_LEN_W),
])

item_overlap_t = L.Struct("item_overlap_t", [
    ("spare", ITEM_BODY_W - 2 * L.FRAME_LEN_W - 32 - NODE_PTR_W),
    ("root", NODE_PTR_W),
    ("seq", 32),
    ("bytes", L.FRAME_LEN_W),
    ("src", L.FRAME_LEN_W),
])

item_word_t = L.Struct("item_word_t", [
    ("spare", ITEM_BODY_W - 64 - ENTRY_W - NODE_PTR_W),
    ("node", NODE_PTR_W),
    ("word", ENTRY_W),
    ("value", 64),
])

item_copy_t = L.Struct("item_copy_t", [
    ("spare", ITEM_BODY_W - 2 * NODE_PTR_W - ENTRY_W - ENTRY_W - 13 - 1),
    ("header", 1),
    ("span", 13),
    ("source", NODE_PTR_W),
    ("target", NODE_PTR_W),
    ("at", ENTRY_W),
    ("count", ENTRY_W),
])

BODIES = {ITEM_WRITE: item_write_t, ITEM_COMPARE: item_overlap_t,
          ITEM_OVERWRITE: item_overlap_t, ITEM_WORD: item_word_t, ITEM_COPY: item_copy_t}

seg_header_t, seg_entry_t, ARRAY_ENTRIES = array_layout()


def decode_item(word):
    kind = word >> ITEM_BODY_W
    body = BODIES[kind].unpack(word & ((1 << ITEM_BODY_W) - 1))
    body["kind"] = kind
    return body


def decode_array(value):
    header = seg_header_t.unpack(value & ((1 << seg_header_t.width) - 1))
    entries = []
    for index in range(ARRAY_ENTRIES):
        low = seg_header_t.width + index * seg_entry_t.width
        entries.append(seg_entry_t.unpack((value >> low) & ((1 << seg_entry_t.width) - 1)))
    return header, entries


def flow_word(handle, gen):
    return (gen << L.HANDLE_W) | handle


def serial_after(a, b):
    """a is after b in 32-bit serial arithmetic."""
    return a != b and ((a - b) & MASK32) < (1 << 31)
