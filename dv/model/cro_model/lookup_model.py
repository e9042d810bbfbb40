import copy

from . import layout as L
from . import tcpst_model
from .toeplitz import toeplitz

MASK32 = 0xFFFFFFFF
GENERATIONS = 1 << L.GEN_W
SET_MASK = (1 << L.FCACHE_SET_W) - 1
KEY_W = L.flow_key_t.width
PACKET_SOURCES = (L.SOURCE_PORT0, L.SOURCE_PORT1, L.SOURCE_FRAG)
BUCKET_WAYS = 4
STASH_ENTRIES = 64
CHAIN_MAX = 8


def key_value(key):
    return key if isinstance(key, int) else L.flow_key_t.pack(key)


def key_dict(key):
    return L.flow_key_t.unpack(key) if isinstance(key, int) else key


class Hasher:
    def __init__(self, cfg):
        self.keys = (cfg["hash_key1"], cfg["hash_key2"], cfg["hash_key_index"])
        self.mask = (1 << cfg["bucket_log2"]) - 1
        self.cache = {}

    def raw(self, key):
        value = key_value(key)
        found = self.cache.get(value)
        if found is None:
            found = tuple(toeplitz(hash_key, L.HASH_KEY_W, value, KEY_W, 32)
                          for hash_key in self.keys)
            self.cache[value] = found
        return found

    def __call__(self, key):
        first, second, index = self.raw(key)
        bucket1 = first & self.mask
        bucket2 = second & self.mask
        if bucket2 == bucket1:
            bucket2 = bucket1 ^ 1
        return bucket1, bucket2, index & SET_MASK


def bucket_address(cfg, bucket, way=0):
    return cfg["base_flow_table"] + 256 * bucket + 64 * way


class FlowIdent:
    """Flow ID of one connection, learned from the first verdict that shows it."""

    count = 0

    def __init__(self, key):
        FlowIdent.count += 1
        self.serial = FlowIdent.count
        self.key = key
        self.value = None

    @property
    def gen(self):
        return self.value >> L.HANDLE_W

    @property
    def handle(self):
        return self.value & ((1 << L.HANDLE_W) - 1)

    def successor(self):
        return (((self.gen + 1) % GENERATIONS) << L.HANDLE_W) | self.handle

    def __repr__(self):
        shown = "?" if self.value is None else f"{self.gen}:{self.handle}"
        return f"flow#{self.serial}({shown})"


class Handles:
    """Fresh handles in ascending order, then the generation-bumped IDs of deleted flows."""

    def __init__(self, count):
        self.count = count
        self.allocated = 0
        self.fresh_used = set()
        self.freed = []
        self.live = {}
        self.unbound = set()

    def available(self):
        return self.allocated < self.count

    def allocate(self, ident):
        self.allocated += 1
        self.unbound.add(ident)

    def release(self, ident):
        self.allocated -= 1
        self.unbound.discard(ident)
        if ident.value is not None:
            self.live.pop(ident.value, None)
        self.freed.append(ident)

    def free_count(self):
        return self.count - self.allocated

    def bind(self, ident, value):
        """Check a flow ID seen for the first time; returns an error text or None."""
        if ident.value is not None:
            return None if ident.value == value else f"{ident} seen as {value:#x}"
        self.unbound.discard(ident)
        ident.value = value
        if value in self.live:
            return f"{ident} given the ID of live {self.live[value]}"
        self.live[value] = ident
        gen = value >> L.HANDLE_W
        handle = value & ((1 << L.HANDLE_W) - 1)
        pending = len(self.unbound) + 1
        if gen == 0 and handle < self.count and handle not in self.fresh_used:
            if handle >= len(self.fresh_used) + pending:
                return (f"{ident}: fresh handle {handle} skips ahead "
                        f"({len(self.fresh_used)} used, {pending} pending)")
            self.fresh_used.add(handle)
            return None
        for old in self.freed:
            if old.value is not None and old.successor() == value:
                self.freed.remove(old)
                if len(self.fresh_used) + pending <= self.count - 1 and handle < self.count:
                    return (f"{ident}: reused {gen}:{handle} while fresh handles remain "
                            f"({len(self.fresh_used)} used)")
                return None
        return f"{ident}: ID {gen}:{handle} is neither fresh nor a freed handle's successor"


