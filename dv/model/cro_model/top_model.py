from collections import Counter, namedtuple
from dataclasses import dataclass

from . import layout as L
from . import tcpst_model
from .flows import MASK32, Flow, NotModelled, end_streams, flush_side, fresh_fields
from .lookup_model import Hasher, Table
from .parse_model import parse_frame
from .segments import FILL, NARROW, NEW, ROOT_ENTRIES, SEGMENT_LIMIT
from .streams import ABORT, END_OF_STREAM

PARSER_REASONS = frozenset(range(1, 8)) | {L.REASON_OVERSIZE, L.REASON_SEGMENTS_LEFT}

# cover bins counted from the outcomes, named as in the verification plan
CLASS_BINS = {
    L.CLASS_CONTROL: "control", L.CLASS_IN_ORDER: "in order", L.CLASS_PARTLY_OLD: "partly old",
    L.CLASS_OLD: "old", L.CLASS_FUTURE: "out of order", L.CLASS_OUTSIDE: "outside the window",
    L.CLASS_DROPPED: "PAWS failure",
}
CROSSING = ", crossing 2^32"
# bits 25:24 of EVENT_QUOTA_FLUSH
ROOT_FULL_CAUSE = 1 << 24


def scale_bin(reverse, start, span):
    if reverse["state"] == L.TCP_NONE or reverse["wscale"] == L.WSCALE_UNKNOWN:
        name = "unknown"
    elif reverse["wscale"] == 0:
        name = "scale 0"
    elif reverse["wscale"] < L.WSCALE_MAX:
        name = "scale 1 to 13"
    else:
        name = "scale 14"
    return name + CROSSING if start + span > 1 << 32 else name


@dataclass(frozen=True)
class Features:
    """Blocks of the full design. A switch left off gives the behaviour of a build without it."""

    out_of_order_buffer: bool = False
    fragment_reassembly: bool = False
    aging_sweep: bool = False
    pressure_flush: bool = False


FIRST_INTEGRATION = Features()
FULL_DESIGN = Features(True, True, True, True)

Event = namedtuple("Event", "kind flow dir seq detail")


class Outcome:
    """Expected handling of one received frame."""

    __slots__ = ("port", "data", "reason", "flow", "dir", "dropped", "order_class", "events",
                 "pkt_class", "desc")

    def __init__(self, port, data):
        self.port = port
        self.data = data
        self.reason = L.REASON_NONE
        self.flow = None
        self.dir = 0
        self.dropped = False
        self.order_class = "bypass"
        self.events = []
        self.pkt_class = None
        self.desc = None

    @property
    def flow_valid(self):
        return int(self.flow is not None)

    def __repr__(self):
        return (f"Outcome(port {self.port}, {len(self.data)} bytes, reason {self.reason}, "
                f"{self.flow}, dir {self.dir})")


def key_tuple(key):
    return (key["is_ipv6"], key["addr_pair"], key["port_a"], key["port_b"])


def is_jumbogram(data):
    # the parser model reads a zero payload length as a short packet
    offset = 12
    for _ in range(2):
        if data[offset:offset + 2] not in (b"\x81\x00", b"\x88\xa8"):
            break
        offset += 4
    l3 = offset + 2
    return (data[offset:offset + 2] == b"\x86\xdd" and len(data) >= l3 + 40
            and data[l3] >> 4 == 6 and data[l3 + 4:l3 + 6] == b"\x00\x00")


def packet_detail(desc):
    return desc["payload_len"] & 0x3FFF


def oversize_detail(port, length):
    return (port << 25) | min(length, 0x3FFF)


