import copy
import random

from cro_model import layout as L
from cro_model.tcpst_model import MASK24, MASK32, PACKET_SOURCES, fresh_record, tcpst

FLAG_BITS = {"F": "fin", "S": "syn", "R": "rst", "P": "psh", "A": "ack", "U": "urg"}


def make_cfg(midstream_pickup=0, idle=5000, half_open=300, close=100):
    cfg = L.cfg_t.zero()
    cfg.update(enable=1, midstream_pickup=midstream_pickup, idle_timeout=idle,
               half_open_timeout=half_open, close_timeout=close, frag_timeout=1000,
               bucket_log2=10, tick_cycles=100)
    return cfg


def flags_of(text):
    flags = L.tcp_flags_t.zero()
    for letter in text:
        flags[FLAG_BITS[letter]] = 1
    return flags


class Step:
    def __init__(self, tcpst_in, cfg, expected, label):
        self.tcpst_in = tcpst_in
        self.cfg = cfg
        self.expected = expected
        self.label = label


class Flow:
    def __init__(self, stream, client_dir=0, ipv6=False):
        rng = stream.rng
        self.key = {"is_ipv6": int(ipv6), "addr_pair": rng.getrandbits(128 if ipv6 else 64),
                    "port_a": rng.getrandbits(16), "port_b": rng.getrandbits(16)}
        self.flow_id = {"gen": rng.getrandbits(10), "handle": rng.getrandbits(22)}
        self.client_dir = client_dir
        self.record = None

    def fields(self):
        return self.record["fields"]

    def direction(self, index):
        return self.record["fields"][f"dir{index}"]


class Stream:
    def __init__(self, cfg, seed=1, now=1000):
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.steps = []
        self.now = now
        self.slot = 0

    def flow(self, client_dir=0, ipv6=False):
        return Flow(self, client_dir, ipv6)

    def request(self, flow, req, lookup, label):
        if lookup is None:
            lookup = L.LOOKUP_FOUND if flow.record is not None else L.LOOKUP_ABSENT
        if lookup == L.LOOKUP_CREATED:
            record = {"spare": 0, "fields": fresh_record({"key": flow.key,
                                                          "flow_id": flow.flow_id})}
        elif flow.record is not None:
            record = copy.deepcopy(flow.record)
        else:
            record = L.flow_record_t.zero()
        tcpst_in = {"req": req, "record": record, "lookup": lookup, "now": self.now}
        cfg = copy.deepcopy(self.cfg)
        expected = tcpst(tcpst_in, cfg)
        self.steps.append(Step(copy.deepcopy(tcpst_in), cfg, expected, label))

        # the record as the cache would hold it next
        if lookup in (L.LOOKUP_FOUND, L.LOOKUP_CREATED) and not expected.ambiguous:
            deleted = expected.out["delete_flow"] and not expected.out["recreate"]
            if "record" in expected.free or deleted:
                flow.record = None
            else:
                flow.record = copy.deepcopy(expected.out["record"])
        return expected

    def send(self, flow, side, flags="A", seq=0, ack=0, length=0, window=1000, wscale=None,
             timestamp=None, port=0, lookup=None, advance=1, source=None, label=""):
        self.now = (self.now + advance) & MASK24
        flag_values = flags_of(flags)
        syn_only = flag_values["syn"] and not flag_values["ack"]
        if lookup is None and flow.record is None:
            creates = syn_only or self.cfg["midstream_pickup"]
            lookup = L.LOOKUP_CREATED if creates else L.LOOKUP_ABSENT
        desc = L.desc_t.zero()
        desc.update(port=port, slot=self.slot, key=copy.deepcopy(flow.key),
                    dir=flow.client_dir ^ side, seq=seq & MASK32, ack=ack & MASK32,
                    flags=flag_values, window=window, payload_len=length, payload_start=54)
        if wscale is not None:
            desc.update(wscale_present=1, wscale=wscale)
        if timestamp is not None:
            desc.update(ts_present=1, ts_value=timestamp & MASK32)
        req = L.pipe_req_t.zero()
        req.update(source=port if source is None else source, port=port, slot=self.slot,
                   key=copy.deepcopy(flow.key), bucket1=self.rng.getrandbits(20),
                   bucket2=self.rng.getrandbits(20), set=self.rng.getrandbits(11), desc=desc)
        self.slot = (self.slot + 1) & 0xFF
        return self.request(flow, req, lookup, label or f"{flags} side {side}")

    def control(self, flow, source, direction, advance=1, lookup=None, desc=None, label=""):
        self.now = (self.now + advance) & MASK24
        req = L.pipe_req_t.zero()
        if desc is not None:
            req["desc"] = copy.deepcopy(desc)
        req["source"] = source
        req["key"] = copy.deepcopy(flow.key)
        req["ctl"].update(source=source, key=copy.deepcopy(flow.key),
                          flow_id=copy.deepcopy(flow.flow_id), dir=direction,
                          seq=self.rng.getrandbits(32), detail=self.rng.getrandbits(32))
        return self.request(flow, req, lookup, label or f"control {source}")


# both endpoints of one flow with their own sequence counters
class Connection:

    def __init__(self, stream, client_isn=1000, server_isn=50000, client_dir=0, ipv6=False):
        self.stream = stream
        self.flow = stream.flow(client_dir, ipv6)
        self.isn = [client_isn & MASK32, server_isn & MASK32]
        self.next = [(client_isn + 1) & MASK32, (server_isn + 1) & MASK32]
        self.timestamp = [100, 7000]

    def send(self, side, flags="A", offset=0, length=0, **options):
        seq = options.pop("seq", (self.next[side] + offset) & MASK32)
        ack = options.pop("ack", self.next[side ^ 1])
        return self.stream.send(self.flow, side, flags, seq=seq, ack=ack, length=length,
                                **options)

    def handshake(self, client_wscale=None, server_wscale=None, client_ts=False,
                  server_ts=False, window=1000, port=0):
        stream = self.stream
        results = []
        results.append(stream.send(self.flow, 0, "S", seq=self.isn[0], window=window,
                                   wscale=client_wscale, port=port,
                                   timestamp=self.timestamp[0] if client_ts else None))
        results.append(stream.send(self.flow, 1, "SA", seq=self.isn[1], ack=self.next[0],
                                   window=window, wscale=server_wscale, port=port,
                                   timestamp=self.timestamp[1] if server_ts else None))
        both_ts = client_ts and server_ts
        results.append(stream.send(self.flow, 0, "A", seq=self.next[0], ack=self.next[1],
                                   window=window, port=port,
                                   timestamp=self.timestamp[0] if both_ts else None))
        return results

    def data(self, side, length, port=0, advance_counter=True, **options):
        result = self.send(side, "PA", length=length, port=port, **options)
        if advance_counter:
            self.next[side] = (self.next[side] + length) & MASK32
        return result


