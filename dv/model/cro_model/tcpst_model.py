import copy

from . import layout as L

MASK32 = 0xFFFFFFFF
MASK24 = 0xFFFFFF
MAX_WINDOW = 65535 << L.WSCALE_MAX

PACKET_SOURCES = (L.SOURCE_PORT0, L.SOURCE_PORT1, L.SOURCE_FRAG)


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & 0x80000000 else value


# the window field of a syn or syn-ack is never scaled (rfc 7323, 2.2)
def window_of(direction):
    if direction["state"] == L.TCP_NONE:
        return MAX_WINDOW
    if direction["syn_window"]:
        return direction["window"]
    if direction["wscale"] == L.WSCALE_UNKNOWN:
        return MAX_WINDOW
    return direction["window"] << direction["wscale"]


# an ack of a syn is taken from isn + 1 up to the peer's in-order point (rfc 9293, 3.10.7.3)
def acks_syn(ack, peer):
    return ((ack - peer["isn"] - 1) & MASK32) <= ((peer["next_seq"] - peer["isn"] - 1) & MASK32)


def timeout_of(fields, cfg):
    states = (fields["dir0"]["state"], fields["dir1"]["state"])
    if fields["reset_seen"] or states == (L.TCP_CLOSED, L.TCP_CLOSED):
        return cfg["close_timeout"]
    if not any(state in (L.TCP_OPEN, L.TCP_PICKED) for state in states):
        return cfg["half_open_timeout"]
    return cfg["idle_timeout"]


# a timeout of zero never expires
def is_expired(fields, now, cfg):
    timeout = timeout_of(fields, cfg)
    return timeout != 0 and ((now - fields["last_seen"]) & MASK24) > timeout


def has_segments(fields):
    return bool(fields["dir0"]["seg_valid"] or fields["dir1"]["seg_valid"])


# a stream that carried payload and has not ended at a fin or rst still owes its end
def is_open(direction):
    return bool(direction["ctx_valid"]) and direction["state"] not in (L.TCP_CLOSED,
                                                                       L.TCP_RESET)


def has_open(fields):
    return is_open(fields["dir0"]) or is_open(fields["dir1"])


def seg_dir(direction):
    return {"seg_ptr": direction["seg_ptr"], "seg_valid": direction["seg_valid"],
            "next_seq": direction["next_seq"], "isn": direction["isn"],
            "lane": direction["lane"], "open": int(is_open(direction)),
            "ctx_valid": direction["ctx_valid"], "ctx_replay": direction["ctx_replay"]}


def fresh_record(fields):
    created = L.flow_fields_t.zero()
    created["valid"] = 1
    created["key"] = copy.deepcopy(fields["key"])
    created["flow_id"] = copy.deepcopy(fields["flow_id"])
    return created