class Table:
    """Occupancy of buckets and stash for the refusal decision.

    A flow whose buckets are both full is placed by the shortest chain of at most CHAIN_MAX
    displacements, found breadth first, and goes to the stash only when there is none.
    """

    def __init__(self, cfg, hasher):
        self.hasher = hasher
        self.ways = {}
        self.stash = set()
        self.home = {}
        self.ghosts = {}

    def used(self, bucket):
        return len(self.ways.get(bucket, ())) + sum(
            1 for home in self.ghosts.values() if home == ("bucket", bucket))

    def stash_used(self):
        return len(self.stash) + sum(1 for home in self.ghosts.values() if home == ("stash",))

    def room(self, key):
        bucket1, bucket2, _ = self.hasher(key)
        if self.used(bucket1) < BUCKET_WAYS or self.used(bucket2) < BUCKET_WAYS:
            return "created"
        if self.stash_used() < STASH_ENTRIES:
            return "created"
        if self.ghosts:
            return "either"
        return "created" if self.chain(key) is not None else "refused"

    def other(self, key, bucket):
        bucket1, bucket2, _ = self.hasher(key)
        return bucket2 if bucket == bucket1 else bucket1

    def chain(self, key):
        """Moves [(victim, from, to)] from the free slot back, or None."""
        bucket1, bucket2, _ = self.hasher(key)
        parent = {bucket1: None, bucket2: None}
        frontier = [bucket1, bucket2]
        for _ in range(CHAIN_MAX):
            reached = []
            for bucket in frontier:
                for victim in sorted(self.ways.get(bucket, ())):
                    dest = self.other(victim, bucket)
                    if dest in parent:
                        continue
                    parent[dest] = (bucket, victim)
                    if self.used(dest) < BUCKET_WAYS:
                        moves = []
                        while parent[dest] is not None:
                            source, moved = parent[dest]
                            moves.append((moved, source, dest))
                            dest = source
                        return moves
                    reached.append(dest)
            frontier = reached
        return None

    def put(self, key, bucket):
        self.ways.setdefault(bucket, set()).add(key)
        self.home[key] = ("bucket", bucket)

    def place(self, key):
        bucket1, bucket2, _ = self.hasher(key)
        for bucket in (bucket1, bucket2):
            if self.used(bucket) < BUCKET_WAYS:
                self.put(key, bucket)
                return
        moves = self.chain(key)
        if moves is None:
            self.stash.add(key)
            self.home[key] = ("stash",)
            return
        for victim, source, dest in moves:
            self.ways[source].discard(victim)
            self.put(victim, dest)
        self.put(key, moves[-1][1])

    def remove(self, key):
        home = self.home.pop(key)
        if home == ("stash",):
            self.stash.discard(key)
        else:
            self.ways[home[1]].discard(key)
        # the slot stays taken until the invalid record is written back
        self.ghosts[key] = home


class Flow:
    def __init__(self, key, ident):
        self.key = key
        self.ident = ident
        self.fields = None
        self.history = []

    def remember(self):
        self.history.append(copy.deepcopy(self.fields))

    def version_of(self, fields):
        """Index of the newest state equal to fields (flow ID aside), or None."""
        for version in range(len(self.history) - 1, -1, -1):
            state = self.history[version]
            if all(fields[name] == value for name, value in state.items() if name != "flow_id"):
                return version
        return None


