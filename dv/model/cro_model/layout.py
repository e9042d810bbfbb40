class Array:
    def __init__(self, element, count):
        self.element = element
        self.count = count
        self.width = _width(element) * count

    def zero(self):
        return [_zero(self.element) for _ in range(self.count)]


class Struct:
    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(_width(kind) for _, kind in fields)

        # field offsets, first declared field at the top
        self.offsets = {}
        low = self.width
        for field, kind in fields:
            low -= _width(kind)
            self.offsets[field] = (low, kind)

    def zero(self):
        return {field: _zero(kind) for field, kind in self.fields}

    def pack(self, values):
        word = 0
        for field, kind in self.fields:
            value = values.get(field, 0) if values else 0
            word = (word << _width(kind)) | _pack(kind, value)
        return word

    def unpack(self, word):
        values = {}
        for field, (low, kind) in self.offsets.items():
            values[field] = _unpack(kind, (word >> low) & ((1 << _width(kind)) - 1))
        return values

    def field_range(self, *path):
        low = 0
        kind = self
        for step in path:
            if isinstance(kind, Array):
                low += step * _width(kind.element)
                kind = kind.element
            else:
                field_low, kind = kind.offsets[step]
                low += field_low
        return low + _width(kind) - 1, low


def _width(kind):
    return kind if isinstance(kind, int) else kind.width


def _zero(kind):
    return 0 if isinstance(kind, int) else kind.zero()


def _pack(kind, value):
    if isinstance(kind, int):
        if value is None:
            value = 0
        value = int(value)
        if value < 0 or value >> kind:
            raise ValueError(f"value {value:#x} does not fit {kind} bits")
        return value
    if isinstance(kind, Array):
        word = 0
        element_width = _width(kind.element)
        for index in reversed(range(kind.count)):
            element = value[index] if value is not None and index < len(value) else None
            word = (word << element_width) | _pack(kind.element, element)
        return word
    return kind.pack(value)


def _unpack(kind, word):
    if isinstance(kind, int):
        return word
    if isinstance(kind, Array):
        element_width = _width(kind.element)
        mask = (1 << element_width) - 1
        return [_unpack(kind.element, (word >> (index * element_width)) & mask)
                for index in range(kind.count)]
    return kind.unpack(word)


# widths
DATA_W = 512
KEEP_W = 64
FRAME_LEN_W = 14
SLOT_W = 8
SEQ_W = 32
TIME_W = 24
TS_W = 32
WINDOW_W = 16
WSCALE_W = 4
WSCALE_MAX = 14
WSCALE_UNKNOWN = 15
HANDLE_W = 22
GEN_W = 10
ADDR_PAIR_W = 128
PORT_W = 16
HASH_KEY_W = 192
DIGEST_KEY_W = 384
BUCKET_W = 20
WAY_W = 2
STASH_W = 6
FCACHE_SET_W = 11
SEG_PTR_W = 18
RECORD_W = 512
REASON_W = 6
EVENT_TYPE_W = 5
EVENT_DETAIL_W = 26
POLICY_ENTRIES = 16
PLAN_W = 8
MEM_ADDR_W = 40
BLOCK_PTR_W = 23
MAX_FRAME_BYTES = 9600
RING_BEATS = 512
SLOTS = 128  # of one port, numbered in SLOT_W bits

# reason codes
REASON_NONE = 0
REASON_NON_TCP = 1
REASON_MAC_ERROR = 2
REASON_IP_CHECKSUM = 3
REASON_TCP_CHECKSUM = 4
REASON_MALFORMED = 5
REASON_UNSUPPORTED = 6
REASON_FRAGMENT = 7
REASON_NO_FLOW = 8
REASON_TABLE_FULL = 9
REASON_OUT_OF_WINDOW = 10
REASON_PAWS = 11
REASON_OVERSIZE = 12
REASON_FLOW_RESET = 13
REASON_OLD_DATA = 14
REASON_NO_BUFFER = 15
REASON_OTHER_LANE = 16
REASON_RST_INEXACT = 17
REASON_SEGMENTS_LEFT = 18