# full output plus the fields the rules leave open
class Expected:

    def __init__(self, tcpst_in):
        self.out = L.tcpst_out_t.zero()
        self.out["req"] = copy.deepcopy(tcpst_in["req"])
        self.out["record"] = copy.deepcopy(tcpst_in["record"])
        for index in (0, 1):
            self.out[f"seg_dir{index}"] = seg_dir(tcpst_in["record"]["fields"][f"dir{index}"])
        self.free = set()
        self.write_back = None
        self.ambiguous = ""
        self.event_fields = False
        self.classed = False

    def set(self, **values):
        self.out.update(values)

    def event(self, kind, fields=None):
        self.out["event_valid"] = 1
        self.out["event_data"]["kind"] = kind
        if fields is not None:
            self.out["event_data"]["flow_id"] = copy.deepcopy(fields["flow_id"])
        else:
            self.free.add("event_flow_id")

    def mismatches(self, seen):
        errors = []
        out = self.out
        simple = ["delete_flow", "recreate", "pkt_class", "reason", "action", "dir", "lane",
                  "seq", "offset", "trim", "length", "end_of_stream", "abort", "seg_op",
                  "event_valid"]
        for field in simple:
            if field not in self.free and seen[field] != out[field]:
                errors.append(f"{field}: expected {out[field]}, seen {seen[field]}")
        # the sender as found matters only to a store
        if seen["seg_op"] in (L.SEG_DATA, L.SEG_DATAGRAM) and seen["prior"] != out["prior"]:
            errors.append(f"prior: expected {out['prior']}, seen {seen['prior']}")
        # the old directions matter only to a deletion or a valid rst
        if seen["seg_op"] in (L.SEG_DELETE, L.SEG_FLUSH_ALL):
            for index in (0, 1):
                if seen[f"seg_dir{index}"] != out[f"seg_dir{index}"]:
                    errors.append(f"seg_dir{index}: expected {out[f'seg_dir{index}']}, "
                                  f"seen {seen[f'seg_dir{index}']}")
        if out["event_valid"] and seen["event_valid"]:
            if seen["event_data"]["kind"] != out["event_data"]["kind"]:
                errors.append(f"event kind: expected {out['event_data']['kind']}, "
                              f"seen {seen['event_data']['kind']}")
            if ("event_flow_id" not in self.free
                    and seen["event_data"]["flow_id"] != out["event_data"]["flow_id"]):
                errors.append("event flow_id differs")
            if self.event_fields:
                for name in ("dir", "seq", "detail"):
                    if seen["event_data"][name] != out["event_data"][name]:
                        errors.append(f"event {name}: expected {out['event_data'][name]:#x}, "
                                      f"seen {seen['event_data'][name]:#x}")
        if self.write_back is not None and seen["write_back"] != self.write_back:
            errors.append(f"write_back: expected {self.write_back}, seen {seen['write_back']}")
        if seen["req"] != out["req"]:
            errors.append("req not passed through")
        if "record" not in self.free:
            if seen["record"]["spare"] != out["record"]["spare"]:
                errors.append(f"record.spare: expected {out['record']['spare']:#x}, "
                              f"seen {seen['record']['spare']:#x}")
            expected_fields = out["record"]["fields"]
            seen_fields = seen["record"]["fields"]
            for name in expected_fields:
                if name == "flow_id" and "record_flow_id" in self.free:
                    continue
                if name in ("dir0", "dir1"):
                    for sub, value in expected_fields[name].items():
                        if seen_fields[name][sub] != value:
                            errors.append(f"record.{name}.{sub}: expected {value:#x}, "
                                          f"seen {seen_fields[name][sub]:#x}")
                elif seen_fields[name] != expected_fields[name]:
                    errors.append(f"record.{name}: expected {expected_fields[name]}, "
                                  f"seen {seen_fields[name]}")
        return errors


def control_request(tcpst_in, cfg):
    expected = Expected(tcpst_in)
    source = tcpst_in["req"]["source"]
    ctl = tcpst_in["req"]["ctl"]
    fields = expected.out["record"]["fields"]
    found = tcpst_in["lookup"] == L.LOOKUP_FOUND

    # req.desc is not looked at, and the record is only written back when it was found
    expected.set(action=L.ACTION_NONE, seg_op=L.SEG_NONE, pkt_class=L.CLASS_CONTROL,
                 reason=L.REASON_NONE, dir=ctl["dir"], seq=ctl["seq"])
    expected.write_back = int(found)
    if found:
        expected.set(lane=fields[f"dir{ctl['dir']}"]["lane"])
    else:
        expected.free.add("lane")

    if source == L.SOURCE_DRAIN:
        expected.set(seg_op=L.SEG_DRAIN_END)
    elif found and source == L.SOURCE_AGE_PROBE:
        if is_expired(fields, tcpst_in["now"], cfg):
            expected.set(delete_flow=1, seg_op=L.SEG_DELETE
                         if has_segments(fields) or has_open(fields) else L.SEG_NONE)
            fields["valid"] = 0
    elif (found and source in (L.SOURCE_AGE_FLUSH, L.SOURCE_SEG_FLUSH)
          and L.flow_id_t.pack(ctl["flow_id"]) == L.flow_id_t.pack(fields["flow_id"])):
        # a flush names its flow by ID, and a newer flow of the same key is left alone
        expected.set(seg_op=L.SEG_FLUSH)
        direction = fields[f"dir{ctl['dir']}"]
        if source == L.SOURCE_AGE_FLUSH and direction["seg_valid"]:
            expected.event(L.EVENT_PRESSURE_FLUSH, fields)
            expected.out["event_data"].update(
                dir=ctl["dir"], seq=direction["next_seq"],
                detail=ctl["detail"] & ((1 << (L.BLOCK_PTR_W + 1)) - 1))
            expected.event_fields = True
    return expected