class Outcome:
    """What one request must produce at the ports of the lookup pipeline."""

    def __init__(self, source, port, slot, key):
        self.source = source
        self.port = port
        self.slot = slot
        self.key = key
        self.lookup = None
        self.ident = None
        self.created = None
        self.deleted = None
        self.verdict = None
        self.free = set()
        self.notice = None
        self.seg_op = L.SEG_NONE
        self.no_handle = False
        self.event = None
        self.ambiguous = ""
        self.pkt_class = None
        self.label = ""
        # reason of a store that the stand-in for cro_seg must give, when it is not the default
        self.seg_reason = None

    def check_verdict(self, seen, handles):
        errors = []
        expected = self.verdict
        for field, value in expected.items():
            if field in self.free or field == "flow_id":
                continue
            if seen[field] != value:
                errors.append(f"{field}: expected {value}, seen {seen[field]}")
        value = L.flow_id_t.pack(seen["flow_id"])
        if expected["flow_valid"] and seen["flow_valid"]:
            problem = handles.bind(self.ident, value)
            if problem:
                errors.append(problem)
        elif not expected["flow_valid"] and value:
            errors.append(f"flow_id {value:#x} without a record")
        return errors

    def describe(self):
        text = f"{self.label or 'request'} src {self.source} port {self.port} slot {self.slot}"
        if self.ident is not None:
            text += f" {self.ident}"
        return text