# event kinds
EVENT_OUT_OF_WINDOW = 0
EVENT_RST_INEXACT = 1
EVENT_RST_VALID = 2
EVENT_TABLE_FULL = 3
EVENT_RETRANS_DIFFER = 4
EVENT_NINTH_HOLE = 5
EVENT_PAWS = 6
EVENT_FRAG_OVERLAP = 7
EVENT_FRAG_TINY = 8
EVENT_FRAG_OVERSIZE = 9
EVENT_FRAG_TIMEOUT = 10
EVENT_QUOTA_FLUSH = 11
EVENT_PRESSURE_FLUSH = 12
EVENT_POOL_EMPTY = 13
EVENT_HANDLES_EMPTY = 14
EVENT_FRAG_TABLE_FULL = 15
EVENT_SEG_ARRAYS_EMPTY = 16
EVENT_OVERSIZE = 17

# tcp states
TCP_NONE = 0
TCP_SYN = 1
TCP_OPEN = 2
TCP_FIN = 3
TCP_CLOSED = 4
TCP_RESET = 5
TCP_PICKED = 6

# payload actions
ACTION_NONE = 0
ACTION_CUT = 1
ACTION_STORE = 2

# request sources
SOURCE_PORT0 = 0
SOURCE_PORT1 = 1
SOURCE_FRAG = 2
SOURCE_DRAIN = 3
SOURCE_AGE_PROBE = 4
SOURCE_AGE_FLUSH = 5
SOURCE_SEG_FLUSH = 6

# lookup outcomes
LOOKUP_FOUND = 0
LOOKUP_CREATED = 1
LOOKUP_ABSENT = 2
LOOKUP_REFUSED = 3

# packet classes
CLASS_CONTROL = 0
CLASS_IN_ORDER = 1
CLASS_FUTURE = 2
CLASS_PARTLY_OLD = 3
CLASS_OLD = 4
CLASS_OUTSIDE = 5
CLASS_DROPPED = 6

# segment store operations
SEG_NONE = 0
SEG_DATA = 1
SEG_FLUSH = 2
SEG_FLUSH_ALL = 3
SEG_DELETE = 4
SEG_DRAIN_END = 5
SEG_DATAGRAM = 6

# scanner beat kinds
BEAT_DATA = 0
BEAT_CONTEXT = 1
BEAT_REPLAY = 2

# overlap policy
POLICY_FIRST_WINS = 0
POLICY_LAST_WINS = 1

# tcp flag bits
FLAG_FIN = 0x01
FLAG_SYN = 0x02
FLAG_RST = 0x04
FLAG_PSH = 0x08
FLAG_ACK = 0x10
FLAG_URG = 0x20
FLAG_ECE = 0x40
FLAG_CWR = 0x80

# structs
flow_id_t = Struct("flow_id_t", [
    ("gen", GEN_W),
    ("handle", HANDLE_W),
])

flow_key_t = Struct("flow_key_t", [
    ("is_ipv6", 1),
    ("addr_pair", ADDR_PAIR_W),
    ("port_a", PORT_W),
    ("port_b", PORT_W),
])

home_t = Struct("home_t", [
    ("in_stash", 1),
    ("bucket", BUCKET_W),
    ("way", WAY_W),
    ("stash_slot", STASH_W),
])

tcp_flags_t = Struct("tcp_flags_t", [
    ("cwr", 1),
    ("ece", 1),
    ("urg", 1),
    ("ack", 1),
    ("psh", 1),
    ("rst", 1),
    ("syn", 1),
    ("fin", 1),
])

dir_state_t = Struct("dir_state_t", [
    ("next_seq", SEQ_W),
    ("isn", SEQ_W),
    ("window", WINDOW_W),
    ("wscale", WSCALE_W),
    ("syn_window", 1),
    ("ts_recent", TS_W),
    ("ts_enabled", 1),
    ("state", 3),
    ("lane", 1),
    ("lane_valid", 1),
    ("seg_ptr", SEG_PTR_W),
    ("seg_valid", 1),
    ("ctx_valid", 1),
    ("ctx_replay", 1),
    ("fin_seen", 1),
])