def record_dir(flow, side):
    fields = flow.fields()
    return fields[f"dir{(flow.client_dir ^ side) ^ fields['initiator']}"]


# directed scenarios, each asserting the outcome the rules give

def handshake_variants():
    stream = Stream(make_cfg(), seed=11)
    variants = [(None, None, False, False), (7, 7, False, False), (7, None, False, False),
                (None, 9, False, False), (3, 15, True, True), (14, 0, True, False),
                (None, None, False, True), (0, 14, True, True)]
    for index, (client_ws, server_ws, client_ts, server_ts) in enumerate(variants):
        conn = Connection(stream, client_isn=index * 0x1234567, server_isn=0xFFFFFFF0 - index,
                          client_dir=index & 1)
        syn, syn_ack, ack = conn.handshake(client_ws, server_ws, client_ts, server_ts)
        for result in (syn, syn_ack, ack):
            assert result.out["reason"] == L.REASON_NONE
            assert result.out["pkt_class"] == L.CLASS_CONTROL
            assert result.write_back == 1
        client = record_dir(conn.flow, 0)
        server = record_dir(conn.flow, 1)
        assert conn.flow.fields()["initiator"] == conn.flow.client_dir
        assert client["state"] == L.TCP_OPEN and server["state"] == L.TCP_OPEN
        assert client["isn"] == conn.isn[0] and server["next_seq"] == conn.next[1]
        scaled = client_ws is not None and server_ws is not None
        assert client["wscale"] == (min(client_ws, 14) if scaled else 0)
        assert server["wscale"] == (min(server_ws, 14) if scaled else 0)
        assert client["ts_enabled"] == server["ts_enabled"] == int(client_ts and server_ts)
        conn.data(0, 100)
        assert record_dir(conn.flow, 0)["next_seq"] == conn.next[0]

    # retransmitted syn and a syn-ack with the wrong ack
    conn = Connection(stream, client_isn=77, server_isn=88)
    stream.send(conn.flow, 0, "S", seq=77)
    again = stream.send(conn.flow, 0, "S", seq=77, advance=5)
    assert again.out["reason"] == L.REASON_NONE
    before = stream.steps[-1].tcpst_in["record"]["fields"]
    assert again.out["record"]["fields"]["dir0"] == before["dir0"]
    assert again.out["record"]["fields"]["last_seen"] == stream.now
    stream.send(conn.flow, 1, "SA", seq=88, ack=1)
    assert record_dir(conn.flow, 0)["state"] == L.TCP_SYN
    stray = stream.send(conn.flow, 0, "S", seq=99)
    assert stray.out["reason"] == L.REASON_OUT_OF_WINDOW and stray.out["event_valid"]
    return stream


def open_connection(stream, client_ws=None, server_ws=None, ts=False, **options):
    conn = Connection(stream, **options)
    conn.handshake(client_ws, server_ws, ts, ts)
    return conn