class LookupModel:
    def __init__(self, cfg, convert_store=True):
        self.cfg = cfg
        self.convert_store = convert_store
        self.hasher = Hasher(cfg)
        self.flows = {}
        self.past = {}
        self.handles = Handles(cfg["handle_count"])
        self.table = Table(cfg, self.hasher)
        self.handles_empty_raised = False
        self.reasons = {}
        self.created = 0
        self.deleted = 0
        # fins that a testbench's stand-in for cro_seg holds, by key and record direction
        self.held_fins = {}

    # helpers for testbenches
    def flow_of(self, key):
        return self.flows.get(key_value(key))

    def pipe_req(self, source, key, desc=None, ctl=None):
        bucket1, bucket2, index = self.hasher(key)
        req = L.pipe_req_t.zero()
        req["source"] = source
        req["key"] = copy.deepcopy(key_dict(key))
        req["bucket1"] = bucket1
        req["bucket2"] = bucket2
        req["set"] = index
        if desc is not None:
            req["port"] = desc["port"]
            req["slot"] = desc["slot"]
            req["desc"] = copy.deepcopy(desc)
        if ctl is not None:
            req["ctl"] = copy.deepcopy(ctl)
        return req

    def may_create(self, desc):
        flags = desc["flags"]
        return bool((flags["syn"] and not flags["ack"]) or self.cfg["midstream_pickup"])

    # one request, in the order the pipeline accepts them
    def packet(self, desc, now, source=None):
        if source is None:
            source = L.SOURCE_PORT0 + desc["port"]
        key = key_value(desc["key"])
        outcome = Outcome(source, desc["port"], desc["slot"], key)
        flow = self.flows.get(key)
        record = L.flow_record_t.zero()

        if flow is not None:
            lookup = L.LOOKUP_FOUND
            record["fields"] = copy.deepcopy(flow.fields)
        elif self.may_create(desc):
            room = self.table.room(key) if self.handles.available() else "no handle"
            if room == "either":
                outcome.ambiguous = "creation may be refused until a deleted slot is written back"
                room = "created"
            if room == "created":
                lookup = L.LOOKUP_CREATED
                flow = self.create(key)
                record["fields"] = copy.deepcopy(flow.fields)
                outcome.created = flow.ident
            else:
                lookup = L.LOOKUP_REFUSED
                outcome.no_handle = room == "no handle"
        else:
            lookup = L.LOOKUP_ABSENT
        outcome.lookup = lookup

        tcpst_in = {"req": self.pipe_req(source, key, desc=desc), "record": record,
                    "lookup": lookup, "now": now}
        expected = tcpst_model.tcpst(tcpst_in, self.cfg)
        out = expected.out
        if expected.ambiguous:
            outcome.ambiguous = expected.ambiguous
        outcome.pkt_class = out["pkt_class"]

        old_ident = flow.ident if flow is not None else None
        ident = old_ident
        if out["delete_flow"] and flow is not None:
            self.delete(flow, recreate=out["recreate"])
            outcome.deleted = old_ident
            ident = None
            if out["recreate"]:
                flow = self.create(key, keep_home=True)
                ident = flow.ident
                outcome.created = ident
        outcome.ident = ident

        fields = out["record"]["fields"]
        has_record = ident is not None and lookup in (L.LOOKUP_FOUND, L.LOOKUP_CREATED)
        input_fields = record["fields"] if not out["recreate"] else tcpst_model.fresh_record(
            record["fields"])

        action = out["action"]
        d_name = f"dir{out['dir']}"

        # a store whose bytes end beyond a held fin is refused, and the record keeps the fields
        # that only an accepted packet changes
        held = self.held_fins.get((key, out["dir"]))
        window_refused = (has_record and action == L.ACTION_STORE and held is not None and
                          tcpst_model.signed32(out["seq"] + out["length"] - held) > 0)
        if window_refused:
            fields["last_seen"] = out["prior"]["last_seen"]
            for name in ("ts_recent", "lane", "lane_valid", "fin_seen"):
                fields[d_name][name] = out["prior"][name]
            outcome.seg_reason = L.REASON_OUT_OF_WINDOW

        # context slot bits of the sender's direction, set once it has had a burst
        if has_record and not window_refused and (
                action == L.ACTION_CUT or (action == L.ACTION_STORE and
                                           out["pkt_class"] != L.CLASS_FUTURE)):
            fields[d_name]["ctx_valid"] = 1
            fields[d_name]["ctx_replay"] = self.cfg["replay_mode"]

        # a cut-through carries the gap marker the direction owes, and clears it
        owed = 0
        if action == L.ACTION_CUT and has_record and out["length"]:
            sender = input_fields[d_name]
            owed = int(not sender["seg_valid"] and bool(sender["seg_ptr"] & 1))
            if not fields[d_name]["seg_valid"]:
                fields[d_name]["seg_ptr"] = 0

        if has_record and "record" not in expected.free:
            flow.fields = copy.deepcopy(fields)
            flow.fields["flow_id"] = L.flow_id_t.zero()
            flow.remember()

        # verdict as the ring sees it
        verdict = L.verdict_t.zero()
        verdict.update(slot=desc["slot"], flow_valid=int(has_record),
                       dir=out["dir"] if has_record else 0,
                       reason=out["reason"], action=action, lane=out["lane"],
                       offset=out["offset"], trim=out["trim"], length=out["length"],
                       end_of_stream=out["end_of_stream"], abort=out["abort"], gap=owed)
        free = {"plan", "flow_id"} | {name for name in ("lane", "offset", "trim")
                                      if name in expected.free}
        if "dir" in expected.free and has_record:
            verdict["dir"] = desc["dir"] ^ record["fields"]["initiator"]
        if not has_record:
            free |= {"lane", "offset", "trim", "length"}
        seg_op = out["seg_op"]
        if action == L.ACTION_STORE and self.convert_store:
            in_order = out["pkt_class"] in (L.CLASS_IN_ORDER, L.CLASS_PARTLY_OLD)
            verdict["reason"] = L.REASON_OTHER_LANE if in_order else L.REASON_NO_BUFFER
            verdict["action"] = L.ACTION_NONE
            free |= {"lane", "offset", "trim", "length", "end_of_stream"}
            if seg_op == L.SEG_DATA:
                seg_op = L.SEG_NONE
        if window_refused:
            verdict["reason"] = L.REASON_OUT_OF_WINDOW
            verdict["action"] = L.ACTION_NONE
            free |= {"lane", "offset", "trim", "length", "end_of_stream"}
            if seg_op == L.SEG_DATA:
                seg_op = L.SEG_NONE
        outcome.verdict = verdict
        outcome.free = free
        outcome.seg_op = seg_op

        if action == L.ACTION_CUT and has_record:
            sender = input_fields[d_name]
            outcome.notice = {
                "lane": out["lane"],
                "dir": out["dir"],
                "ctx_valid": int(bool(sender["ctx_valid"])
                                 and sender["ctx_replay"] == self.cfg["replay_mode"]),
                "end_of_stream": out["end_of_stream"],
                "abort": out["abort"],
            }

        if outcome.no_handle:
            # raised once until a deleted flow returns a handle
            if not self.handles_empty_raised:
                outcome.event = (L.EVENT_HANDLES_EMPTY, None, desc["seq"])
                self.handles_empty_raised = True
        elif out["event_valid"]:
            kind = out["event_data"]["kind"]
            outcome.event = (kind, None if kind == L.EVENT_TABLE_FULL else ident, desc["seq"])
        elif window_refused:
            outcome.event = (L.EVENT_OUT_OF_WINDOW, ident, desc["seq"])

        reason = verdict["reason"]
        self.reasons[reason] = self.reasons.get(reason, 0) + 1
        return outcome

    def control(self, ctl, now):
        key = key_value(ctl["key"])
        outcome = Outcome(ctl["source"], None, None, key)
        flow = self.flows.get(key)
        record = L.flow_record_t.zero()
        lookup = L.LOOKUP_ABSENT
        if flow is not None:
            lookup = L.LOOKUP_FOUND
            record["fields"] = copy.deepcopy(flow.fields)
        outcome.lookup = lookup
        outcome.ident = flow.ident if flow is not None else None
        tcpst_in = {"req": self.pipe_req(ctl["source"], key, ctl=ctl), "record": record,
                    "lookup": lookup, "now": now}
        expected = tcpst_model.tcpst(tcpst_in, self.cfg)
        out = expected.out
        if lookup == L.LOOKUP_FOUND:
            outcome.seg_op = out["seg_op"]
            if out["delete_flow"]:
                self.delete(flow)
                outcome.deleted = flow.ident
        elif ctl["source"] == L.SOURCE_DRAIN:
            outcome.seg_op = L.SEG_DRAIN_END
        return outcome

    def create(self, key, keep_home=False):
        ident = FlowIdent(key)
        flow = Flow(key, ident)
        flow.fields = L.flow_fields_t.zero()
        flow.fields["valid"] = 1
        flow.fields["key"] = key_dict(key)
        flow.remember()
        self.past.setdefault(key, []).append(flow)
        self.handles.allocate(ident)
        if keep_home:
            home = self.table.ghosts.pop(key)
            self.table.home[key] = home
            if home == ("stash",):
                self.table.stash.add(key)
            else:
                self.table.ways.setdefault(home[1], set()).add(key)
        else:
            self.table.place(key)
        self.flows[key] = flow
        self.created += 1
        return flow

    def delete(self, flow, recreate=False):
        self.handles_empty_raised = False
        self.flows.pop(flow.key)
        self.table.remove(flow.key)
        # the slot is freed at the deletion, unless the record is created again in its line
        if not recreate:
            del self.table.ghosts[flow.key]
        self.handles.release(flow.ident)
        self.deleted += 1

    def expected_free_handles(self):
        return self.handles.free_count()