flow_fields_t = Struct("flow_fields_t", [
    ("valid", 1),
    ("reset_seen", 1),
    ("picked_up", 1),
    ("initiator", 1),
    ("key", flow_key_t),
    ("flow_id", flow_id_t),
    ("last_seen", TIME_W),
    ("dir1", dir_state_t),
    ("dir0", dir_state_t),
])

flow_record_t = Struct("flow_record_t", [
    ("spare", RECORD_W - flow_fields_t.width),
    ("fields", flow_fields_t),
])

event_t = Struct("event_t", [
    ("kind", EVENT_TYPE_W),
    ("flow_id", flow_id_t),
    ("dir", 1),
    ("seq", SEQ_W),
    ("detail", EVENT_DETAIL_W),
])

policy_entry_t = Struct("policy_entry_t", [
    ("valid", 1),
    ("is_ipv6", 1),
    ("prefix", 128),
    ("prefix_len", 8),
    ("policy", 1),
])

frag_info_t = Struct("frag_info_t", [
    ("is_fragment", 1),
    ("ident", 32),
    ("offset_units", 13),
    ("more", 1),
    ("l4_sum", 16),
])

desc_t = Struct("desc_t", [
    ("port", 1),
    ("slot", SLOT_W),
    ("key", flow_key_t),
    ("dir", 1),
    ("seq", SEQ_W),
    ("ack", SEQ_W),
    ("flags", tcp_flags_t),
    ("window", 16),
    ("wscale_present", 1),
    ("wscale", 4),
    ("ts_present", 1),
    ("ts_value", TS_W),
    ("payload_len", FRAME_LEN_W),
    ("payload_start", 10),
    ("policy", 1),
    ("frag", frag_info_t),
])

verdict_t = Struct("verdict_t", [
    ("slot", SLOT_W),
    ("flow_valid", 1),
    ("flow_id", flow_id_t),
    ("dir", 1),
    ("reason", REASON_W),
    ("action", 2),
    ("lane", 1),
    ("offset", SEQ_W),
    ("trim", FRAME_LEN_W),
    ("length", FRAME_LEN_W),
    ("end_of_stream", 1),
    ("abort", 1),
    ("plan", PLAN_W),
    ("gap", 1),
])

ctl_req_t = Struct("ctl_req_t", [
    ("source", 3),
    ("key", flow_key_t),
    ("flow_id", flow_id_t),
    ("dir", 1),
    ("seq", SEQ_W),
    ("detail", 32),
])

pipe_req_t = Struct("pipe_req_t", [
    ("source", 3),
    ("port", 1),
    ("slot", SLOT_W),
    ("key", flow_key_t),
    ("bucket1", BUCKET_W),
    ("bucket2", BUCKET_W),
    ("set", FCACHE_SET_W),
    ("desc", desc_t),
    ("ctl", ctl_req_t),
])

tcpst_in_t = Struct("tcpst_in_t", [
    ("req", pipe_req_t),
    ("record", flow_record_t),
    ("lookup", 2),
    ("now", TIME_W),
])

seg_dir_t = Struct("seg_dir_t", [
    ("seg_ptr", SEG_PTR_W),
    ("seg_valid", 1),
    ("next_seq", SEQ_W),
    ("isn", SEQ_W),
    ("lane", 1),
    ("open", 1),
    ("ctx_valid", 1),
    ("ctx_replay", 1),
])

tcpst_prior_t = Struct("tcpst_prior_t", [
    ("last_seen", TIME_W),
    ("ts_recent", TS_W),
    ("lane", 1),
    ("lane_valid", 1),
    ("fin_seen", 1),
])

tcpst_out_t = Struct("tcpst_out_t", [
    ("req", pipe_req_t),
    ("record", flow_record_t),
    ("write_back", 1),
    ("delete_flow", 1),
    ("recreate", 1),
    ("pkt_class", 3),
    ("reason", REASON_W),
    ("action", 2),
    ("dir", 1),
    ("lane", 1),
    ("seq", SEQ_W),
    ("offset", SEQ_W),
    ("trim", FRAME_LEN_W),
    ("length", FRAME_LEN_W),
    ("end_of_stream", 1),
    ("abort", 1),
    ("seg_op", 3),
    ("event_valid", 1),
    ("event_data", event_t),
    ("seg_dir0", seg_dir_t),
    ("seg_dir1", seg_dir_t),
    ("prior", tcpst_prior_t),
])