def tcpst(tcpst_in, cfg):
    if tcpst_in["req"]["source"] not in PACKET_SOURCES:
        return control_request(tcpst_in, cfg)
    return packet_request(tcpst_in, cfg)


def packet_request(tcpst_in, cfg):
    expected = Expected(tcpst_in)
    desc = tcpst_in["req"]["desc"]
    flags = desc["flags"]
    now = tcpst_in["now"]
    lookup = tcpst_in["lookup"]
    original = tcpst_in["record"]["fields"]
    fields = expected.out["record"]["fields"]
    syn_only = flags["syn"] and not flags["ack"]

    expected.set(action=L.ACTION_NONE, seg_op=L.SEG_NONE)
    expected.free |= {"dir", "lane", "seq", "offset", "trim"}

    def refuse(reason, write_back=0):
        expected.out["record"] = copy.deepcopy(tcpst_in["record"])
        expected.set(reason=reason)
        expected.write_back = write_back
        expected.free.add("pkt_class")
        return expected

    # a packet left without a record reports its own direction bit and sequence number
    def without_record(reason):
        refuse(reason)
        first = (desc["seq"] + flags["syn"]) & MASK32
        carries = desc["payload_len"] or flags["fin"]
        expected.set(dir=desc["dir"], lane=0, offset=0, trim=0, length=0,
                     pkt_class=L.CLASS_CONTROL, seq=first if carries else desc["seq"])
        expected.free -= {"dir", "lane", "seq", "offset", "trim", "pkt_class"}
        return expected

    # lookup
    if lookup == L.LOOKUP_REFUSED:
        expected.event(L.EVENT_TABLE_FULL)
        return without_record(L.REASON_TABLE_FULL)
    if lookup == L.LOOKUP_ABSENT:
        return without_record(L.REASON_NO_FLOW)

    created = lookup == L.LOOKUP_CREATED

    # expiry
    if lookup == L.LOOKUP_FOUND and is_expired(original, now, cfg):
        expected.set(delete_flow=1, seg_op=L.SEG_DELETE
                     if has_segments(original) or has_open(original) else L.SEG_NONE)
        if syn_only or cfg["midstream_pickup"]:
            expected.set(recreate=1)
            expected.free.add("record_flow_id")
            expected.out["record"]["fields"] = fields = fresh_record(original)
            created = True
        else:
            without_record(L.REASON_NO_FLOW)
            expected.out["record"]["fields"]["valid"] = 0
            expected.write_back = 1
            return expected

    # reset or closed flow
    elif lookup == L.LOOKUP_FOUND and (
            original["reset_seen"]
            or (original["dir0"]["state"] == L.TCP_CLOSED
                and original["dir1"]["state"] == L.TCP_CLOSED)):
        if syn_only:
            expected.set(delete_flow=1, recreate=1)
            if has_segments(original) or has_open(original):
                expected.free.add("seg_op")
            expected.free.add("record_flow_id")
            expected.out["record"]["fields"] = fields = fresh_record(original)
            created = True
        else:
            return refuse(L.REASON_FLOW_RESET)

    # created record
    if created:
        fields["initiator"] = desc["dir"]
        if not syn_only:
            fields["picked_up"] = 1

    d_index = desc["dir"] ^ fields["initiator"]
    d = fields[f"dir{d_index}"]
    r = fields[f"dir{d_index ^ 1}"]
    expected.set(dir=d_index)
    expected.free.discard("dir")

    # the sender as found, which a store refused by cro_seg keeps
    before = L.dir_state_t.zero() if created else original[f"dir{d_index}"]
    expected.set(prior={"last_seen": original["last_seen"], "ts_recent": before["ts_recent"],
                        "lane": before["lane"], "lane_valid": before["lane_valid"],
                        "fin_seen": before["fin_seen"]})

    seq = desc["seq"]
    length = desc["payload_len"]
    fin = flags["fin"]
    wscale = min(desc["wscale"], L.WSCALE_MAX) if desc["wscale_present"] else L.WSCALE_UNKNOWN

    # the second syn of a connection settles the options of both directions
    def take_syn(direction, peer):
        direction["isn"] = seq
        direction["next_seq"] = (seq + 1) & MASK32
        direction["window"] = desc["window"]
        direction["syn_window"] = 1
        direction["wscale"] = wscale
        direction["ts_enabled"] = desc["ts_present"]
        direction["ts_recent"] = desc["ts_value"]
        direction["state"] = L.TCP_SYN
        if peer["state"] != L.TCP_SYN:
            return
        if L.WSCALE_UNKNOWN in (direction["wscale"], peer["wscale"]):
            direction["wscale"] = 0
            peer["wscale"] = 0
        if not (direction["ts_enabled"] and peer["ts_enabled"]):
            direction["ts_enabled"] = 0
            peer["ts_enabled"] = 0

    def out_of_window():
        expected.event(L.EVENT_OUT_OF_WINDOW, fields)
        return refuse(L.REASON_OUT_OF_WINDOW)

    # syn handling
    syn_acked = flags["ack"] and r["state"] == L.TCP_SYN and acks_syn(desc["ack"], r)
    if flags["syn"]:
        if created and flags["ack"]:
            expected.ambiguous = "syn-ack creating a flow"
            return expected
        if d["state"] == L.TCP_SYN and d["isn"] == seq:
            pass
        elif not flags["ack"] and d["state"] == L.TCP_NONE:
            take_syn(d, r)
        elif flags["ack"] and d["state"] == L.TCP_NONE and r["state"] == L.TCP_SYN:
            take_syn(d, r)
            if syn_acked:
                r["state"] = L.TCP_OPEN
        else:
            return out_of_window()
    elif syn_acked:
        r["state"] = L.TCP_OPEN
        if flags["rst"]:
            expected.ambiguous = "rejected rst whose ack opens the peer"

    # pickup
    if not flags["syn"] and d["state"] == L.TCP_NONE:
        if not fields["picked_up"]:
            return refuse(L.REASON_NO_FLOW)
        d["next_seq"] = seq
        d["isn"] = (seq - 1) & MASK32
        d["wscale"] = L.WSCALE_UNKNOWN
        d["window"] = desc["window"]
        d["syn_window"] = 0
        d["ts_enabled"] = desc["ts_present"]
        d["ts_recent"] = desc["ts_value"]
        d["state"] = L.TCP_PICKED

    # rst, where only the exact one goes on to the window and time updates
    reset = False
    if flags["rst"]:
        distance = (seq - d["next_seq"]) & MASK32
        if distance == 0:
            reset = True
            d["state"] = L.TCP_RESET
            r["state"] = L.TCP_RESET
            fields["reset_seen"] = 1
            expected.event(L.EVENT_RST_VALID, fields)
            if expected.out["seg_op"] != L.SEG_DELETE and (
                    has_segments(fields) or (not created and has_open(original))):
                expected.set(seg_op=L.SEG_FLUSH_ALL)
            expected.set(abort=1)
            expected.free.add("pkt_class")
        elif distance < window_of(r):
            expected.event(L.EVENT_RST_INEXACT, fields)
            return refuse(L.REASON_RST_INEXACT)
        else:
            return out_of_window()
        expected.ambiguous = ""

    # window update
    if flags["ack"]:
        d["window"] = desc["window"]
        d["syn_window"] = flags["syn"]

    if reset:
        fields["last_seen"] = now
        expected.set(reason=L.REASON_NONE, length=0)
        expected.write_back = 1
        return expected

    # sequence class, where the payload of a syn starts one sequence number after the syn
    seq = (seq + flags["syn"]) & MASK32
    rel = signed32(seq - d["next_seq"])
    span = length + fin
    end_rel = signed32(seq + span - d["next_seq"])
    trim = 0
    if length == 0 and not fin:
        pkt_class = L.CLASS_CONTROL
    elif rel == 0:
        pkt_class = L.CLASS_IN_ORDER
    elif rel < 0 and end_rel > 0:
        pkt_class = L.CLASS_PARTLY_OLD
        trim = (d["next_seq"] - seq) & MASK32
    elif rel < 0:
        pkt_class = L.CLASS_OLD
    elif ((seq + span - d["next_seq"]) & MASK32) <= window_of(r):
        pkt_class = L.CLASS_FUTURE
    else:
        pkt_class = L.CLASS_OUTSIDE

    # a closed direction has its in-order point one past its fin, so a byte at the fin's
    # sequence number or later, or a second fin, lies beyond it
    if d["state"] == L.TCP_CLOSED and span and signed32(seq + length - d["next_seq"]) >= 0:
        pkt_class = L.CLASS_OUTSIDE

    # paws
    if d["ts_enabled"] and desc["ts_present"]:
        if signed32(desc["ts_value"] - d["ts_recent"]) < 0:
            pkt_class = L.CLASS_DROPPED
        elif pkt_class in (L.CLASS_IN_ORDER, L.CLASS_PARTLY_OLD):
            d["ts_recent"] = desc["ts_value"]

    expected.set(pkt_class=pkt_class, reason=L.REASON_NONE)
    expected.classed = True
    if pkt_class == L.CLASS_OLD:
        expected.set(reason=L.REASON_OLD_DATA)
    elif pkt_class == L.CLASS_OUTSIDE:
        expected.set(reason=L.REASON_OUT_OF_WINDOW)
        expected.event(L.EVENT_OUT_OF_WINDOW, fields)
    elif pkt_class == L.CLASS_DROPPED:
        expected.set(reason=L.REASON_PAWS)
        expected.event(L.EVENT_PAWS, fields)

    # the first classed packet with payload binds the lane, whatever its class
    kept = length - trim
    port = desc["port"]
    if length and not d["lane_valid"]:
        d["lane"] = port
        d["lane_valid"] = 1

    # payload action; a direction without a lane that reaches its fin has no burst to end, and
    # a reassembled datagram is never cut through because its payload is already in the pool
    datagram = tcpst_in["req"]["source"] == L.SOURCE_FRAG
    store_op = L.SEG_DATAGRAM if datagram else L.SEG_DATA
    if pkt_class in (L.CLASS_IN_ORDER, L.CLASS_PARTLY_OLD):
        if d["seg_valid"] or (d["lane_valid"] and (port != d["lane"] or datagram)):
            expected.set(action=L.ACTION_STORE, seg_op=store_op)
        else:
            d["next_seq"] = (d["next_seq"] + kept + fin) & MASK32
            if fin:
                d["state"] = L.TCP_CLOSED
            if d["lane_valid"]:
                expected.set(action=L.ACTION_CUT, end_of_stream=fin)
    elif pkt_class == L.CLASS_FUTURE:
        expected.set(action=L.ACTION_STORE, seg_op=store_op)
        if fin:
            d["fin_seen"] = 1

    # a datagram stored on a recreated flow keeps its store, and dispatch deletes the old flow
    if datagram and expected.out["action"] == L.ACTION_STORE and expected.out.get("delete_flow"):
        expected.free.discard("seg_op")

    # last seen
    if pkt_class not in (L.CLASS_OUTSIDE, L.CLASS_DROPPED, L.CLASS_OLD):
        fields["last_seen"] = now

    # verdict fields
    if expected.out["action"] != L.ACTION_NONE:
        expected.free -= {"lane", "seq", "offset", "trim"}
        expected.set(lane=d["lane"],
                     seq=(seq + trim) & MASK32,
                     offset=(seq + trim - d["isn"] - 1) & MASK32,
                     trim=trim,
                     length=kept)
    else:
        expected.set(length=0)

    expected.write_back = int(expected.out["record"] != tcpst_in["record"])
    return expected