def default_config():
    return {
        "midstream_pickup": 0,
        "handle_count": 4096,
        "digest_key": 0,
        "default_policy": L.POLICY_FIRST_WINS,
        "policy_table": [L.policy_entry_t.zero() for _ in range(L.POLICY_ENTRIES)],
        "idle_timeout": 300000,
        "half_open_timeout": 30000,
        "close_timeout": 10000,
        "frag_timeout": 30000,
        "dir_quota_blocks": 512,
        "pool_blocks": 4096,
        "node_count": 4096,
        "seg_arrays": 1024,
        # bucket and index hash keys; with them the model places each flow in the table
        "hash_keys": None,
        "bucket_log2": 10,
    }


class TopModel:
    def __init__(self, features=FIRST_INTEGRATION, **config):
        self.features = features
        self.cfg = default_config()
        self.cfg.update(config)
        # cover counts live as long as the model, a reset of the block does not clear them
        self.cover = Counter()
        self.reset()

    def reset(self):
        self.flows = {}
        self.handles_empty_raised = False
        self.all_flows = []
        self.events = []
        self.counters = Counter()
        self.lookups = 0
        self.datagrams = {}
        self.numbers = 0
        self.empty_raised = {"blocks": False, "arrays": False, "nodes": False}
        self.segment_cases = Counter()
        # segments made by one packet and never changed, whose index nodes are known exactly
        self.pristine = {}
        # a store that races a flush freeing its resource: "grant" or "refuse" as observed
        self.decision = None
        self.table = self._new_table()

    def _new_table(self):
        if self.cfg["hash_keys"] is None:
            return None
        key1, key2, index = self.cfg["hash_keys"]
        hasher = Hasher({"hash_key1": key1, "hash_key2": key2, "hash_key_index": index,
                         "bucket_log2": self.cfg["bucket_log2"]})
        return Table(self.cfg, hasher)

    def configure(self, **changes):
        unknown = set(changes) - set(self.cfg)
        if unknown:
            raise KeyError(f"unknown model settings {sorted(unknown)}")
        self.cfg.update(changes)
        if {"hash_keys", "bucket_log2"} & set(changes):
            if self.flows:
                raise NotModelled("hash keys changed with flows in the table")
            self.table = self._new_table()

    # flow table, where the hash keys are known

    def _room(self, key):
        if self.table is None:
            return "created"
        return self.table.room(L.flow_key_t.pack(key))

    def _place(self, key, home=None):
        table = self.table
        if table is None:
            return
        value = L.flow_key_t.pack(key)
        if home is None:
            table.place(value)
            return
        table.home[value] = home
        if home == ("stash",):
            table.stash.add(value)
        else:
            table.ways.setdefault(home[1], set()).add(value)

    def _release(self, key):
        """Frees the way or stash slot of a deleted record and returns its home."""
        table = self.table
        if table is None:
            return None
        value = L.flow_key_t.pack(key)
        if value not in table.home:
            return None
        table.remove(value)
        return table.ghosts.pop(value)

    # frames

    def receive(self, port, data, mac_error=False, now=0):
        data = bytes(data)
        outcome = Outcome(port, data)
        self.counters[f"rx_packets{port}"] += 1
        self.counters[f"rx_bytes{port}"] += len(data)

        result = parse_frame(data, mac_error, self.cfg, port)
        if result.kind == "bypass" and is_jumbogram(data) and result.reason != L.REASON_MAC_ERROR:
            result.reason = L.REASON_UNSUPPORTED
        outcome.reason = result.reason
        if result.kind == "drop":
            outcome.dropped = True
            self._event(outcome, L.EVENT_OVERSIZE, None, 0, 0, oversize_detail(port, len(data)))
        elif result.kind == "frag":
            if self.features.fragment_reassembly:
                self._fragment(port, data, result, now, outcome)
        elif result.kind == "tcp":
            outcome.order_class = key_tuple(result.desc["key"])
            outcome.desc = result.desc
            self._lookup(result, port, now, outcome)

        self.counters[f"reason{outcome.reason}"] += 1
        self.cover["Reason code", str(outcome.reason)] += 1
        return outcome

    def _event(self, outcome, kind, flow, direction, seq, detail):
        event = Event(kind, flow, direction if flow is not None else 0, seq & MASK32,
                      detail & ((1 << L.EVENT_DETAIL_W) - 1))
        self.events.append(event)
        self.cover["Event kind", str(kind)] += 1
        if outcome is not None:
            outcome.events.append(event)

    def _new_flow(self, key, fields=None, home=None):
        self.numbers += 1
        if fields is None:
            fields = fresh_fields(key, self.numbers)
        else:
            fields["flow_id"] = {"gen": 0, "handle": self.numbers & ((1 << L.HANDLE_W) - 1)}
        flow = Flow(self.numbers, key_tuple(key), fields)
        self._place(key, home)
        self.flows[flow.key] = flow
        self.all_flows.append(flow)
        self.counters["flows_created"] += 1
        return flow

    def _delete(self, flow, cause="delete"):
        for index in (0, 1):
            self._account_flush(flow, index, "deletion")
        end_streams(flow, ABORT, cause)
        flow.alive = False
        home = None
        if self.flows.get(flow.key) is flow:
            del self.flows[flow.key]
            home = self._release(flow.fields["key"])
        self.counters["flows_deleted"] += 1
        self.handles_empty_raised = False
        return home

    # lookup pipeline

    def _lookup(self, result, port, now, outcome, datagram=False):
        desc = result.desc
        flags = desc["flags"]
        syn_only = flags["syn"] and not flags["ack"]
        key = key_tuple(desc["key"])
        flow = self.flows.get(key)
        self.lookups += 1
        table_full = False

        if flow is not None:
            lookup = L.LOOKUP_FOUND
            fields = flow.fields
        elif syn_only or self.cfg["midstream_pickup"]:
            if len(self.flows) >= self.cfg["handle_count"]:
                lookup = L.LOOKUP_REFUSED
            elif self._room(desc["key"]) == "refused":
                lookup = L.LOOKUP_REFUSED
                table_full = True
            else:
                lookup = L.LOOKUP_CREATED
            fields = fresh_fields(desc["key"], 0)
        else:
            lookup = L.LOOKUP_ABSENT
            fields = fresh_fields(desc["key"], 0)

        # only the fields the tcp checks read, to keep the per-frame copy small
        request = {"source": L.SOURCE_FRAG if datagram else port, "port": port, "desc": desc}
        tcpst_in = {"req": request, "record": {"spare": 0, "fields": fields},
                    "lookup": lookup, "now": now & 0xFFFFFF}
        expected = tcpst_model.tcpst(tcpst_in, self.cfg)
        if expected.ambiguous:
            raise NotModelled(expected.ambiguous)
        out = expected.out
        outcome.reason = out["reason"]
        outcome.pkt_class = out["pkt_class"]
        if expected.classed:
            self._cover_class(desc, out)

        if lookup == L.LOOKUP_REFUSED and table_full:
            self._event(outcome, L.EVENT_TABLE_FULL, None, 0, desc["seq"], packet_detail(desc))
            return
        if lookup == L.LOOKUP_REFUSED:
            # a refusal for want of a handle raises its event once until a deleted flow
            # returns a handle
            if not self.handles_empty_raised:
                self._event(outcome, L.EVENT_HANDLES_EMPTY, None, 0, desc["seq"],
                            packet_detail(desc))
                self.handles_empty_raised = True
            return
        if lookup == L.LOOKUP_ABSENT:
            return

        # a flow created again in the same operation keeps the home of its line
        home = None
        if out["delete_flow"]:
            expired = tcpst_model.is_expired(flow.fields, now & 0xFFFFFF, self.cfg)
            home = self._delete(flow, "expiry" if expired else "delete")
            flow = None
            if not out["recreate"]:
                return
        new_fields = out["record"]["fields"]
        before = new_fields
        if flow is None:
            if out["reason"] not in (L.REASON_NONE,):
                raise NotModelled(f"a new flow refused with reason {out['reason']}")
            flow = self._new_flow(desc["key"], new_fields, home)
        else:
            before = flow.fields
            flow.fields = new_fields
        fields = flow.fields

        d = desc["dir"] ^ fields["initiator"]
        outcome.flow = flow
        outcome.dir = d
        if out["reason"] == L.REASON_NO_FLOW:
            return

        # events raised by the tcp checks
        if out["event_valid"]:
            kind = out["event_data"]["kind"]
            detail = packet_detail(desc)
            self._event(outcome, kind, flow, d, desc["seq"], detail)

        if out["abort"]:
            for index in (0, 1):
                self._account_flush(flow, index, "valid RST")
            end_streams(flow, ABORT, "rst")
            return

        kept = result.payload[out["trim"]:out["trim"] + out["length"]]
        if out["action"] == L.ACTION_CUT:
            self._cut(flow, d, out, kept, datagram)
        elif out["action"] == L.ACTION_STORE:
            self._store(flow, d, out, kept, desc, port, outcome, before)

    def _cover_class(self, desc, out):
        self.cover["TCP packet class", CLASS_BINS[out["pkt_class"]]] += 1
        span = desc["payload_len"] + desc["flags"]["fin"]
        if not span:
            return
        fields = out["record"]["fields"]
        reverse = fields[f"dir{desc['dir'] ^ fields['initiator'] ^ 1}"]
        start = (desc["seq"] + desc["flags"]["syn"]) & MASK32
        self.cover["Sequence wrap and window scale", scale_bin(reverse, start, span)] += 1

    def _account_flush(self, flow, index, cause=None):
        stream = flow.sides[index].stream
        before = (stream.delivered_bytes, stream.gap_bytes) if stream else (0, 0)
        if flush_side(flow, index):
            if cause is not None:
                self.cover["Flush cause", cause] += 1
            stream = flow.sides[index].stream
            self.counters[f"delivered_bytes{stream.lane}"] += stream.delivered_bytes - before[0]
            self.counters[f"gap_bytes{stream.lane}"] += self._counted_gap(
                flow.sides[index], stream.gap_bytes - before[1])

    @staticmethod
    def _counted_gap(side, skipped):
        # the length of a gap marker kept by the record is not known, so none of it is counted
        if skipped:
            skipped -= side.owed
            side.owed = 0
        return skipped

    def _cut(self, flow, d, out, kept, datagram):
        stream = flow.stream(d, out["lane"])
        if kept:
            flow.sides[d].owed = 0
            stream.deliver(out["offset"], kept)
            self.counters[f"delivered_bytes{stream.lane}"] += len(kept)
            if not datagram:
                self.counters[f"cut_bytes{stream.lane}"] += len(kept)
        if out["end_of_stream"]:
            self._end_direction(flow, d, (out["offset"] + len(kept)) & MASK32)

    def _end_direction(self, flow, d, offset):
        stream = flow.sides[d].stream
        if stream is not None:
            stream.finish(END_OF_STREAM, offset)

    def _store(self, flow, d, out, kept, desc, port, outcome, before):
        in_order = out["pkt_class"] in (L.CLASS_IN_ORDER, L.CLASS_PARTLY_OLD)
        if not self.features.out_of_order_buffer:
            outcome.reason = L.REASON_OTHER_LANE if in_order else L.REASON_NO_BUFFER
            return

        direction = flow.direction(d)
        side = flow.sides[d]
        start = out["offset"]

        # cro_seg holds the sequence number of a fin out of order and refuses bytes beyond it
        if (side.fin_offset is not None and direction["state"] != L.TCP_CLOSED
                and tcpst_model.signed32(start + len(kept) - side.fin_offset) > 0):
            outcome.reason = L.REASON_OUT_OF_WINDOW
            self._event(outcome, L.EVENT_OUT_OF_WINDOW, flow, d, desc["seq"],
                        packet_detail(desc))

            # the refused packet leaves the last-seen time, lane, timestamp and fin flag as they
            # were before it, while its window and handshake step stay applied
            flow.fields["last_seen"] = before["last_seen"]
            for name in ("ts_recent", "lane", "lane_valid", "fin_seen"):
                direction[name] = before[f"dir{d}"][name]
            return

        # a fin below held bytes or below a held fin would end the stream before them, and the
        # refusal leaves the same fields as the one above
        if desc["flags"]["fin"] and self._held_after(side, start + len(kept)):
            outcome.reason = L.REASON_OUT_OF_WINDOW
            self._event(outcome, L.EVENT_OUT_OF_WINDOW, flow, d, desc["seq"],
                        packet_detail(desc))
            flow.fields["last_seen"] = before["last_seen"]
            for name in ("ts_recent", "lane", "lane_valid", "fin_seen"):
                direction[name] = before[f"dir{d}"][name]
            return

        if kept and not direction["lane_valid"]:
            # the lane is that of the first payload-carrying packet, in order or not
            direction["lane"] = port
            direction["lane_valid"] = 1
        point = flow.offset_of(d, direction["next_seq"])
        if in_order:
            if not self._store_in_order(flow, d, start, kept, desc, outcome):
                self._drain(flow, d)
                return
        elif kept:
            if not self._store_future(flow, d, start, kept, desc, outcome):
                return
            if outcome.reason == L.REASON_OLD_DATA:
                # old after its own quota flush, so it does not refresh the flow but keeps the
                # lane that its bytes bound
                flow.fields["last_seen"] = before["last_seen"]
                for name in ("ts_recent", "fin_seen"):
                    direction[name] = before[f"dir{d}"][name]
            point = flow.offset_of(d, direction["next_seq"])
            if start + len(kept) <= point:
                # a packet trimmed at the point of its quota flush keeps its fin
                if (desc["flags"]["fin"] and side.fin_offset is None and
                        outcome.reason != L.REASON_OLD_DATA):
                    side.fin_offset = (start + len(kept)) & MASK32
                self._drain(flow, d)
                return
        if desc["flags"]["fin"] and side.fin_offset is None:
            side.fin_offset = (start + len(kept)) & MASK32
        if in_order and port != direction["lane"] and outcome.reason == L.REASON_NONE:
            outcome.reason = L.REASON_OTHER_LANE
        self._drain(flow, d)

    @staticmethod
    def _held_after(side, fin):
        if any(tcpst_model.signed32(segment.end - fin) > 0 for segment in side.array.segments):
            return True
        return (side.fin_offset is not None
                and tcpst_model.signed32(side.fin_offset - fin) > 0)

    def _store_in_order(self, flow, d, start, kept, desc, outcome):
        side = flow.sides[d]
        array = side.array
        if not kept:
            return True
        end = start + len(kept)

        # bytes stored for a drain take blocks, a cut-through packet none; which one a packet
        # on the lane's port is depends on whether an earlier drain has finished
        other_port = desc["port"] != flow.direction(d)["lane"]
        if other_port or side.drains:
            free = self.cfg["pool_blocks"] - self.held_blocks()
            refuse = self.decision == "refuse" or (free <= 0 and self.decision is None)
            if refuse and free < -(-len(kept) // 256) + 1:
                self._refuse_in_order(flow, d, start, end, desc, outcome)
                return False
            if free < -(-len(kept) // 256) + 1 and self.decision != "grant":
                raise NotModelled("an in-order store with the pool nearly empty")
            if self.empty_raised["blocks"]:
                self.empty_raised["blocks"] = False if other_port and len(kept) > 256 else None

        if not array.touching(start, end):
            if array:
                self.segment_cases[NARROW] += 1
            self._deliver(flow, d, start, kept)
            self._advance(flow, d, end)
            return True
        plan = array.plan(start, kept, desc["policy"])
        self._raise_differ(flow, d, plan, desc, outcome)
        array.apply(plan)
        self.segment_cases[FILL] += 1
        side.drains += 1
        return True

    def _refuse_in_order(self, flow, d, start, end, desc, outcome):
        """In-order bytes that the pool refuses are skipped, and the next delivered byte carries
        a gap marker. An array keeps the marker and counts its bytes, and skipped bytes that
        reach its first segment make that segment deliverable. Without an array the record keeps
        the marker, whose bytes are not counted, and a fin ends the stream where the delivered
        bytes end."""
        side = flow.sides[d]
        direction = flow.direction(d)
        outcome.reason = L.REASON_NO_BUFFER
        self._run_out(outcome, flow, d, "blocks", L.EVENT_POOL_EMPTY, desc["seq"], 0)
        self._advance(flow, d, end)
        if side.array:
            if side.array.segments[0].start <= end:
                side.drains += 1
            if desc["flags"]["fin"] and side.fin_offset is None:
                side.fin_offset = end & MASK32
            return
        if desc["flags"]["fin"] or side.fin_offset == end & MASK32:
            direction["next_seq"] = (direction["next_seq"] + 1) & MASK32
            direction["state"] = L.TCP_CLOSED
            self._end_direction(flow, d, start)
            side.owed = 0
            direction["seg_ptr"] = 0
            direction["seg_valid"] = 0
        elif side.fin_offset is not None:
            raise NotModelled("refused in-order bytes short of a FIN held without payload")
        else:
            side.owed += end - start
            direction["seg_ptr"] = 1

    def _store_future(self, flow, d, start, kept, desc, outcome):
        """Stores out-of-order payload. Returns False when the packet was refused."""
        side = flow.sides[d]
        array = side.array
        direction = flow.direction(d)
        policy = desc["policy"]
        plan = array.plan(start, kept, policy)
        ninth = plan.count_after > SEGMENT_LIMIT
        quota = self.cfg["dir_quota_blocks"]
        over_quota = array.blocks + plan.new_blocks > quota
        if ninth:
            outcome.reason = L.REASON_NO_BUFFER
            self._event(outcome, L.EVENT_NINTH_HOLE, flow, d, desc["seq"], packet_detail(desc))
            return False
        root_full = len(plan.merged.leaves) > ROOT_ENTRIES

        # quota or root flush, then the packet against the new in-order point. The root is
        # checked first, so a store that also crosses the quota gets cause 1
        if over_quota or root_full:
            cause = ROOT_FULL_CAUSE if root_full else 0
            self._event(outcome, L.EVENT_QUOTA_FLUSH, flow, d, direction["next_seq"],
                        cause | (array.blocks & 0xFFFFFF))
            self._account_flush(flow, d, "root node full" if root_full else "quota")
            side.drains += 1
            point = flow.offset_of(d, direction["next_seq"])
            end = start + len(kept)
            if side.fin_offset is not None and point == side.fin_offset:
                if end > point:
                    raise NotModelled("payload beyond a FIN that a quota flush reached")
                self._drain(flow, d)
            if end <= point:
                outcome.reason = L.REASON_OLD_DATA
                return True
            if start <= point:
                # stored without its bytes before the point, as in-order bytes
                kept = kept[point - start:]
                self._deliver(flow, d, point, kept)
                self._advance(flow, d, end)
                if desc["port"] != direction["lane"]:
                    outcome.reason = L.REASON_OTHER_LANE
                return True
            plan = array.plan(start, kept, policy)
            if plan.new_blocks > quota:
                raise NotModelled("one packet larger than the quota")

        # pool, segment arrays and index nodes
        if not self._reserve(flow, d, plan, desc, outcome):
            return False
        self._raise_differ(flow, d, plan, desc, outcome)
        for case in plan.cases:
            self.segment_cases[case] += 1
        array.apply(plan)
        if NEW in plan.cases and len(plan.merged.blocks) <= 31:
            self.pristine[id(plan.merged)] = plan.merged
        direction["seg_valid"] = 1
        return True

    def _reserve(self, flow, d, plan, desc, outcome):
        array = flow.sides[d].array
        free = self.cfg["pool_blocks"] - self.held_blocks()
        new_segment = NEW in plan.cases
        leaves = -(-plan.new_blocks // 31)
        low, high = self.node_range()
        short = []
        if plan.new_blocks > free:
            short.append("blocks")
        if not array and self.held_arrays() >= self.cfg["seg_arrays"]:
            short.append("arrays")
        if low + (1 + leaves if new_segment else 0) > self.cfg["node_count"]:
            short.append("nodes")
        # the leaf packing is free, so a node pool near empty is predicted only as observed
        exact = new_segment and plan.new_blocks <= 31
        maybe = high + (1 + leaves if exact else 2 + leaves) > self.cfg["node_count"]
        maybe = maybe and not short

        # a flush that freed the resource in time lets a store through that the model refuses
        if (short and self.decision != "grant") or (maybe and self.decision == "refuse"):
            resource = short[0] if short else "nodes"
            outcome.reason = L.REASON_NO_BUFFER
            if resource == "arrays":
                self._run_out(outcome, flow, d, "arrays", L.EVENT_SEG_ARRAYS_EMPTY,
                              desc["seq"], packet_detail(desc))
            else:
                self._run_out(outcome, flow, d, resource, L.EVENT_POOL_EMPTY, desc["seq"],
                              int(resource == "nodes"))
            return False
        if maybe and self.decision is None:
            raise NotModelled("index nodes may run out, their packing is free")

        # a granted reservation that takes a resource re-arms its event
        if plan.new_blocks:
            self.empty_raised["blocks"] = False
        if not array:
            self.empty_raised["arrays"] = False
        if new_segment:
            self.empty_raised["nodes"] = False
        elif leaves and self.empty_raised["nodes"]:
            self.empty_raised["nodes"] = None
        return True

    def _run_out(self, outcome, flow, d, resource, kind, seq, detail):
        raised = self.empty_raised[resource]
        if raised is None:
            raise NotModelled(f"whether the {resource} event was re-armed by an in-order store")
        if not raised:
            self._event(outcome, kind, flow, d, seq, detail)
            self.empty_raised[resource] = True

    def _raise_differ(self, flow, d, plan, desc, outcome):
        if not plan.differ:
            return
        seq = (flow.direction(d)["isn"] + 1 + plan.overlap_first) & MASK32
        self._event(outcome, L.EVENT_RETRANS_DIFFER, flow, d, seq,
                    min(plan.overlap_bytes, 0x3FFF) | (desc["policy"] << 14))

    def _deliver(self, flow, d, offset, data):
        stream = flow.stream(d)
        before = (stream.delivered_bytes, stream.gap_bytes)
        stream.deliver(offset, bytes(data))
        self.counters[f"delivered_bytes{stream.lane}"] += stream.delivered_bytes - before[0]
        self.counters[f"gap_bytes{stream.lane}"] += self._counted_gap(
            flow.sides[d], stream.gap_bytes - before[1])

    def _advance(self, flow, d, end):
        direction = flow.direction(d)
        if (end - flow.offset_of(d, direction["next_seq"])) & 0x80000000:
            return
        direction["next_seq"] = (direction["isn"] + 1 + end) & MASK32

    def _drain(self, flow, d):
        """Delivers the head segment once the in-order point reaches it, and a held FIN."""
        side = flow.sides[d]
        direction = flow.direction(d)
        point = flow.offset_of(d, direction["next_seq"])
        head = side.array.take_head(point)
        if head is not None:
            if head.start < point:
                raise AssertionError(f"head segment {head} behind the in-order point {point}")
            self._deliver(flow, d, head.start, head.data)
            point = head.end
            self._advance(flow, d, point)
        if side.fin_offset is not None and point == side.fin_offset:
            direction["next_seq"] = (direction["next_seq"] + 1) & MASK32
            direction["state"] = L.TCP_CLOSED
            self._end_direction(flow, d, point)

        # the array stays while it holds a fin that has not been reached
        held_fin = side.fin_offset is not None and direction["state"] != L.TCP_CLOSED
        direction["seg_valid"] = int(bool(side.array) or held_fin)

    def held_blocks(self):
        held = sum(side.array.blocks for flow in self.flows.values() for side in flow.sides)
        # open datagrams hold the blocks their fragments were written to
        engine = self.datagrams.get("engine")
        if engine is not None:
            held += sum(len(engine.table.blocks(entry)) for entry in engine.table.open.values())
        return held

    def held_arrays(self):
        return sum(1 for flow in self.flows.values() for side in flow.sides if side.array)

    def node_range(self):
        """Fewest and most index nodes the held segments can take. A root and one leaf per 31
        blocks at least, and exactly that for a segment one packet made."""
        low = high = 0
        held = {}
        for flow in self.flows.values():
            for side in flow.sides:
                for segment in side.array.segments:
                    exact = 1 + -(-len(segment.blocks) // 31)
                    low += exact
                    if self.pristine.get(id(segment)) is segment:
                        held[id(segment)] = segment
                        high += exact
                    else:
                        high += 2 + 2 * (-(-len(segment.blocks) // 31))
        self.pristine = held
        return low, high

    def node_bound(self):
        # a root and one leaf per 31 blocks, plus a leaf left part-full by each prepend
        return sum(2 + 2 * (-(-len(segment.blocks) // 31)) for flow in self.flows.values()
                   for side in flow.sides for segment in side.array.segments)

    def expected_gauges(self):
        """Free gauges at a point where no traffic is in flight."""
        gauges = {"free_blocks": self.cfg["pool_blocks"] - self.held_blocks(),
                  "free_seg_arrays": self.cfg["seg_arrays"] - self.held_arrays()}
        if not any(side.array for flow in self.flows.values() for side in flow.sides):
            gauges["free_nodes"] = self.cfg["node_count"]
        return gauges

    # aging

    def sweep(self, now):
        """Deletes every expired flow, as the background sweep does."""
        if not self.features.aging_sweep:
            return []
        deleted = []
        for flow in list(self.flows.values()):
            if tcpst_model.is_expired(flow.fields, now & 0xFFFFFF, self.cfg):
                self._delete(flow, "sweep")
                deleted.append(flow)
        return deleted

    # fragments

    def _fragment(self, port, data, result, now, outcome):
        if not self.features.out_of_order_buffer:
            raise NotModelled("datagrams need the out-of-order buffer")
        from .fragments import Reassembly
        reassembly = self.datagrams.setdefault("engine", Reassembly(self))
        reassembly.add(port, data, result, now, outcome)

    # end of traffic

    def streams(self):
        """Every direction that has a stream, as (flow, dir, stream)."""
        for flow in self.all_flows:
            for index in (0, 1):
                stream = flow.sides[index].stream
                if stream is not None:
                    yield flow, index, stream

    def expected_counters(self):
        counters = {f"reason{code}": self.counters[f"reason{code}"] for code in range(18)}
        for index in (0, 1):
            for name in ("rx_packets", "rx_bytes", "delivered_bytes", "gap_bytes"):
                counters[f"{name}{index}"] = self.counters[f"{name}{index}"]
            if not self.features.out_of_order_buffer:
                counters[f"cut_bytes{index}"] = self.counters[f"cut_bytes{index}"]
        counters["flows_created"] = self.counters["flows_created"]
        counters["flows_deleted"] = self.counters["flows_deleted"]
        if self.table is not None:
            counters["stash_occupancy"] = self.table.stash_used()
        return counters