pay_meta_t = Struct("pay_meta_t", [
    ("flow_id", flow_id_t),
    ("dir", 1),
    ("offset", SEQ_W),
    ("length", FRAME_LEN_W),
    ("plan", PLAN_W),
    ("gap", 1),
    ("end_of_stream", 1),
    ("abort", 1),
])

pt_user_t = Struct("pt_user_t", [
    ("flow_valid", 1),
    ("flow_id", flow_id_t),
    ("dir", 1),
    ("reason", REASON_W),
])

scan_user_t = Struct("scan_user_t", [
    ("flow_id", flow_id_t),
    ("dir", 1),
    ("offset", SEQ_W),
    ("gap", 1),
    ("kind", 2),
    ("fresh", 1),
    ("end_of_stream", 1),
    ("abort", 1),
])

ctx_user_t = Struct("ctx_user_t", [
    ("flow_id", flow_id_t),
    ("dir", 1),
])

cfg_t = Struct("cfg_t", [
    ("enable", 1),
    ("midstream_pickup", 1),
    ("replay_mode", 1),
    ("replay_length", 7),
    ("bucket_log2", 5),
    ("seg_array_log2", 5),
    ("pool_blocks", BLOCK_PTR_W + 1),
    ("node_count", 22),
    ("handle_count", HANDLE_W + 1),
    ("base_flow_table", MEM_ADDR_W),
    ("base_block_pool", MEM_ADDR_W),
    ("base_link_table", MEM_ADDR_W),
    ("base_node_stack", MEM_ADDR_W),
    ("base_block_stack", MEM_ADDR_W),
    ("base_seg_array", MEM_ADDR_W),
    ("base_seg_stack", MEM_ADDR_W),
    ("base_handle_stack", MEM_ADDR_W),
    ("base_context", MEM_ADDR_W),
    ("base_frag", MEM_ADDR_W),
    ("hash_key1", HASH_KEY_W),
    ("hash_key2", HASH_KEY_W),
    ("hash_key_index", HASH_KEY_W),
    ("digest_key", DIGEST_KEY_W),
    ("tick_cycles", 32),
    ("idle_timeout", TIME_W),
    ("half_open_timeout", TIME_W),
    ("close_timeout", TIME_W),
    ("frag_timeout", TIME_W),
    ("dir_quota_blocks", BLOCK_PTR_W + 1),
    ("low_watermark", BLOCK_PTR_W + 1),
    ("high_watermark", BLOCK_PTR_W + 1),
    ("sweep_interval", 16),
    ("quantum_bytes", 16),
    ("default_policy", 1),
    ("policy_table", Array(policy_entry_t, POLICY_ENTRIES)),
    ("event_threshold", 8),
])

STRUCTS = {
    struct.name: struct
    for struct in (flow_id_t, flow_key_t, home_t, tcp_flags_t, dir_state_t, flow_fields_t,
                   flow_record_t, event_t, policy_entry_t, frag_info_t, desc_t, verdict_t,
                   ctl_req_t, pipe_req_t, tcpst_in_t, tcpst_out_t, pay_meta_t, pt_user_t,
                   scan_user_t, ctx_user_t, cfg_t)
}

# widths the package is expected to give
EXPECTED_WIDTHS = {
    "desc_t": 385,
    "verdict_t": 122,
    "flow_record_t": 512,
    "cfg_t": 3914,
    "event_t": 96,
    "pt_user_t": 40,
    "scan_user_t": 71,
    "ctx_user_t": 33,
}


def self_test():
    for name, width in EXPECTED_WIDTHS.items():
        if STRUCTS[name].width != width:
            raise AssertionError(f"{name} is {STRUCTS[name].width} bits, expected {width}")
    if flow_fields_t.width > RECORD_W:
        raise AssertionError("flow record fields exceed one dram word")
    return True
