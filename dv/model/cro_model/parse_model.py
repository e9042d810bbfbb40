from . import layout as L
from .toeplitz import digest128

PARSE_WINDOW = 256
TPIDS = (0x8100, 0x88A8)
ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_IPV6 = 0x86DD
IPV6_WALKED = (0, 43, 60, 44)
IPV6_UNSUPPORTED = (50, 51, 135, 139, 140, 253, 254)
IPV6_MAX_EXTENSIONS = 8
ROUTING_TYPE0 = 0
ROUTING_SEGMENT = 4


class Reject(Exception):
    def __init__(self, reason):
        super().__init__(reason)
        self.reason = reason


def ones_sum(data, start=0):
    total = start
    if len(data) & 1:
        data = bytes(data) + b"\x00"
    for index in range(0, len(data), 2):
        total += (data[index] << 8) | data[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def endpoint_value(address, port):
    return (address << 16) | port


def canonical_key(is_ipv6, source, destination, source_port, destination_port, cfg):
    if endpoint_value(source, source_port) <= endpoint_value(destination, destination_port):
        direction = 0
        address_a, port_a, address_b, port_b = source, source_port, destination, destination_port
    else:
        direction = 1
        address_a, port_a, address_b, port_b = destination, destination_port, source, source_port
    if is_ipv6:
        pair = digest128(cfg["digest_key"], address_a, address_b)
    else:
        pair = (address_a << 32) | address_b
    key = {"is_ipv6": int(is_ipv6), "addr_pair": pair, "port_a": port_a, "port_b": port_b}
    return key, direction


def policy_lookup(cfg, is_ipv6, destination):
    best_length = -1
    policy = cfg["default_policy"]
    bits = 128 if is_ipv6 else 32
    for entry in cfg["policy_table"]:
        if not entry["valid"] or entry["is_ipv6"] != int(is_ipv6):
            continue
        length = entry["prefix_len"]
        if length > bits:
            continue
        prefix = entry["prefix"] & ((1 << bits) - 1)
        shift = bits - length
        if (destination >> shift) != (prefix >> shift):
            continue
        if length > best_length:
            best_length = length
            policy = entry["policy"]
    return policy


class ParseResult:
    def __init__(self, kind, reason):
        self.kind = kind
        self.reason = reason
        self.desc = None
        self.payload = b""
        self.unchecked = set()


class Frame:
    def __init__(self, data):
        self.data = bytes(data)

    def need(self, end):
        if end > len(self.data):
            raise Reject(L.REASON_MALFORMED)

    def u8(self, offset):
        self.need(offset + 1)
        return self.data[offset]

    def u16(self, offset):
        self.need(offset + 2)
        return int.from_bytes(self.data[offset:offset + 2], "big")

    def u32(self, offset):
        self.need(offset + 4)
        return int.from_bytes(self.data[offset:offset + 4], "big")

    def number(self, offset, size):
        self.need(offset + size)
        return int.from_bytes(self.data[offset:offset + size], "big")


def parse_options(frame, start, end, desc):
    offset = start
    while offset < end:
        kind = frame.data[offset]
        if kind == 0:
            break
        if kind == 1:
            offset += 1
            continue
        if offset + 1 >= end:
            raise Reject(L.REASON_MALFORMED)
        length = frame.data[offset + 1]
        if length < 2 or offset + length > end:
            raise Reject(L.REASON_MALFORMED)
        if kind == 3 and length == 3:
            desc["wscale_present"] = 1
            desc["wscale"] = min(frame.data[offset + 2], L.WSCALE_MAX)
        elif kind == 8 and length == 10:
            desc["ts_present"] = 1
            desc["ts_value"] = int.from_bytes(frame.data[offset + 2:offset + 6], "big")
        offset += length


def parse_tcp_header(frame, l4, ip_end, desc):
    if l4 + 20 > ip_end:
        raise Reject(L.REASON_MALFORMED)
    data_offset = frame.u8(l4 + 12) >> 4
    header_end = l4 + 4 * data_offset
    if data_offset < 5 or header_end > ip_end or header_end > PARSE_WINDOW:
        raise Reject(L.REASON_MALFORMED)
    desc["seq"] = frame.u32(l4 + 4)
    desc["ack"] = frame.u32(l4 + 8)
    desc["flags"] = L.tcp_flags_t.unpack(frame.u8(l4 + 13))
    desc["window"] = frame.u16(l4 + 14)
    parse_options(frame, l4 + 20, header_end, desc)
    return frame.u16(l4), frame.u16(l4 + 2), header_end


# the fragment check comes first, so a bad tcp header still gives REASON_FRAGMENT
def fragment_tcp_fields(frame, l4, ip_end, desc):
    if l4 + 20 > ip_end:
        return 0, 0, 0
    data_offset = frame.data[l4 + 12] >> 4
    header_end = l4 + 4 * data_offset
    if data_offset < 5 or header_end > ip_end or header_end > PARSE_WINDOW:
        return 0, 0, 0
    desc["seq"] = frame.u32(l4 + 4)
    desc["ack"] = frame.u32(l4 + 8)
    desc["flags"] = L.tcp_flags_t.unpack(frame.u8(l4 + 13))
    desc["window"] = frame.u16(l4 + 14)
    options = {"wscale_present": 0, "wscale": 0, "ts_present": 0, "ts_value": 0}
    try:
        parse_options(frame, l4 + 20, header_end, options)
    except Reject:
        options = {"wscale_present": 0, "wscale": 0, "ts_present": 0, "ts_value": 0}
    desc.update(options)
    return frame.u16(l4), frame.u16(l4 + 2), data_offset


# (segments left, final destination or None) of a routing header; the pseudo-header takes the
# final destination (RFC 8200, 8.1), which is the last address of a type 0 header and segment
# list entry 0 of a segment routing header (RFC 8754)
def routing_destination(frame, start):
    length = frame.u8(start + 1)
    kind = frame.u8(start + 2)
    segments_left = frame.u8(start + 3)
    if length < 2 or kind not in (ROUTING_TYPE0, ROUTING_SEGMENT):
        return segments_left, None
    if kind == ROUTING_SEGMENT:
        return segments_left, frame.number(start + 8, 16)
    return segments_left, frame.number(start + 16 * (length // 2) - 8, 16)


def parse_frame(data, mac_error, cfg, port=0):
    if len(data) > L.MAX_FRAME_BYTES:
        return ParseResult("drop", L.REASON_OVERSIZE)
    if mac_error:
        return ParseResult("bypass", L.REASON_MAC_ERROR)
    try:
        return _parse(Frame(data), cfg, port)
    except Reject as reject:
        return ParseResult("bypass", reject.reason)


def _parse(frame, cfg, port):
    # ethernet and vlan tags
    offset = 12
    ethertype = frame.u16(offset)
    for _ in range(2):
        if ethertype not in TPIDS:
            break
        offset += 4
        ethertype = frame.u16(offset)
    l3 = offset + 2
    desc = L.desc_t.zero()
    desc["port"] = port
    fragment = None

    if ethertype == ETHERTYPE_IPV4:
        is_ipv6 = False
        frame.need(l3 + 20)
        version_ihl = frame.u8(l3)
        header_len = 4 * (version_ihl & 0xF)
        total_len = frame.u16(l3 + 2)
        if version_ihl >> 4 != 4 or header_len < 20:
            raise Reject(L.REASON_MALFORMED)
        frame.need(l3 + header_len)
        if total_len < header_len or l3 + total_len > len(frame.data):
            raise Reject(L.REASON_MALFORMED)
        if ones_sum(frame.data[l3:l3 + header_len]) != 0xFFFF:
            raise Reject(L.REASON_IP_CHECKSUM)
        ip_end = l3 + total_len
        protocol = frame.u8(l3 + 9)
        flags_offset = frame.u16(l3 + 6)
        more = (flags_offset >> 13) & 1
        frag_offset = flags_offset & 0x1FFF
        if more or frag_offset:
            fragment = {"is_fragment": 1, "ident": frame.u16(l3 + 4),
                        "offset_units": frag_offset, "more": more}
        source = frame.u32(l3 + 12)
        destination = frame.u32(l3 + 16)
        l4 = l3 + header_len
        if l4 > PARSE_WINDOW:
            raise Reject(L.REASON_MALFORMED)

    elif ethertype == ETHERTYPE_IPV6:
        is_ipv6 = True
        frame.need(l3 + 40)
        if frame.u8(l3) >> 4 != 6:
            raise Reject(L.REASON_MALFORMED)
        if frame.u16(l3 + 4) == 0:
            raise Reject(L.REASON_UNSUPPORTED)
        ip_end = l3 + 40 + frame.u16(l3 + 4)
        if ip_end > len(frame.data):
            raise Reject(L.REASON_MALFORMED)
        source = frame.number(l3 + 8, 16)
        destination = frame.number(l3 + 24, 16)
        protocol = frame.u8(l3 + 6)
        l4 = l3 + 40
        first = True
        extensions = 0
        routing = None
        while protocol in IPV6_WALKED:
            extensions += 1
            if extensions > IPV6_MAX_EXTENSIONS:
                raise Reject(L.REASON_UNSUPPORTED)
            if protocol == 0 and not first:
                raise Reject(L.REASON_UNSUPPORTED)
            if l4 + 8 > ip_end or l4 + 8 > PARSE_WINDOW:
                raise Reject(L.REASON_MALFORMED)
            following = frame.u8(l4)
            if protocol == 44:
                length = 8
                offset_flags = frame.u16(l4 + 2)
                if offset_flags & 0xFFF9:
                    fragment = {"is_fragment": 1, "ident": frame.u32(l4 + 4),
                                "offset_units": offset_flags >> 3, "more": offset_flags & 1}
            else:
                length = 8 * (frame.u8(l4 + 1) + 1)
            if l4 + length > ip_end or l4 + length > PARSE_WINDOW:
                raise Reject(L.REASON_MALFORMED)
            if protocol == 43:
                routing = routing_destination(frame, l4)
            l4 += length
            protocol = following
            first = False
            if fragment is not None and fragment["offset_units"]:
                break
        if protocol in IPV6_UNSUPPORTED:
            raise Reject(L.REASON_UNSUPPORTED)
    else:
        raise Reject(L.REASON_NON_TCP)

    if protocol != 6:
        raise Reject(L.REASON_NON_TCP)

    # a known final destination of a routing header stands for the destination in the key
    # and the policy lookup, so the replies from that address find the same flow
    if is_ipv6 and routing is not None and routing[0] and routing[1] is not None:
        destination = routing[1]
        routing = None

    desc["policy"] = policy_lookup(cfg, is_ipv6, destination)

    # fragments go to cro_frag and pass through
    if fragment is not None:
        result = ParseResult("frag", L.REASON_FRAGMENT)
        fragment["l4_sum"] = ones_sum(frame.data[l4:ip_end])
        desc["frag"] = fragment
        desc["payload_start"] = l4
        desc["payload_len"] = ip_end - l4
        result.unchecked.add("slot")
        source_port = destination_port = data_offset = 0
        if fragment["offset_units"] == 0:
            source_port, destination_port, data_offset = fragment_tcp_fields(frame, l4, ip_end,
                                                                             desc)
        # read-out hands cro_frag the ip packet from its first header byte
        result.payload = frame.data[l3:ip_end]
        result.frag_meta = {"flow_id": {"gen": 0, "handle": 0}, "dir": 0,
                            "offset": (data_offset << 8) | (l4 - l3), "length": ip_end - l3,
                            "plan": 0, "gap": 0, "end_of_stream": 0, "abort": 0}
        desc["key"], desc["dir"] = canonical_key(is_ipv6, source, destination, source_port,
                                                 destination_port, cfg)
        result.desc = desc
        return result

    # tcp header, routing header, checksum and payload
    source_port, destination_port, header_end = parse_tcp_header(frame, l4, ip_end, desc)
    segment = frame.data[l4:ip_end]
    final = destination
    if is_ipv6 and routing is not None and routing[0]:
        if routing[1] is None:
            raise Reject(L.REASON_SEGMENTS_LEFT)
        final = routing[1]
    if is_ipv6:
        pseudo = (source.to_bytes(16, "big") + final.to_bytes(16, "big")
                  + len(segment).to_bytes(4, "big") + b"\x00\x00\x00\x06")
    else:
        pseudo = (source.to_bytes(4, "big") + destination.to_bytes(4, "big")
                  + b"\x00\x06" + len(segment).to_bytes(2, "big"))
    if ones_sum(segment, ones_sum(pseudo)) != 0xFFFF:
        raise Reject(L.REASON_TCP_CHECKSUM)

    result = ParseResult("tcp", L.REASON_NONE)
    desc["key"], desc["dir"] = canonical_key(is_ipv6, source, destination, source_port,
                                             destination_port, cfg)
    desc["payload_start"] = header_end
    desc["payload_len"] = ip_end - header_end
    result.payload = frame.data[header_end:ip_end]
    result.unchecked.add("slot")
    result.desc = desc
    return result


def desc_mismatches(expected, seen, unchecked):
    errors = []
    for field, value in expected.items():
        if field in unchecked:
            continue
        if seen[field] != value:
            errors.append(f"desc.{field}: expected {format_value(value)}, "
                          f"seen {format_value(seen[field])}")
    return errors


def format_value(value):
    if isinstance(value, dict):
        return "{" + ", ".join(f"{key}: {format_value(item)}" for key, item in value.items()) + "}"
    if isinstance(value, int) and value > 9:
        return f"{value:#x}"
    return str(value)


def payload_beats(data, length_zero_close):
    if not data:
        return [(b"", 1)] if length_zero_close else []
    beats = []
    for start in range(0, len(data), L.DATA_W // 8):
        chunk = data[start:start + L.DATA_W // 8]
        beats.append((chunk, int(start + len(chunk) >= len(data))))
    return beats


def readout(result, verdict):
    action = verdict["action"]
    if action == L.ACTION_NONE:
        return None, [], None
    start = verdict["trim"]
    data = result.payload[start:start + verdict["length"]]
    meta = {"flow_id": verdict["flow_id"], "dir": verdict["dir"], "offset": verdict["offset"],
            "length": verdict["length"], "plan": verdict["plan"], "gap": 0,
            "end_of_stream": verdict["end_of_stream"], "abort": verdict["abort"]}
    close = bool(verdict["end_of_stream"] or verdict["abort"])
    destination = "cut" if action == L.ACTION_CUT else "store"
    return destination, payload_beats(data, close), meta


def pt_user(result, verdict=None):
    if verdict is None:
        return {"flow_valid": 0, "flow_id": {"gen": 0, "handle": 0}, "dir": None,
                "reason": result.reason}
    return {"flow_valid": verdict["flow_valid"], "flow_id": verdict["flow_id"],
            "dir": verdict["dir"], "reason": verdict["reason"]}


# statistics indices of cro_parse
STAT_FRAMES = 0
STAT_BYTES = 1
STAT_BACKPRESSURE = 2
STAT_REASON_BASE = 3
STAT_COUNT = STAT_REASON_BASE + L.REASON_SEGMENTS_LEFT + 1
OVERSIZE_LENGTH_MAX = 16383


def reason_stat(result):
    if result.kind == "tcp":
        return None
    return STAT_REASON_BASE + result.reason


def oversize_event(length, port):
    event = L.event_t.zero()
    event["kind"] = L.EVENT_OVERSIZE
    event["detail"] = (port << 25) | min(length, OVERSIZE_LENGTH_MAX)
    return event