SEG_TAG_W = 4

seg_op_t = L.Struct("seg_op_t", [
    ("op", 3),
    ("tag", SEG_TAG_W),
    ("flow_id", L.flow_id_t),
    ("dir", 1),
    ("port", 1),
    ("slot", L.SLOT_W),
    ("lane", 1),
    ("seg_ptr", L.SEG_PTR_W),
    ("seg_valid", 1),
    ("next_seq", L.SEQ_W),
    ("isn", L.SEQ_W),
    ("peer_seg_ptr", L.SEG_PTR_W),
    ("peer_seg_valid", 1),
    ("peer_next_seq", L.SEQ_W),
    ("peer_isn", L.SEQ_W),
    ("peer_lane", 1),
    ("peer_ctx_valid", 1),
    ("peer_cut_count", 32),
    ("open", 1),
    ("peer_open", 1),
    ("seq", L.SEQ_W),
    ("length", L.FRAME_LEN_W),
    ("fin", 1),
    ("policy", 1),
    ("ctx_valid", 1),
    ("cut_count", 32),
    ("detail", 32),
    ("gap", 1),
])

seg_res_t = L.Struct("seg_res_t", [
    ("tag", SEG_TAG_W),
    ("seg_ptr", L.SEG_PTR_W),
    ("seg_valid", 1),
    ("next_seq", L.SEQ_W),
    ("action", 2),
    ("reason", L.REASON_W),
    ("plan", L.PLAN_W),
    ("gap", 1),
    ("end_of_stream", 1),
    ("count_needed", 1),
    ("hold_handle", 1),
    ("fin_reached", 1),
    ("stream_begun", 1),
    ("event_valid", 1),
    ("event_data", L.event_t),
])