def data_classes():
    stream = Stream(make_cfg(), seed=12)
    conn = open_connection(stream, client_isn=5000, server_isn=9000)
    start = conn.next[0]

    result = conn.data(0, 200)
    assert result.out["pkt_class"] == L.CLASS_IN_ORDER and result.out["action"] == L.ACTION_CUT
    assert result.out["offset"] == 0 and result.out["length"] == 200
    assert result.out["lane"] == 0

    result = conn.data(0, 300, offset=500, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_FUTURE
    assert result.out["action"] == L.ACTION_STORE and result.out["seg_op"] == L.SEG_DATA
    assert result.out["offset"] == 700

    result = conn.data(0, 150, offset=-50)
    assert result.out["pkt_class"] == L.CLASS_PARTLY_OLD
    assert result.out["trim"] == 50 and result.out["length"] == 100
    assert result.out["seq"] == (start + 200) & MASK32 and result.out["offset"] == 200
    conn.next[0] = (conn.next[0] - 50) & MASK32

    result = conn.data(0, 100, offset=-250, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_OLD and result.out["reason"] == L.REASON_OLD_DATA
    assert result.out["action"] == L.ACTION_NONE and result.out["length"] == 0

    result = conn.data(0, 100, offset=-100, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_OLD

    result = conn.data(0, 100, offset=1000 - 100, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_FUTURE
    result = conn.data(0, 100, offset=1000 - 99, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_OUTSIDE
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW
    assert result.out["event_data"]["kind"] == L.EVENT_OUT_OF_WINDOW
    result = conn.data(0, 10, offset=0x80000000, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_OLD

    # window update from the receiver widens the check
    conn.send(1, "A", window=3000)
    result = conn.data(0, 100, offset=2800, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_FUTURE

    # pure ack and a segment array taking in-order data
    result = conn.send(0, "A")
    assert result.out["pkt_class"] == L.CLASS_CONTROL and result.out["action"] == L.ACTION_NONE
    record_dir(conn.flow, 0)["seg_valid"] = 1
    record_dir(conn.flow, 0)["seg_ptr"] = 0x2ABCD
    result = conn.data(0, 64, advance_counter=False)
    assert result.out["action"] == L.ACTION_STORE and result.out["seg_op"] == L.SEG_DATA
    assert record_dir(conn.flow, 0)["next_seq"] == conn.next[0]
    return stream


def fin_handling():
    stream = Stream(make_cfg(), seed=13)
    conn = open_connection(stream)
    conn.data(0, 100)

    result = conn.send(0, "FPA", offset=60, length=40)
    assert result.out["pkt_class"] == L.CLASS_FUTURE
    assert record_dir(conn.flow, 0)["fin_seen"] == 1

    result = conn.send(0, "FPA", length=50)
    assert result.out["action"] == L.ACTION_CUT and result.out["end_of_stream"] == 1
    assert record_dir(conn.flow, 0)["state"] == L.TCP_CLOSED
    assert record_dir(conn.flow, 0)["next_seq"] == (conn.next[0] + 51) & MASK32
    conn.next[0] = (conn.next[0] + 51) & MASK32

    # fin retransmit is old, and a fin-only from the side that never sent payload closes it
    # without an end-of-stream notice
    result = conn.send(0, "FA", offset=-1)
    assert result.out["pkt_class"] == L.CLASS_OLD
    result = conn.send(1, "FA")
    assert result.out["pkt_class"] == L.CLASS_IN_ORDER and result.out["reason"] == L.REASON_NONE
    assert result.out["action"] == L.ACTION_NONE and result.out["end_of_stream"] == 0
    assert result.out["length"] == 0 and result.write_back == 1
    assert record_dir(conn.flow, 1)["state"] == L.TCP_CLOSED
    assert record_dir(conn.flow, 1)["lane_valid"] == 0
    assert record_dir(conn.flow, 1)["next_seq"] == (conn.next[1] + 1) & MASK32

    # a closed flow refuses data and takes a new syn
    result = conn.send(1, "PA", offset=1, length=10)
    assert result.out["reason"] == L.REASON_FLOW_RESET and result.write_back == 0
    result = stream.send(conn.flow, 1, "S", seq=123456)
    assert result.out["delete_flow"] == 1 and result.out["recreate"] == 1
    assert conn.flow.fields()["initiator"] == conn.flow.client_dir ^ 1

    # fin-only on a side with a lane, on its lane's port and on the other one
    for port in (1, 0):
        third = open_connection(stream, client_isn=0x1000 * port)
        third.data(1, 20, port=1)
        result = third.send(1, "FA", port=port)
        if port == 1:
            assert result.out["action"] == L.ACTION_CUT and result.out["end_of_stream"] == 1
            assert result.out["lane"] == 1 and result.out["length"] == 0
            assert record_dir(third.flow, 1)["state"] == L.TCP_CLOSED
        else:
            assert result.out["action"] == L.ACTION_STORE and result.out["end_of_stream"] == 0
            assert record_dir(third.flow, 1)["state"] == L.TCP_OPEN

    # a lane-less fin-only while a segment array is held goes to cro_seg
    fourth = open_connection(stream)
    record_dir(fourth.flow, 0)["seg_valid"] = 1
    result = fourth.send(0, "FA")
    assert result.out["action"] == L.ACTION_STORE and result.out["seg_op"] == L.SEG_DATA
    assert record_dir(fourth.flow, 0)["state"] == L.TCP_OPEN

    # fin carried on data whose bytes are all old
    other = open_connection(stream, client_isn=0xFFFFFF00)
    other.data(0, 300)
    result = other.send(0, "FPA", offset=-300, length=300)
    assert result.out["pkt_class"] == L.CLASS_PARTLY_OLD and result.out["trim"] == 300
    assert result.out["length"] == 0 and result.out["end_of_stream"] == 1
    return stream


def rst_handling():
    stream = Stream(make_cfg(), seed=14)

    conn = open_connection(stream, server_ws=5, client_ws=5)
    conn.data(0, 100)
    result = conn.send(0, "R", offset=10)
    assert result.out["reason"] == L.REASON_RST_INEXACT
    assert result.out["event_data"]["kind"] == L.EVENT_RST_INEXACT
    result = conn.send(0, "R", offset=1000 << 5)
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW
    result = conn.send(0, "R", offset=-1)
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW

    record_dir(conn.flow, 1)["seg_valid"] = 1
    result = conn.send(0, "RA")
    assert result.out["reason"] == L.REASON_NONE and result.out["abort"] == 1
    assert result.out["seg_op"] == L.SEG_FLUSH_ALL
    assert result.out["event_data"]["kind"] == L.EVENT_RST_VALID
    assert conn.flow.fields()["reset_seen"] == 1

    result = conn.data(1, 10, advance_counter=False)
    assert result.out["reason"] == L.REASON_FLOW_RESET
    result = conn.send(0, "SA", seq=1)
    assert result.out["reason"] == L.REASON_FLOW_RESET
    result = stream.send(conn.flow, 0, "S", seq=42, wscale=3)
    assert result.out["recreate"] == 1 and result.out["reason"] == L.REASON_NONE

    # rst from the responder with no segments buffered
    conn = open_connection(stream)
    result = conn.send(1, "R")
    assert result.out["seg_op"] == L.SEG_NONE and result.out["abort"] == 1
    assert record_dir(conn.flow, 0)["state"] == L.TCP_RESET
    return stream


def expiry_classes():
    cfg = make_cfg(idle=5000, half_open=300, close=100)
    stream = Stream(cfg, seed=15, now=0xFFFF00)

    # half open
    conn = Connection(stream)
    stream.send(conn.flow, 0, "S", seq=conn.isn[0])
    result = stream.send(conn.flow, 0, "S", seq=conn.isn[0], advance=300)
    assert result.out["delete_flow"] == 0
    result = stream.send(conn.flow, 0, "S", seq=conn.isn[0], advance=301)
    assert result.out["delete_flow"] == 1 and result.out["recreate"] == 1

    # idle, with a data packet that cannot recreate
    conn = open_connection(stream)
    conn.data(0, 10, advance=5000)
    result = conn.data(0, 10, advance=5001, advance_counter=False)
    assert result.out["delete_flow"] == 1 and result.out["reason"] == L.REASON_NO_FLOW
    result = conn.data(0, 10, advance_counter=False)
    assert result.out["reason"] == L.REASON_NO_FLOW and result.write_back == 0

    # close after rst, with a segment array
    conn = open_connection(stream)
    record_dir(conn.flow, 0)["seg_valid"] = 1
    conn.send(1, "R")
    result = conn.data(0, 10, advance=101, advance_counter=False)
    assert result.out["delete_flow"] == 1 and result.out["seg_op"] == L.SEG_DELETE

    # close after both fins, then a probe
    conn = open_connection(stream)
    conn.send(0, "FA")
    conn.next[0] += 1
    conn.send(1, "FA")
    conn.next[1] += 1
    result = stream.control(conn.flow, L.SOURCE_AGE_PROBE, 0, advance=100)
    assert result.out["delete_flow"] == 0
    result = stream.control(conn.flow, L.SOURCE_AGE_PROBE, 1, advance=101)
    assert result.out["delete_flow"] == 1

    # other control requests
    conn = open_connection(stream)
    record_dir(conn.flow, 1)["seg_valid"] = 1
    for source, op in ((L.SOURCE_DRAIN, L.SEG_DRAIN_END), (L.SOURCE_AGE_FLUSH, L.SEG_FLUSH),
                       (L.SOURCE_SEG_FLUSH, L.SEG_FLUSH)):
        for direction in (0, 1):
            result = stream.control(conn.flow, source, direction)
            assert result.out["seg_op"] == op and result.write_back == 1
            flushed = source == L.SOURCE_AGE_FLUSH and direction == 1
            assert result.out["event_valid"] == int(flushed)
            if flushed:
                event = result.out["event_data"]
                assert event["kind"] == L.EVENT_PRESSURE_FLUSH and event["dir"] == 1
                assert event["seq"] == record_dir(conn.flow, 1)["next_seq"]
                ctl = stream.steps[-1].tcpst_in["req"]["ctl"]
                assert event["detail"] == ctl["detail"] & 0xFFFFFF

    # a pressure flush of a flow that is gone raises nothing
    result = stream.control(conn.flow, L.SOURCE_AGE_FLUSH, 1, lookup=L.LOOKUP_ABSENT)
    assert result.out["event_valid"] == 0 and result.out["seg_op"] == L.SEG_NONE

    # a flush chosen for the previous flow of the key leaves the newer flow alone
    current = copy.deepcopy(conn.flow.flow_id)
    older = [{"gen": (current["gen"] - 1) & 0x3FF, "handle": current["handle"]},
             {"gen": current["gen"], "handle": current["handle"] ^ 1}]
    for source in (L.SOURCE_AGE_FLUSH, L.SOURCE_SEG_FLUSH):
        for flow_id in older:
            conn.flow.flow_id = flow_id
            result = stream.control(conn.flow, source, 1)
            assert result.out["seg_op"] == L.SEG_NONE and result.out["event_valid"] == 0
            assert result.write_back == 1
    conn.flow.flow_id = current
    result = stream.control(conn.flow, L.SOURCE_AGE_FLUSH, 1)
    assert result.out["seg_op"] == L.SEG_FLUSH and result.out["event_valid"] == 1

    # a timeout of zero never expires, in any class
    stream.cfg = make_cfg(idle=0, half_open=0, close=0)
    for closing in ("", "R", "S"):
        conn = Connection(stream)
        if closing == "S":
            stream.send(conn.flow, 0, "S", seq=conn.isn[0])
        else:
            conn.handshake()
            if closing:
                conn.send(1, closing)
        result = stream.control(conn.flow, L.SOURCE_AGE_PROBE, 0, advance=0xFFFFFF)
        assert result.out["delete_flow"] == 0
        result = conn.send(0, "A", advance=0x800000)
        assert result.out["delete_flow"] == 0
    stream.cfg = make_cfg(idle=5000, half_open=300, close=100)

    # expired with pickup recreates on any packet
    stream.cfg = make_cfg(midstream_pickup=1, idle=5000, half_open=300, close=100)
    conn = open_connection(stream)
    conn.data(0, 10)
    result = conn.data(1, 10, advance=5001)
    assert result.out["recreate"] == 1 and result.out["action"] == L.ACTION_CUT
    assert conn.flow.fields()["picked_up"] == 1
    return stream


def paws():
    stream = Stream(make_cfg(), seed=16)
    conn = open_connection(stream, ts=True)
    result = conn.data(0, 100, timestamp=200)
    assert result.out["pkt_class"] == L.CLASS_IN_ORDER
    assert record_dir(conn.flow, 0)["ts_recent"] == 200
    result = conn.data(0, 100, timestamp=199, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_DROPPED and result.out["reason"] == L.REASON_PAWS
    assert result.out["event_data"]["kind"] == L.EVENT_PAWS
    result = conn.data(0, 100, timestamp=200)
    assert result.out["pkt_class"] == L.CLASS_IN_ORDER
    result = conn.data(0, 100, offset=200, timestamp=0x80000000, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_FUTURE
    assert record_dir(conn.flow, 0)["ts_recent"] == 200
    result = conn.data(0, 100, timestamp=0x80000100, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_DROPPED
    result = conn.data(0, 100, timestamp=0x800000C7)
    assert result.out["pkt_class"] == L.CLASS_IN_ORDER

    # no timestamps agreed, so none are checked
    conn = open_connection(stream)
    result = conn.data(0, 100, timestamp=5)
    result = conn.data(0, 100, timestamp=1)
    assert result.out["pkt_class"] == L.CLASS_IN_ORDER
    return stream


def midstream_pickup():
    stream = Stream(make_cfg(midstream_pickup=1), seed=17)

    # scale 7 connection picked up, then one lost packet
    conn = Connection(stream, client_isn=0x40000000, server_isn=0x7000)
    result = conn.data(0, 1000, window=1000)
    assert result.out["pkt_class"] == L.CLASS_IN_ORDER and result.out["action"] == L.ACTION_CUT
    assert conn.flow.fields()["picked_up"] == 1
    assert record_dir(conn.flow, 0)["state"] == L.TCP_PICKED
    assert record_dir(conn.flow, 0)["wscale"] == L.WSCALE_UNKNOWN
    assert result.out["offset"] == 0
    result = conn.data(1, 500, window=1000, port=1)
    assert record_dir(conn.flow, 1)["state"] == L.TCP_PICKED
    assert result.out["lane"] == 1
    conn.next[0] = (conn.next[0] + 1000) & MASK32
    result = conn.data(0, 1000, window=1000)
    assert result.out["pkt_class"] == L.CLASS_FUTURE
    result = conn.data(0, 1000, window=1000)
    assert result.out["pkt_class"] == L.CLASS_FUTURE
    result = conn.data(0, 1000, offset=(65535 << 14) - 3000)
    assert result.out["pkt_class"] == L.CLASS_OUTSIDE

    # syn-less flow with timestamps starts paws from the first one
    conn = Connection(stream, client_isn=77)
    conn.data(0, 10, timestamp=5000)
    result = conn.data(0, 10, timestamp=4999, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_DROPPED

    # pickup off
    stream.cfg = make_cfg(midstream_pickup=0)
    conn = Connection(stream, client_isn=99)
    result = conn.data(0, 100)
    assert result.out["reason"] == L.REASON_NO_FLOW and result.write_back == 0

    # a non-picked flow refuses data from a direction in none
    conn = Connection(stream)
    stream.send(conn.flow, 0, "S", seq=conn.isn[0])
    result = conn.data(1, 10)
    assert result.out["reason"] == L.REASON_NO_FLOW
    return stream


def lane_binding():
    stream = Stream(make_cfg(), seed=18)
    conn = open_connection(stream)
    result = conn.data(0, 100, port=1)
    assert result.out["action"] == L.ACTION_CUT and result.out["lane"] == 1
    assert record_dir(conn.flow, 0)["lane"] == 1 and record_dir(conn.flow, 0)["lane_valid"]
    result = conn.data(0, 100, port=0, advance_counter=False)
    assert result.out["action"] == L.ACTION_STORE and result.out["lane"] == 1
    result = conn.data(1, 100, port=0)
    assert result.out["action"] == L.ACTION_CUT and result.out["lane"] == 0

    # future data binds the lane, so later in-order data on the other port is stored
    conn = open_connection(stream)
    result = conn.data(0, 100, offset=100, port=1, advance_counter=False)
    assert result.out["action"] == L.ACTION_STORE and result.out["lane"] == 1
    assert record_dir(conn.flow, 0)["lane_valid"] == 1 and record_dir(conn.flow, 0)["lane"] == 1
    result = conn.data(0, 100, port=0)
    assert result.out["lane"] == 1 and result.out["action"] == L.ACTION_STORE

    # old and out-of-window payload bind as well, a pure ack or a refused packet does not
    for port in (0, 1):
        conn = open_connection(stream)
        result = conn.send(1, "A", port=port ^ 1)
        result = conn.send(1, "PA", offset=1, length=10, port=port ^ 1, lookup=L.LOOKUP_ABSENT)
        assert record_dir(conn.flow, 1)["lane_valid"] == 0
        result = conn.data(1, 30, offset=-40, port=port, advance_counter=False)
        assert result.out["pkt_class"] == L.CLASS_OLD and result.out["action"] == L.ACTION_NONE
        assert record_dir(conn.flow, 1)["lane_valid"] == 1
        assert record_dir(conn.flow, 1)["lane"] == port and result.write_back == 1
        result = conn.data(0, 50, offset=5000, port=port, advance_counter=False)
        assert result.out["pkt_class"] == L.CLASS_OUTSIDE
        assert record_dir(conn.flow, 0)["lane_valid"] == 1
        assert record_dir(conn.flow, 0)["lane"] == port
        result = conn.data(0, 50, port=port ^ 1)
        assert result.out["action"] == L.ACTION_STORE and result.out["lane"] == port
        result = conn.send(1, "FA", port=port)
        assert result.out["action"] == L.ACTION_CUT and result.out["end_of_stream"] == 1

    # source frag binds like a port
    result = conn.data(0, 100, port=1, source=L.SOURCE_FRAG, advance_counter=False)
    assert result.out["action"] == L.ACTION_STORE
    return stream


def wrap_at_scale_14():
    stream = Stream(make_cfg(), seed=19)
    conn = open_connection(stream, client_ws=14, server_ws=14,
                           client_isn=0xFFFFE000 - 1, server_isn=0x100)
    conn.send(1, "A", window=65535)

    # hole over the wrap, then data past it and at the window edge
    result = conn.data(0, 1400, offset=0x3000, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_FUTURE
    assert result.out["seq"] == 0x1000 and result.out["offset"] == 0x3000
    window = 65535 << 14
    result = conn.data(0, 1400, offset=window - 1400, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_FUTURE
    result = conn.data(0, 1400, offset=window - 1399, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_OUTSIDE

    # fill up to the wrap and across it
    result = conn.data(0, 0x1800)
    assert result.out["pkt_class"] == L.CLASS_IN_ORDER
    result = conn.data(0, 0x1800)
    assert result.out["pkt_class"] == L.CLASS_IN_ORDER and result.out["offset"] == 0x1800
    assert record_dir(conn.flow, 0)["next_seq"] == 0x1000

    # partly old across the wrap
    result = conn.send(0, "PA", seq=0xFFFFFF00, length=0x1200)
    assert result.out["pkt_class"] == L.CLASS_PARTLY_OLD
    assert result.out["trim"] == 0x1100 and result.out["length"] == 0x100
    assert record_dir(conn.flow, 0)["next_seq"] == 0x1100
    return stream


def lookup_outcomes():
    stream = Stream(make_cfg(), seed=20)
    conn = Connection(stream)
    result = stream.send(conn.flow, 0, "S", seq=1, lookup=L.LOOKUP_REFUSED)
    assert result.out["reason"] == L.REASON_TABLE_FULL and result.write_back == 0
    assert result.out["event_data"]["kind"] == L.EVENT_TABLE_FULL
    result = stream.send(conn.flow, 0, "PA", seq=1, length=10, lookup=L.LOOKUP_ABSENT)
    assert result.out["reason"] == L.REASON_NO_FLOW and result.write_back == 0
    return stream


def records_without_flow():
    stream = Stream(make_cfg(idle=5000, half_open=300, close=100), seed=21)
    conn = open_connection(stream, client_ws=7, server_ws=3, ts=True)
    conn.data(0, 100, port=1, timestamp=300)
    conn.data(1, 60, timestamp=7100)
    garbage = copy.deepcopy(stream.steps[-1].tcpst_in["req"]["desc"])
    conn.flow.record["spare"] = stream.rng.getrandbits(L.RECORD_W - L.flow_fields_t.width)
    record_dir(conn.flow, 1)["seg_valid"] = 1
    record_dir(conn.flow, 1)["seg_ptr"] = 0x1D2C3
    live = copy.deepcopy(conn.flow.record)
    packets = [("PA", {"length": 200, "window": 4321, "timestamp": 400}),
               ("A", {"window": 4321, "timestamp": 401}),
               ("FPA", {"length": 10, "timestamp": 402, "window": 9}),
               ("RA", {"window": 77}),
               ("R", {"offset": 5}),
               ("SA", {"ack": 1, "wscale": 2}),
               ("PA", {"offset": 300, "length": 20, "timestamp": 1}),
               ("S", {"offset": -1, "wscale": 4})]

    # absent and refused lookups that carry a live record
    for lookup in (L.LOOKUP_ABSENT, L.LOOKUP_REFUSED):
        for side in (0, 1):
            for flags, options in packets:
                result = conn.send(side, flags, lookup=lookup, port=side, **options)
                assert result.write_back == 0 and result.out["record"] == live
                assert result.out["dir"] == conn.flow.client_dir ^ side
                assert result.out["lane"] == 0 and result.out["offset"] == 0

    # expired and deleted without a new connection
    for segments in (1, 0):
        live["fields"]["dir1"]["seg_valid"] = segments
        for side in (0, 1):
            for flags, options in packets[:-1]:
                conn.flow.record = copy.deepcopy(live)
                stream.now = (live["fields"]["last_seen"] + 5000) & MASK24
                result = conn.send(side, flags, port=side ^ 1, **options)
                assert result.out["delete_flow"] == 1 and result.out["recreate"] == 0
                assert result.out["reason"] == L.REASON_NO_FLOW and result.write_back == 1
                assert result.out["seg_op"] == (L.SEG_DELETE if segments else L.SEG_NONE)
                assert result.out["record"]["fields"]["valid"] == 0
                assert result.out["record"]["fields"]["dir0"] == live["fields"]["dir0"]

    # half-open and reset records expiring under a packet that cannot create
    half = Connection(stream, client_isn=0x7FFFFFFF)
    stream.send(half.flow, 0, "S", seq=half.isn[0], wscale=5, timestamp=9)
    result = stream.send(half.flow, 1, "SA", seq=half.isn[1], ack=half.next[0], advance=301)
    assert result.out["delete_flow"] == 1 and result.write_back == 1
    reset = open_connection(stream)
    reset.send(0, "RA")
    result = reset.send(1, "A", window=12, advance=101)
    assert result.out["delete_flow"] == 1 and result.out["record"]["fields"]["valid"] == 0

    # control requests ignore req.desc and write back only a found record
    live["fields"]["dir1"]["seg_valid"] = 1
    conn.flow.record = copy.deepcopy(live)
    stream.now = (live["fields"]["last_seen"] + 10) & MASK24
    for source in (L.SOURCE_DRAIN, L.SOURCE_AGE_PROBE, L.SOURCE_AGE_FLUSH, L.SOURCE_SEG_FLUSH):
        for direction in (0, 1):
            result = stream.control(conn.flow, source, direction, desc=garbage)
            assert result.write_back == 1 and result.out["record"] == live
            result = stream.control(conn.flow, source, direction, desc=garbage,
                                    lookup=L.LOOKUP_ABSENT)
            assert result.write_back == 0 and result.out["record"] == live
    stream.now = (live["fields"]["last_seen"] + 5000) & MASK24
    result = stream.control(conn.flow, L.SOURCE_AGE_PROBE, 1, desc=garbage)
    assert result.out["delete_flow"] == 1 and result.out["seg_op"] == L.SEG_DELETE
    assert result.write_back == 1 and result.out["record"]["fields"]["valid"] == 0
    return stream


def paws_precedence():
    stream = Stream(make_cfg(), seed=22)
    conn = open_connection(stream, ts=True)
    conn.data(1, 10, timestamp=8000)
    conn.data(0, 100, timestamp=500)
    seen_at = conn.flow.fields()["last_seen"]

    def client():
        return record_dir(conn.flow, 0)

    def dropped(result):
        return (result.out["pkt_class"] == L.CLASS_DROPPED
                and result.out["reason"] == L.REASON_PAWS
                and result.out["event_data"]["kind"] == L.EVENT_PAWS
                and result.out["action"] == L.ACTION_NONE)

    # outside the window and old, both with an old timestamp
    result = conn.data(0, 100, offset=5000, timestamp=499, window=2222, advance_counter=False)
    assert dropped(result) and result.write_back == 1
    assert client()["window"] == 2222 and client()["ts_recent"] == 500
    assert conn.flow.fields()["last_seen"] == seen_at
    result = conn.data(0, 50, offset=-100, timestamp=400, window=2222, advance_counter=False)
    assert dropped(result) and result.write_back == 0

    # in order with a window change, then the same again, then without ack
    before = copy.deepcopy(client())
    result = conn.data(0, 100, timestamp=10, window=3333, advance_counter=False)
    assert dropped(result) and result.write_back == 1
    assert client()["next_seq"] == before["next_seq"] and client()["window"] == 3333
    result = conn.data(0, 100, timestamp=10, window=3333, advance_counter=False)
    assert dropped(result) and result.write_back == 0
    result = conn.send(0, "P", length=100, timestamp=10, window=1)
    assert dropped(result) and client()["window"] == 3333
    result = conn.send(0, "A", timestamp=10, window=5555)
    assert dropped(result) and client()["window"] == 5555

    # a future fin that takes no effect, and a first payload that binds only the lane
    result = conn.send(0, "FPA", offset=200, length=50, timestamp=11)
    assert dropped(result) and client()["fin_seen"] == 0
    other = open_connection(stream, ts=True)
    result = other.data(0, 100, port=1, timestamp=50, advance_counter=False)
    assert dropped(result) and record_dir(other.flow, 0)["lane_valid"] == 1
    assert record_dir(other.flow, 0)["lane"] == 1

    # a rst is judged by its sequence number only
    result = conn.send(0, "R", offset=10, timestamp=1)
    assert result.out["reason"] == L.REASON_RST_INEXACT
    result = conn.send(0, "RA", offset=-1, timestamp=1, window=7)
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW
    result = conn.send(0, "R", offset=5000, timestamp=1)
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW
    result = conn.send(0, "RA", timestamp=1, window=4444)
    assert result.out["reason"] == L.REASON_NONE and result.out["abort"] == 1
    assert result.out["event_data"]["kind"] == L.EVENT_RST_VALID
    assert client()["window"] == 4444 and conn.flow.fields()["reset_seen"] == 1
    result = conn.data(0, 10, timestamp=1, advance_counter=False)
    assert result.out["reason"] == L.REASON_FLOW_RESET
    return stream


def stream_ends():
    stream = Stream(make_cfg(idle=5000, close=100), seed=21)

    # a valid rst with nothing buffered still ends both open streams through cro_seg
    conn = open_connection(stream)
    conn.data(0, 100, port=1)
    conn.data(1, 50)
    for side in (0, 1):
        record_dir(conn.flow, side)["ctx_valid"] = 1
    before = [copy.deepcopy(record_dir(conn.flow, side)) for side in (0, 1)]
    result = conn.send(1, "RA")
    assert result.out["abort"] == 1 and result.out["seg_op"] == L.SEG_FLUSH_ALL
    client = result.out[f"seg_dir{conn.flow.client_dir ^ conn.flow.fields()['initiator']}"]
    assert client["open"] == 1 and client["lane"] == 1 and client["seg_valid"] == 0
    assert client["next_seq"] == before[0]["next_seq"] and client["isn"] == before[0]["isn"]

    # a direction that ended at its fin, or never carried payload, owes nothing
    conn = open_connection(stream)
    conn.data(0, 100)
    record_dir(conn.flow, 0)["ctx_valid"] = 1
    conn.send(0, "FA")
    conn.next[0] += 1
    result = conn.send(1, "RA")
    assert result.out["abort"] == 1 and result.out["seg_op"] == L.SEG_NONE

    # an expired flow recreated by a syn is deleted with the old record's directions
    conn = open_connection(stream)
    conn.data(0, 100, port=1)
    conn.data(1, 40, offset=300, advance_counter=False)
    record_dir(conn.flow, 0)["ctx_valid"] = 1
    server = record_dir(conn.flow, 1)
    server.update(seg_valid=1, seg_ptr=0x2F00D, ctx_valid=1)
    old = {side: copy.deepcopy(record_dir(conn.flow, side)) for side in (0, 1)}
    old_dirs = {side: (conn.flow.client_dir ^ side) ^ conn.flow.fields()["initiator"]
                for side in (0, 1)}
    result = stream.send(conn.flow, 1, "S", seq=0x777, advance=5001)
    assert result.out["delete_flow"] == 1 and result.out["recreate"] == 1
    assert result.out["seg_op"] == L.SEG_DELETE
    for side in (0, 1):
        seen = result.out[f"seg_dir{old_dirs[side]}"]
        assert seen["seg_valid"] == old[side]["seg_valid"]
        assert seen["seg_ptr"] == old[side]["seg_ptr"]
        assert seen["next_seq"] == old[side]["next_seq"] and seen["open"] == 1
    new_fields = result.out["record"]["fields"]
    assert new_fields["dir0"]["seg_valid"] == 0 and new_fields["dir1"]["seg_valid"] == 0

    # an expired flow with no open stream and no array needs no deletion in cro_seg
    conn = open_connection(stream)
    result = stream.send(conn.flow, 0, "S", seq=0x999, advance=5001)
    assert result.out["recreate"] == 1 and result.out["seg_op"] == L.SEG_NONE
    return stream


def payload_beyond_fin():
    stream = Stream(make_cfg(), seed=22)
    conn = open_connection(stream)
    conn.data(0, 100, port=1)
    result = conn.send(0, "FA", port=1)
    assert result.out["action"] == L.ACTION_CUT and result.out["end_of_stream"] == 1
    fin = conn.next[0]
    conn.next[0] = (fin + 1) & MASK32

    # bytes after the fin, at its own sequence number, or straddling it are refused
    for seq, length in ((fin + 1, 30), (fin, 30), (fin - 50, 60), (fin + 5000, 10)):
        result = conn.send(0, "PA", seq=seq & MASK32, length=length, port=1)
        assert result.out["pkt_class"] == L.CLASS_OUTSIDE
        assert result.out["reason"] == L.REASON_OUT_OF_WINDOW
        assert result.out["event_valid"] and result.out["action"] == L.ACTION_NONE
        assert result.out["event_data"]["kind"] == L.EVENT_OUT_OF_WINDOW

    # a second fin after the first is refused, the fin itself and bytes before it are old
    result = conn.send(0, "FA", seq=(fin + 1) & MASK32, port=1)
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW and result.out["end_of_stream"] == 0
    result = conn.send(0, "FA", seq=fin, port=1)
    assert result.out["pkt_class"] == L.CLASS_OLD and result.out["event_valid"] == 0
    result = conn.send(0, "FPA", seq=(fin - 40) & MASK32, length=40, port=1)
    assert result.out["pkt_class"] == L.CLASS_OLD
    result = conn.send(0, "PA", seq=(fin - 40) & MASK32, length=40, port=1)
    assert result.out["reason"] == L.REASON_OLD_DATA
    assert record_dir(conn.flow, 0)["next_seq"] == conn.next[0]

    # a direction closed by a fin without a lane, and a datagram beyond a fin
    conn.send(1, "FA")
    other = open_connection(stream, client_isn=0x7FFFFFF0)
    other.send(0, "FA")
    result = other.send(0, "PA", offset=1, length=20)
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW
    assert record_dir(other.flow, 0)["lane_valid"] == 1
    result = other.send(0, "PA", offset=1, length=20, source=L.SOURCE_FRAG)
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW
    return stream


def syn_windows():
    stream = Stream(make_cfg(), seed=23)
    conn = open_connection(stream, client_ws=7, server_ws=7)
    assert record_dir(conn.flow, 1)["syn_window"] == 1
    conn.data(0, 100)

    # the responder's window is still the field of its syn-ack
    result = conn.data(0, 100, offset=3000, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_OUTSIDE
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW
    result = conn.data(0, 100, offset=900, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_FUTURE
    result = conn.send(0, "R", offset=2000)
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW

    # the responder's next ack brings the scale in
    conn.send(1, "A", window=1000)
    assert record_dir(conn.flow, 1)["syn_window"] == 0
    result = conn.data(0, 100, offset=3000, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_FUTURE

    # a retransmitted syn-ack takes back an unscaled window
    other = open_connection(stream, client_ws=7, server_ws=7)
    other.send(1, "A", window=1000)
    stream.send(other.flow, 1, "SA", seq=other.isn[1], ack=other.next[0], window=1000)
    result = other.data(0, 100, offset=3000, advance_counter=False)
    assert result.out["pkt_class"] == L.CLASS_FUTURE
    return stream


def simultaneous_open():
    stream = Stream(make_cfg(), seed=24)
    conn = Connection(stream, client_isn=0x10000, server_isn=0x90000)
    stream.send(conn.flow, 0, "S", seq=conn.isn[0], wscale=7, timestamp=conn.timestamp[0])
    stream.send(conn.flow, 1, "S", seq=conn.isn[1])
    assert record_dir(conn.flow, 0)["wscale"] == 0 and record_dir(conn.flow, 1)["wscale"] == 0
    assert record_dir(conn.flow, 0)["ts_enabled"] == 0
    stream.send(conn.flow, 0, "SA", seq=conn.isn[0], ack=conn.next[1], wscale=7,
                timestamp=conn.timestamp[0])
    result = stream.send(conn.flow, 1, "SA", seq=conn.isn[1], ack=conn.next[0])
    assert result.out["reason"] == L.REASON_NONE
    conn.send(0, "A", timestamp=conn.timestamp[0])
    conn.send(1, "A")
    assert record_dir(conn.flow, 0)["state"] == L.TCP_OPEN
    assert record_dir(conn.flow, 1)["state"] == L.TCP_OPEN

    result = conn.data(1, 100, offset=4900, advance_counter=False)
    assert result.out["reason"] == L.REASON_OUT_OF_WINDOW
    conn.data(0, 100, timestamp=conn.timestamp[0] + 2000)
    result = conn.data(0, 100, timestamp=conn.timestamp[0] + 1000)
    assert result.out["reason"] == L.REASON_NONE
    assert result.out["pkt_class"] == L.CLASS_IN_ORDER

    # with both options the scale and timestamps hold from the second syn
    conn = Connection(stream, client_isn=0x20000, server_isn=0xA0000)
    stream.send(conn.flow, 0, "S", seq=conn.isn[0], wscale=3, timestamp=conn.timestamp[0])
    stream.send(conn.flow, 1, "S", seq=conn.isn[1], wscale=4, timestamp=conn.timestamp[1])
    assert record_dir(conn.flow, 0)["wscale"] == 3 and record_dir(conn.flow, 1)["wscale"] == 4
    assert record_dir(conn.flow, 1)["ts_enabled"] == 1
    return stream


def syn_data():
    cfg = make_cfg(idle=300000, half_open=30)
    cfg["tick_cycles"] = 16
    stream = Stream(cfg, seed=25)
    conn = Connection(stream, client_isn=0xFFFFFFC0, server_isn=0x3000)
    result = stream.send(conn.flow, 0, "S", seq=conn.isn[0], length=100)
    assert result.out["action"] == L.ACTION_CUT and result.out["length"] == 100
    conn.next[0] = (conn.next[0] + 100) & MASK32
    result = stream.send(conn.flow, 1, "SA", seq=conn.isn[1], ack=conn.next[0], length=60)
    assert result.out["action"] == L.ACTION_CUT
    assert record_dir(conn.flow, 0)["state"] == L.TCP_OPEN
    conn.next[1] = (conn.next[1] + 60) & MASK32
    conn.send(0, "A")
    assert record_dir(conn.flow, 1)["state"] == L.TCP_OPEN
    conn.data(0, 200)
    conn.data(1, 300)

    result = conn.data(0, 100, advance=75)
    assert result.out["reason"] == L.REASON_NONE and result.out["delete_flow"] == 0
    assert result.out["action"] == L.ACTION_CUT

    # an ack between the isn and the peer's in-order point opens it, one past it does not
    conn = Connection(stream, client_isn=0x5000, server_isn=0x6000)
    stream.send(conn.flow, 0, "S", seq=conn.isn[0], length=100)
    stream.send(conn.flow, 1, "SA", seq=conn.isn[1], ack=conn.isn[0] + 102)
    assert record_dir(conn.flow, 0)["state"] == L.TCP_SYN
    conn.send(1, "A", seq=conn.isn[1] + 1, ack=conn.isn[0] + 50)
    assert record_dir(conn.flow, 0)["state"] == L.TCP_OPEN
    return stream


SCENARIOS = [handshake_variants, data_classes, fin_handling, rst_handling, expiry_classes, paws,
             midstream_pickup, lane_binding, wrap_at_scale_14, lookup_outcomes,
             records_without_flow, paws_precedence, stream_ends, payload_beyond_fin, syn_windows,
             simultaneous_open, syn_data]


# steps of a stream that exercise the lane rules: a fin closing a direction without a lane,
# and a lane bound by a packet that is neither in order nor partly old
def lane_rule_counts(stream):
    quiet_fins = 0
    other_binds = 0
    for step in stream.steps:
        out = step.expected.out
        desc = step.tcpst_in["req"]["desc"]
        if step.expected.ambiguous or step.tcpst_in["req"]["source"] not in PACKET_SOURCES:
            continue
        if (desc["flags"]["fin"] and out["pkt_class"] == L.CLASS_IN_ORDER
                and out["action"] == L.ACTION_NONE and out["reason"] == L.REASON_NONE
                and not out["abort"]):
            quiet_fins += 1
        if "record" in step.expected.free or out["pkt_class"] in (L.CLASS_IN_ORDER,
                                                                  L.CLASS_PARTLY_OLD):
            continue
        index = out["dir"]
        before = step.tcpst_in["record"]["fields"][f"dir{index}"]["lane_valid"]
        after = out["record"]["fields"][f"dir{index}"]["lane_valid"]
        if after and not before and not out["recreate"]:
            other_binds += 1
    return quiet_fins, other_binds


# random request stream over a few connections

def random_stream(count, seed):
    rng = random.Random(seed)
    stream = Stream(make_cfg(midstream_pickup=1, idle=3000, half_open=400, close=200),
                    seed=seed)
    connections = []

    def new_connection():
        conn = Connection(stream, client_isn=rng.getrandbits(32), server_isn=rng.getrandbits(32),
                          client_dir=rng.getrandbits(1), ipv6=rng.random() < 0.3)
        conn.timestamp = [rng.getrandbits(32), rng.getrandbits(32)]
        conn.uses_ts = rng.random() < 0.5
        conn.wscale = [rng.choice([None, 0, 2, 7, 14, 15]), rng.choice([None, 0, 5, 14])]
        return conn

    while len(stream.steps) < count:
        if len(connections) < 12 or rng.random() < 0.01:
            connections.append(new_connection())
            if len(connections) > 24:
                connections.pop(rng.randrange(len(connections)))
        if rng.random() < 0.05:
            stream.cfg["midstream_pickup"] = rng.getrandbits(1)
        conn = rng.choice(connections)
        flow = conn.flow
        side = rng.getrandbits(1)
        port = rng.getrandbits(1) if rng.random() < 0.2 else side
        advance = rng.choice([0, 1, 1, 2, 3, 10]) if rng.random() < 0.97 \
            else rng.choice([200, 201, 400, 401, 3000, 3001, 0xFFFFFF])
        stream.now = (stream.now + advance) & MASK24

        # keep the model's sequence counters near the record
        if flow.record is not None and rng.random() < 0.5:
            direction = record_dir(flow, side)
            if direction["state"] != L.TCP_NONE:
                conn.next[side] = direction["next_seq"]
        timestamp = None
        if conn.uses_ts or rng.random() < 0.05:
            conn.timestamp[side] = (conn.timestamp[side] + rng.choice([0, 1, 5, 1000])) & MASK32
            timestamp = conn.timestamp[side]
            if rng.random() < 0.05:
                timestamp = (timestamp - rng.choice([1, 100, 0x7FFFFFFF])) & MASK32

        # emulate cro_seg taking and releasing a segment array
        if flow.record is not None and rng.random() < 0.05:
            direction = record_dir(flow, side)
            direction["seg_valid"] ^= 1
            direction["seg_ptr"] = rng.getrandbits(18)
            if direction["state"] != L.TCP_NONE and rng.random() < 0.5:
                direction["next_seq"] = (direction["next_seq"] + rng.randrange(1, 3000)) & MASK32

        choice = rng.random()
        window = rng.choice([0, 1, 100, 1000, 65535, rng.getrandbits(16)])
        lookup = None
        if rng.random() < 0.02:
            lookup = rng.choice([L.LOOKUP_REFUSED, L.LOOKUP_ABSENT])
        if choice < 0.08:
            conn.isn[side] = rng.getrandbits(32) if rng.random() < 0.5 else conn.isn[side]
            conn.next[side] = (conn.isn[side] + 1) & MASK32
            stream.send(flow, side, "S", seq=conn.isn[side], window=window,
                        wscale=conn.wscale[side], timestamp=timestamp, port=port,
                        advance=0, lookup=lookup)
        elif choice < 0.14:
            stream.send(flow, side, "SA", seq=conn.isn[side], ack=conn.next[side ^ 1],
                        window=window, wscale=conn.wscale[side], timestamp=timestamp,
                        port=port, advance=0, lookup=lookup)
            conn.next[side] = (conn.isn[side] + 1) & MASK32
        elif choice < 0.20:
            conn.send(side, "A", window=window, timestamp=timestamp, port=port, advance=0,
                      lookup=lookup)
        elif choice < 0.26:
            offset = rng.choice([0, 0, 1, -1, rng.randrange(2, 1 << 20),
                                 -rng.randrange(2, 1 << 20), rng.getrandbits(32)])
            conn.send(side, rng.choice(["R", "RA"]), offset=offset, port=port, advance=0,
                      lookup=lookup)
        elif choice < 0.31:
            stream.control(flow, rng.choice([L.SOURCE_DRAIN, L.SOURCE_AGE_PROBE,
                                             L.SOURCE_AGE_FLUSH, L.SOURCE_SEG_FLUSH]),
                           rng.getrandbits(1), advance=0)
        else:
            length = rng.choice([0, 1, 64, 100, 1460, 9000, rng.randrange(1, 9600)])
            kind = rng.random()
            if kind < 0.55:
                offset = 0
            elif kind < 0.7:
                offset = rng.randrange(1, 1 << rng.randrange(1, 31))
            elif kind < 0.85:
                offset = -rng.randrange(1, max(2, length + 100))
            else:
                offset = rng.getrandbits(32)
            flags = "PA" if rng.random() < 0.9 else rng.choice(["FPA", "FA", "P", "UA"])
            source = L.SOURCE_FRAG if rng.random() < 0.03 else None
            result = conn.send(side, flags, offset=offset, length=length, window=window,
                               timestamp=timestamp, port=port, advance=0, lookup=lookup,
                               source=source)
            if result.out["action"] == L.ACTION_CUT:
                conn.next[side] = (conn.next[side] + offset + length) & MASK32
    return stream
