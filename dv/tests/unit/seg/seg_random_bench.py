import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cro_model import layout as L
from cro_model.dram import Memory
from cro_model.seg_unit_model import DirectionModel
from seg_random_dram import ClientsDram
from seg_random_slots import Lane
from seg_random_store import StoreEngine
from seg_random_types import (ARRAY_ENTRIES, FREE_ARRAY, FREE_BLOCK, FREE_NODE, LANES, MASK32,
                              decode_array, drain_t, gram_job_t, seg_op_t, seg_res_t)

BLOCK_STACK_BASE = 0x0100000
NODE_STACK_BASE = 0x0200000
SEG_STACK_BASE = 0x0300000
SEG_ARRAY_BASE = 0x0400000
BLOCK_POOL_BASE = 0x1000000
LINK_TABLE_BASE = 0x2000000
TAGS = 16
TRACE = bool(os.environ.get("SEG_RANDOM_TRACE"))


class Failures:
    def __init__(self, limit=40):
        self.items = []
        self.limit = limit
        self.count = 0

    def __call__(self, text):
        self.count += 1
        if len(self.items) < self.limit:
            self.items.append(text)
        elif "not quiet" in text:
            # the reason a run stopped is kept past the limit
            self.items.append(text)
            cocotb.log.error(text)

    def __bool__(self):
        return bool(self.count)


class Stream:
    """Delivered bytes of one direction against the bytes the model committed."""

    def __init__(self, direction):
        self.key = direction.key
        self.fail = direction.fail
        self.position = 0
        self.ended = None
        self.bytes = 0
        self.gaps = 0

    def deliver(self, cycle, offset, data, gap, model, source):
        where = f"cycle {cycle}: {self.key} {source} at {offset}+{len(data)}"
        if self.ended is not None:
            self.fail(f"{where}: bytes after the stream ended ({self.ended})")
        if not data:
            return
        if offset < self.position:
            self.fail(f"{where}: offset before {self.position}, delivered twice")
        elif gap != int(offset != self.position):
            self.fail(f"{where}: gap {gap}, previous byte ended at {self.position}")
        for index, value in enumerate(data):
            expected = model.expect.get(offset + index)
            if expected is None:
                self.fail(f"{where}: offset {offset + index} delivered before it was committed")
                break
            if expected != value:
                self.fail(f"{where}: byte {offset + index} is {value:#04x}, expected "
                          f"{expected:#04x}")
                break
        self.gaps += int(bool(gap))
        self.bytes += len(data)
        self.position = max(self.position, offset + len(data))

    def end(self, cycle, kind):
        if self.ended is not None:
            self.fail(f"cycle {cycle}: {self.key} ended twice ({self.ended}, then {kind})")
        self.ended = kind


class Direction:
    """A flow direction as dispatch sees it: its record fields and its stream."""

    def __init__(self, bench, handle, gen, dir, lane, isn):
        self.bench = bench
        self.handle = handle
        self.gen = gen
        self.dir = dir
        self.lane = lane
        self.isn = isn
        self.key = (handle, gen, dir)
        self.seg_ptr = 0
        self.seg_valid = 0
        self.next_seq = (isn + 1) & MASK32
        self.gap_owed = 0
        self.handed_gap = None
        self.busy = False
        self.deleted = False
        self.length = bench.rng.randint(1500, 4000)
        self.fin_sent = False
        self.model = DirectionModel(bench.quota, lane)
        self.diverged = False
        self.held_at_delete = False
        self.abort_at_delete = False
        self.stream = Stream(self)
        self.salt = bench.rng.getrandbits(32)

    def fail(self, text):
        """The first failure of a direction is reported, later ones follow from it."""
        if self.diverged:
            self.bench.suppressed += 1
            return
        self.diverged = True
        self.bench.fail(text + " (later failures of this direction are not reported)")

    def seq(self, offset):
        return (self.isn + 1 + offset) & MASK32

    def offset(self, seq):
        return (seq - self.isn - 1) & MASK32

    def byte(self, offset, version=0):
        value = (offset * 131 + self.salt + version * 0x5D) & 0xFF
        return value ^ (self.handle & 0x3F) ^ (self.dir << 6)

    def payload(self, offset, length, version=0):
        return bytes(self.byte(offset + index, version) for index in range(length))

    @property
    def live(self):
        return not self.deleted


class SegRandomBench:
    def __init__(self, dut, seed, pool_blocks=64, node_count=2048, array_log2=4, quota=10,
                 handles=4, backpressure=0.3, in_flight=TAGS):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.fail = Failures()
        self.pool_blocks = pool_blocks
        self.node_count = node_count
        self.arrays = 1 << array_log2
        self.array_log2 = array_log2
        self.quota = quota
        self.handles = handles
        self.backpressure = backpressure
        self.memory = Memory(fill=lambda line: 0)
        self.cycle = 0
        self.stats = {"ops": 0, "data": 0, "stored": 0, "cut": 0, "refused": 0, "ninth": 0,
                      "quota": 0, "flush": 0, "delete": 0, "drains": 0, "extends": 0,
                      "finishes": 0, "plans": 0, "differ": 0, "resets": 0, "array_writes": 0,
                      "bytes": 0, "old": 0, "owed_cut": 0, "handed_gap": 0}
        self.labels = {}
        self.pool_base = BLOCK_POOL_BASE
        self.link_base = LINK_TABLE_BASE
        self.dram = ClientsDram(self, self.memory)
        self.directions = {}
        self.gen = {}
        self.no_peek = False
        self.suppressed = 0
        self.reset_cycles = 0
        self.in_flight_limit = in_flight
        self.first_op = None
        self.released = None
        self.first_cycle_ops = 0
        self.datagrams = 0
        self.reset_state()

    # state that a reset clears
    def reset_state(self):
        self.holding = None
        self.waiting = {}
        self.free_tags = deque(range(TAGS))
        self.queue = deque()
        self.counts = deque()
        self.notices = [0] * LANES
        self.lanes = [Lane(self, lane) for lane in range(LANES)]
        self.store = StoreEngine(self)
        self.block_owner = {}
        self.node_owner = {}
        self.array_owner = {}
        self.handle_waits = {}
        self.events = []
        self.gram_expected = []
        self.gram_seen = []
        self.expected_events = []
        self.grants = []
        self.frees = []
        self.refusals = []
        self.in_flight = {}
        self.sampled = None
        self.array_frees = []
        self.directions = {}
        self.free_handles = deque(range(1, self.handles + 1))
        if hasattr(self, "dram"):
            self.dram.reset()

    # configuration and reset
    def configure(self):
        dut = self.dut
        dut.cfg_enable.value = 1
        dut.cfg_pool_blocks.value = self.pool_blocks
        dut.cfg_node_count.value = self.node_count
        dut.cfg_seg_array_log2.value = self.array_log2
        dut.cfg_base_block_stack.value = BLOCK_STACK_BASE
        dut.cfg_base_node_stack.value = NODE_STACK_BASE
        dut.cfg_base_seg_stack.value = SEG_STACK_BASE
        dut.cfg_base_seg_array.value = SEG_ARRAY_BASE
        dut.cfg_dir_quota.value = self.quota
        dut.cfg_low_watermark.value = 2
        dut.cfg_high_watermark.value = 4
        self.drive_idle()

    def drive_idle(self):
        dut = self.dut
        dut.op_valid.value = 0
        dut.op.value = 0
        dut.count_valid.value = 0
        dut.count_seg_ptr.value = 0
        dut.count_cut_count.value = 0
        dut.handle_ready.value = 0
        dut.pop_ready.value = 0
        dut.slot_free_valid.value = 0
        dut.slot_free_kind.value = 0
        dut.slot_free_ptr.value = 0
        dut.plan_read_valid.value = 0
        dut.plan_read_plan.value = 0
        dut.item_read_valid.value = 0
        dut.item_read_index.value = 0
        dut.issued_valid.value = 0
        dut.issued_plan.value = 0
        for name, width in (("rd_req_ready", 3), ("rd_rsp_valid", 3), ("rd_rsp_last", 3),
                            ("wr_req_ready", 3), ("wr_rsp_valid", 3)):
            getattr(dut, name).value = 0

    def check_widths(self):
        dut = self.dut
        for signal, struct in ((dut.op, seg_op_t), (dut.res, seg_res_t)):
            if len(signal) != struct.width:
                raise AssertionError(f"{signal._name} has {len(signal)} bits, the bench "
                                     f"packs {struct.width}")
        if len(dut.pop) != LANES * drain_t.width:
            raise AssertionError(f"pop has {len(dut.pop)} bits, the bench unpacks "
                                 f"{LANES} x {drain_t.width}")

    def reset(self, cycles=5, first_op=None):
        """Reset from the next cycle on; first_op is presented in the first cycle after it."""
        self.dut.rst_n.value = 0
        self.drive_idle()
        self.reset_cycles = cycles
        self.first_op = first_op
        self.stats["resets"] += 1

    # the cycle loop
    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.reset_cycles:
                self.reset_cycles -= 1
                self.dut.rst_n.value = 0
                if self.reset_cycles:
                    continue
                self.reset_state()
                self.drive_idle()
                if self.first_op is not None:
                    self.first_op()
                self.dut.rst_n.value = 1
                self.sampled = None
                self.released = self.cycle
            if self.sampled is not None:
                for client, addr in self.dram.apply(self.cycle, self.sampled["dram"]):
                    if client == 0:
                        self.array_written(addr)
                self.apply(self.sampled)
            self.drive()
            self.dram.drive(self.cycle)
            await ReadOnly()
            self.sampled = self.sample()
            self.sampled["dram"] = self.dram.sample()
            if self.cycle == self.released and self.holding is not None:
                self.first_cycle_ops += 1

    def start(self):
        self.configure()
        self.check_widths()

    def chance(self, rate):
        return self.rng.random() < rate

    # flows and directions
    def new_flow(self, handle, lanes=None):
        gen = self.gen.get(handle, 0)
        self.gen[handle] = gen + 1
        pair = []
        # both directions on one lane, because a delete carries the cut-through count of one
        shared = self.rng.randrange(LANES)
        for dir in range(2):
            lane = shared if lanes is None else lanes[dir]
            isn = (-self.rng.randint(200, 6000)) & MASK32
            direction = Direction(self, handle, gen & 0x3FF, dir, lane, isn)
            self.directions[direction.key] = direction
            pair.append(direction)
        return pair

    def live(self):
        return [d for d in self.directions.values() if d.live]

    def flow_of(self, handle, gen):
        return [self.directions.get((handle, gen, dir)) for dir in range(2)]

    # operations
    def submit(self, kind, direction, **fields):
        self.queue.append((kind, direction, fields))

    def record_op(self, kind, direction, fields):
        op = seg_op_t.zero()
        op.update(op=kind, flow_id={"gen": direction.gen, "handle": direction.handle},
                  dir=direction.dir, port=fields.get("port", direction.lane),
                  lane=direction.lane, seg_ptr=direction.seg_ptr,
                  seg_valid=direction.seg_valid, next_seq=direction.next_seq,
                  isn=direction.isn, seq=fields.get("seq", 0) & MASK32,
                  length=fields.get("length", 0), fin=fields.get("fin", 0),
                  policy=fields.get("policy", 0), cut_count=self.notices[direction.lane],
                  detail=fields.get("detail", 0), ctx_valid=1,
                  gap=int(kind in (L.SEG_DATA, L.SEG_DATAGRAM) and direction.gap_owed))
        peer = fields.get("peer")
        if peer is not None:
            op.update(peer_seg_ptr=peer.seg_ptr, peer_seg_valid=peer.seg_valid,
                      peer_lane=peer.lane, peer_cut_count=self.notices[peer.lane])
        return op

    def pick_op(self):
        for index, (kind, direction, fields) in enumerate(self.queue):
            peer = fields.get("peer")
            if direction.busy or (peer is not None and peer.busy):
                continue
            if fields.get("after", 0) > self.cycle:
                continue
            del self.queue[index]
            return kind, direction, fields
        return None

    def present(self):
        while (self.holding is None and self.free_tags and self.queue
               and len(self.waiting) < self.in_flight_limit):
            picked = self.pick_op()
            if picked is None:
                break
            kind, direction, fields = picked
            if direction.deleted and kind not in (L.SEG_DRAIN_END, L.SEG_DELETE):
                continue
            if kind in (L.SEG_DATA, L.SEG_DATAGRAM):
                fields = self.prepare_data(direction, fields, datagram=kind == L.SEG_DATAGRAM)
                if fields is None:
                    continue
            tag = self.free_tags.popleft()
            op = self.record_op(kind, direction, fields)
            op["tag"] = tag
            direction.busy = True
            if fields.get("peer") is not None:
                fields["peer"].busy = True
            self.holding = (op, kind, direction, fields)
        self.dut.op_valid.value = int(self.holding is not None)
        if self.holding is not None:
            self.dut.op.value = seg_op_t.pack(self.holding[0])

    def prepare_data(self, direction, fields, datagram=False):
        """Builds a packet against the direction's state now, and the model's answers to it."""
        built = fields["build"](direction)
        if built is None:
            return None
        offset, length, fin, port, version, policy = built
        model = direction.model
        payload = direction.payload(offset, length, version)
        if fin:
            direction.fin_sent = True
        self.stats["data"] += 1
        self.stats["bytes"] += length
        if (not direction.seg_valid and offset == model.point and port == direction.lane
                and not model.holds() and not datagram):
            # dispatch cuts a direction without segments through on its own
            outcome, after = model.data(offset, payload, fin, port, policy)[0]
            # dispatch puts the record's owed gap on its cut-through and clears it
            if direction.gap_owed != outcome.gap:
                direction.fail(f"cycle {self.cycle}: {direction.key} cut {offset}+{length} by "
                               f"dispatch with gap owed {direction.gap_owed}, expected "
                               f"{outcome.gap}")
            outcome.gap = direction.gap_owed
            self.stats["owed_cut"] += direction.gap_owed
            direction.gap_owed = 0
            direction.seg_ptr = 0
            direction.model = after
            direction.next_seq = direction.seq(after.point)
            self.labels["dispatch_cut"] = self.labels.get("dispatch_cut", 0) + 1
            self.cut_through(direction, outcome, False, None)
            return None
        candidates = model.data(offset, payload, fin, port, policy, datagram=datagram)
        prepared = {"offset": offset, "payload": payload, "seq": direction.seq(offset),
                    "length": length, "fin": fin, "port": port, "policy": policy,
                    "candidates": candidates}
        if datagram:
            # a chain of one block per started 256 bytes, its first leaf numbered by the count
            self.datagrams += 1
            blocks = min(36, -(-length // 256))
            prepared["detail"] = (self.datagrams & 0xFFFFF) | 1 << 21 | blocks << 22
        return prepared

    def drive(self):
        dut = self.dut
        self.present()

        if self.counts and self.counts[0][0] <= self.cycle:
            _, seg_ptr, count = self.counts.popleft()
            dut.count_valid.value = 1
            dut.count_seg_ptr.value = seg_ptr
            dut.count_cut_count.value = count
        else:
            dut.count_valid.value = 0
        dut.handle_ready.value = int(not self.chance(self.backpressure))

        self.store.drive()
        for lane in self.lanes:
            lane.drive()
        dut.pop_ready.value = sum(lane.pop_ready << lane.index for lane in self.lanes)
        valid = kind = ptr = 0
        for lane in self.lanes:
            if lane.free_out is not None:
                valid |= 1 << lane.index
                kind |= lane.free_out[0] << (2 * lane.index)
                ptr |= lane.free_out[1] << (23 * lane.index)
        dut.slot_free_valid.value = valid
        dut.slot_free_kind.value = kind
        dut.slot_free_ptr.value = ptr

    def sample(self):
        dut = self.dut
        seen = {}
        seen["op"] = self.holding is not None and int(dut.op_ready.value)
        seen["res"] = seg_res_t.unpack(int(dut.res.value)) if int(dut.res_valid.value) else None
        seen["handle"] = (L.flow_id_t.unpack(int(dut.handle_id.value))
                          if int(dut.handle_valid.value) and int(dut.handle_ready.value)
                          else None)
        pops = int(dut.pop_valid.value) & int(dut.pop_ready.value)
        word = int(dut.pop.value)
        mask = (1 << drain_t.width) - 1
        seen["pops"] = [(lane, drain_t.unpack((word >> (drain_t.width * lane)) & mask))
                        for lane in range(LANES) if pops >> lane & 1]
        extends = int(dut.extend_valid.value)
        seen["extends"] = []
        for lane in range(LANES):
            if extends >> lane & 1:
                seen["extends"].append({
                    "lane": lane,
                    "flow": (int(dut.extend_flow_id.value) >> (32 * lane)) & MASK32,
                    "dir": int(dut.extend_dir.value) >> lane & 1,
                    "stop": (int(dut.extend_stop.value) >> (32 * lane)) & MASK32,
                    "end_of_stream": int(dut.extend_end_of_stream.value) >> lane & 1,
                    "abort": int(dut.extend_abort.value) >> lane & 1,
                })
        finishes = int(dut.finish_valid.value)
        seen["finishes"] = [{"lane": lane,
                             "flow": (int(dut.finish_flow_id.value) >> (32 * lane)) & MASK32,
                             "dir": int(dut.finish_dir.value) >> lane & 1}
                            for lane in range(LANES) if finishes >> lane & 1]
        frees = int(dut.slot_free_valid.value) & int(dut.slot_free_ready.value)
        seen["frees"] = [lane for lane in range(LANES) if frees >> lane & 1]
        seen["event"] = (L.event_t.unpack(int(dut.seg_event_data.value))
                         if int(dut.seg_event_valid.value) else None)
        seen["buf_event"] = (L.event_t.unpack(int(dut.buf_event_data.value))
                             if int(dut.buf_event_valid.value) else None)
        seen["gram"] = (gram_job_t.unpack(int(dut.gram_job.value))
                        if int(dut.gram_valid.value) else None)
        seen["store"] = self.store.sample()
        seen["seg_free"] = self.peek_seg_free()
        return seen

    def peek_seg_free(self):
        # the harness has no port for the frees of cro_seg, so its interface is read inside
        try:
            free = self.dut.seg_free
            if int(free.valid.value) and int(free.ready.value):
                return int(free.kind.value), int(free.ptr.value)
        except AttributeError:
            if not self.no_peek:
                self.fail("tb_cro_seg.seg_free is not visible, root and array frees unchecked")
            self.no_peek = True
        return None

    # one sampled cycle
    def apply(self, seen):
        if seen["op"]:
            op, kind, direction, fields = self.holding
            self.holding = None
            self.waiting[op["tag"]] = (op, kind, direction, fields, self.cycle)
            if TRACE:
                self.trace_op(op, kind, direction, fields)
            self.in_flight[op["tag"]] = self.cycle
            self.stats["ops"] += 1
        if seen["res"] is not None:
            if seen["res"]["event_valid"]:
                self.stats["result_events"] = self.stats.get("result_events", 0) + 1
                self.events.append(("seg", self.cycle, seen["res"]["event_data"]))
            self.result(seen["res"])
        if seen["handle"] is not None:
            self.handle_returned(seen["handle"])
        if TRACE:
            for lane, drain in seen["pops"]:
                cocotb.log.info(f"cycle {self.cycle}: pop lane {lane} {drain}")
            for item in seen["extends"] + seen["finishes"]:
                kind = "extend" if "stop" in item else "finish"
                cocotb.log.info(f"cycle {self.cycle}: {kind} {item}")
        for lane, drain in seen["pops"]:
            self.lanes[lane].pop(drain)
        for extend in seen["extends"]:
            self.lanes[extend["lane"]].extend(extend)
        for finish in seen["finishes"]:
            self.lanes[finish["lane"]].finish(finish)
        for lane in seen["frees"]:
            self.lanes[lane].freed()
        if seen["event"] is not None:
            self.events.append(("seg", self.cycle, seen["event"]))
        if seen["buf_event"] is not None:
            self.events.append(("buf", self.cycle, seen["buf_event"]))
        if seen["seg_free"] is not None:
            self.seg_freed(*seen["seg_free"])
        if seen["gram"] is not None:
            self.gram_seen.append(seen["gram"])
        self.store.apply(seen["store"])
        for lane in self.lanes:
            lane.step()

    def trace_op(self, op, kind, direction, fields):
        model = direction.model
        segments = [(segment.start, segment.end) for segment in model.segments.segments]
        cocotb.log.info(f"cycle {self.cycle}: op {kind} {direction.key} tag {op['tag']} "
                        f"{fields.get('offset')}+{fields.get('length')} port {op['port']} seg "
                        f"{op['seg_valid']}/{op['seg_ptr']} fin {op['fin']} policy "
                        f"{op['policy']} lane {direction.lane} point {model.point} segments "
                        f"{segments} drains {model.drains}")

    # results
    def result(self, res):
        if TRACE:
            cocotb.log.info(f"cycle {self.cycle}: result {res}")
        entry = self.waiting.pop(res["tag"], None)
        if entry is None:
            self.fail(f"cycle {self.cycle}: result for tag {res['tag']} that is not in flight")
            return
        op, kind, direction, fields, accepted = entry
        self.free_tags.append(res["tag"])
        self.in_flight.pop(res["tag"], None)
        direction.busy = False
        if fields.get("peer") is not None:
            fields["peer"].busy = False
        handler = {L.SEG_DATA: self.data_result, L.SEG_DATAGRAM: self.data_result,
                   L.SEG_DRAIN_END: self.drain_end_result,
                   L.SEG_FLUSH: self.flush_result, L.SEG_DELETE: self.delete_result}[kind]
        handler(op, res, direction, fields, accepted)
        for side in (direction, fields.get("peer")):
            if side is not None and not self.in_flight_for(side):
                for lane in self.lanes:
                    lane.settle(side)

    def check_record(self, where, res, direction, outcome):
        model = direction.model
        expected_next = direction.seq(outcome.next_offset)
        if res["next_seq"] != expected_next:
            direction.fail(f"{where}: next_seq offset {direction.offset(res['next_seq'])}, "
                           f"expected {outcome.next_offset} ({outcome.label})")
        if outcome.seg_valid is not None and res["seg_valid"] != outcome.seg_valid:
            direction.fail(f"{where}: seg_valid {res['seg_valid']}, expected {outcome.seg_valid} "
                           f"({outcome.label}, segments {model.segments.segments}, drains "
                           f"{model.drains})")

    def matches(self, res, outcome, direction):
        if res["action"] != outcome.action or res["reason"] != outcome.reason:
            return False
        if res["next_seq"] != direction.seq(outcome.next_offset):
            return False
        return True

    def data_result(self, op, res, direction, fields, accepted):
        kind = op["op"]
        offset = fields["offset"]
        payload = fields["payload"]
        where = (f"cycle {self.cycle}: {direction.key} data {offset}+{len(payload)}"
                 f"{' fin' if fields.get('fin') else ''} port {op['port']} policy "
                 f"{op['policy']}")
        candidates = fields["candidates"]
        chosen = None
        for outcome, model in candidates:
            if self.matches(res, outcome, direction):
                chosen = (outcome, model)
                break
        if chosen is None:
            outcome, model = candidates[0]
            direction.fail(f"{where}: action {res['action']} reason {res['reason']} next "
                           f"offset {direction.offset(res['next_seq'])}, expected one of "
                           f"{[repr(o) for o, _ in candidates]}; segments "
                           f"{direction.model.segments.segments} drains "
                           f"{direction.model.drains}")
            chosen = candidates[0]
        outcome, model = chosen

        # the candidates were copied when the operation was presented, before later pops
        popped = {drain.start for drain in direction.model.drains if drain.popped}
        for drain in model.drains:
            drain.popped = drain.popped or drain.start in popped
        direction.model = model
        self.labels[outcome.label] = self.labels.get(outcome.label, 0) + 1
        self.check_record(where, res, direction, outcome)
        if outcome.action == L.ACTION_CUT:
            if res["gap"] != outcome.gap:
                direction.fail(f"{where}: cut with gap {res['gap']}, expected {outcome.gap}")
            if res["end_of_stream"] != outcome.end_of_stream:
                direction.fail(f"{where}: end_of_stream {res['end_of_stream']}, expected "
                               f"{outcome.end_of_stream}")
        if res["count_needed"] != outcome.count_needed:
            direction.fail(f"{where}: count_needed {res['count_needed']}, expected "
                           f"{outcome.count_needed}")
        for event in outcome.events:
            if event[0] != L.EVENT_RETRANS_DIFFER:
                self.expected_events.append((direction, event, self.cycle))
        if outcome.refusal is not None:
            self.stats["refused"] += 1
            if outcome.refusal in ("ninth", "quota", "old"):
                self.stats[outcome.refusal] += 1
            if outcome.refusal == "pool":
                self.refusals.append((accepted, self.cycle, outcome.blocks,
                                      outcome.needs_array, where, len(self.array_owner),
                                      (direction.handle, direction.gen, direction.dir,
                                       op["seq"])))
        if any(event[0] == L.EVENT_QUOTA_FLUSH for event in outcome.events):
            self.stats["quota"] += 1
        self.update_record(direction, res, data=True)

        # the lanes and the store engine follow the unit's action, also after a mismatch
        if res["action"] == L.ACTION_CUT:
            self.stats["cut"] += 1
            if outcome.action != L.ACTION_CUT:
                outcome.cut = (offset, payload)
                outcome.gap = res["gap"]
                outcome.end_of_stream = res["end_of_stream"]
            self.cut_through(direction, outcome, bool(res["count_needed"]), res)
        elif res["action"] == L.ACTION_STORE:
            self.stats["stored"] += 1
            if outcome.blocks:
                self.grants.append((self.cycle, outcome.blocks))
            differ = [event for event in outcome.events if event[0] == L.EVENT_RETRANS_DIFFER]
            self.store.expect(res["plan"], direction, op, payload, fields["offset"],
                              outcome, differ)
            if kind == L.SEG_DATAGRAM:
                self.gram_expected.append((res["plan"], op["detail"], op["length"],
                                           op["port"]))
        self.mark_pushes(direction)

    def in_flight_for(self, direction):
        return any(entry[2] is direction or entry[3].get("peer") is direction
                   for entry in self.waiting.values()) or (
            self.holding is not None and (self.holding[2] is direction
                                          or self.holding[3].get("peer") is direction))

    def update_record(self, direction, res, data=False):
        if res["seg_valid"]:
            owner = self.array_owner.get(res["seg_ptr"])
            if owner is not None and owner != direction.key:
                self.fail(f"cycle {self.cycle}: array {res['seg_ptr']} given to "
                          f"{direction.key} while {owner} holds it")
            self.array_owner[res["seg_ptr"]] = direction.key
        # a direction without an array keeps an owed gap in bit 0 of its array pointer
        if data:
            if direction.gap_owed and res["seg_valid"]:
                direction.handed_gap = direction.offset(direction.next_seq)
                self.stats["handed_gap"] += 1
            direction.gap_owed = int(res["action"] != L.ACTION_CUT and not res["seg_valid"]
                                     and bool(res["gap"]))
        elif direction.seg_valid:
            # an array returned with only a marker owed hands it to the record
            direction.gap_owed = int(not res["seg_valid"] and bool(res["gap"]))
        if not res["seg_valid"] and not direction.model.holds():
            direction.model.array = False
        direction.seg_ptr = res["seg_ptr"] if res["seg_valid"] else direction.gap_owed
        direction.seg_valid = res["seg_valid"]
        direction.next_seq = res["next_seq"]

    def cut_through(self, direction, outcome, fill, res):
        lane = self.lanes[direction.lane]
        self.notices[direction.lane] = (self.notices[direction.lane] + 1) & MASK32
        start, data = outcome.cut
        lane.cut(direction, start, data, outcome.gap, outcome.end_of_stream)
        if fill:
            self.counts.append((self.cycle + self.rng.randint(1, 20), res["seg_ptr"],
                                self.notices[direction.lane]))

    def mark_pushes(self, direction):
        for drain in direction.model.drains[:1]:
            drain.pushed = True

    def drain_end_result(self, op, res, direction, fields, accepted):
        where = f"cycle {self.cycle}: {direction.key} drain-done at {fields['offset']}"
        outcome = direction.model.drain_end(fields["offset"])
        if direction.live:
            self.check_record(where, res, direction, outcome)
            self.update_record(direction, res)
        if outcome.finished:
            fields["slot"].finish_expected = True
            self.stats["finishes"] += 1
        self.mark_pushes(direction)
        self.release_array(direction)

    def release_array(self, direction):
        if not direction.model.holds() and not direction.model.array:
            for array, owner in list(self.array_owner.items()):
                if owner == direction.key:
                    del self.array_owner[array]

    def flush_result(self, op, res, direction, fields, accepted):
        where = f"cycle {self.cycle}: {direction.key} flush"
        outcome = direction.model.pressure_flush()
        self.stats["flush"] += 1
        self.check_record(where, res, direction, outcome)
        self.update_record(direction, res)
        for event in outcome.events:
            self.expected_events.append((direction, event, self.cycle))
        self.mark_pushes(direction)

    def delete_result(self, op, res, direction, fields, accepted):
        peer = fields["peer"]
        self.stats["delete"] += 1
        hold = False
        for side in (direction, peer):
            side.deleted = True
            side.held_at_delete = side.model.delete()
            side.abort_at_delete = any(drain.abort for drain in side.model.drains)
            hold |= side.held_at_delete
            self.mark_pushes(side)
            self.release_array(side)
        owed = any(side.model.record_seg_valid() is None for side in (direction, peer))
        if res["hold_handle"] != int(hold) and not owed:
            direction.fail(f"cycle {self.cycle}: delete of handle {direction.handle} gen "
                           f"{direction.gen}: hold_handle {res['hold_handle']}, expected "
                           f"{int(hold)}")
        if res["hold_handle"]:
            self.handle_waits[(direction.handle, direction.gen)] = self.cycle
        else:
            self.reuse_handle(direction.handle)

    def handle_returned(self, flow_id):
        # the handle may come back with its own generation or with the next one
        key = (flow_id["handle"], flow_id["gen"])
        if key not in self.handle_waits:
            key = (flow_id["handle"], (flow_id["gen"] - 1) & 0x3FF)
        if key not in self.handle_waits:
            self.fail(f"cycle {self.cycle}: handle {key} returned, not held")
            return
        for side in self.flow_of(*key):
            if side is not None and side.model.drains:
                self.fail(f"cycle {self.cycle}: handle {key} returned while {side.key} still "
                          f"has drains {side.model.drains}")
        del self.handle_waits[key]
        self.reuse_handle(key[0])

    def reuse_handle(self, handle):
        self.free_handles.append(handle)

    # dram side
    def array_written(self, addr):
        self.stats["array_writes"] += 1
        index = (addr - SEG_ARRAY_BASE) >> 8
        if not 0 <= index < self.arrays:
            self.fail(f"cycle {self.cycle}: array write at {addr:#x} outside the region")
            return
        if (addr & 0xFF) == 0xC0:
            self.check_array(index)

    def check_array(self, index):
        raw = self.memory.read_bytes(SEG_ARRAY_BASE + 256 * index, 256)
        header, entries = decode_array(int.from_bytes(raw, "little"))
        count = header["count"]
        if count > ARRAY_ENTRIES:
            self.fail(f"cycle {self.cycle}: array {index} holds {count} segments")
            return
        used = entries[:count]
        base = header["next_seq"]
        if TRACE:
            owner = self.array_owner.get(index)
            direction = self.directions.get(owner)
            if direction is not None:
                spans = [(direction.offset(entry["start"]),
                          direction.offset(entry["start"]) + entry["length"], entry["blocks"],
                          entry["draining"]) for entry in used]
                cocotb.log.info(f"cycle {self.cycle}: array {index} of {owner}: next "
                                f"{direction.offset(base)} count {count} entries {spans}")
        previous = None
        for entry in used:
            start = (entry["start"] - base) & MASK32
            stop = (entry["start"] + entry["length"] - base) & MASK32
            if start >= (1 << 31):
                start -= 1 << 32
            if stop >= (1 << 31):
                stop -= 1 << 32
            if stop <= start:
                self.fail(f"cycle {self.cycle}: array {index} entry at {entry['start']:#x} "
                          f"holds {entry['length']} bytes")
            # a segment may start where a closed one ends only at or before the in-order point
            if previous is not None and (start < previous or (start == previous and start > 0)):
                self.fail(f"cycle {self.cycle}: array {index} entries not sorted, disjoint "
                          f"and non-adjacent: {[(e['start'], e['length']) for e in used]} "
                          f"(next_seq {base:#x})")
                break
            if entry["blocks"] < 1 or entry["blocks"] > 961:
                self.fail(f"cycle {self.cycle}: array {index} entry with {entry['blocks']} "
                          f"blocks")
            previous = stop

    def seg_freed(self, kind, ptr):
        if kind == FREE_ARRAY:
            self.array_frees.append(self.cycle)
            if ptr in self.array_owner and self.directions.get(self.array_owner[ptr]) and \
                    self.directions[self.array_owner[ptr]].model.holds():
                self.fail(f"cycle {self.cycle}: array {ptr} freed while "
                          f"{self.array_owner[ptr]} still holds data")
            self.array_owner.pop(ptr, None)
        elif kind == FREE_NODE:
            self.node_free(ptr, "seg")
        elif kind == FREE_BLOCK:
            self.fail(f"cycle {self.cycle}: cro_seg freed block {ptr}")

    def node_free(self, node, who):
        if node not in self.node_owner:
            self.fail(f"cycle {self.cycle}: node {node} freed by {who} but not owned "
                      f"(double free or never written)")
        self.node_owner.pop(node, None)

    def block_free(self, block, key):
        owner = self.block_owner.pop(block, None)
        if owner is None:
            self.fail(f"cycle {self.cycle}: block {block} freed by the slot of {key} but not "
                      f"owned (double free or never written)")
        elif owner != key:
            self.fail(f"cycle {self.cycle}: block {block} of {owner} freed by the drain of "
                      f"{key}")
        self.frees.append(self.cycle)

    # quiet and final checks
    def busy(self):
        return (self.holding is not None or self.waiting or self.queue or self.counts
                or self.store.busy() or any(lane.busy() for lane in self.lanes))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def describe(self):
        drains = [(d.key, d.model.drains) for d in self.directions.values() if d.model.drains]
        return (f"queue {len(self.queue)}, in flight {len(self.waiting)}, store "
                f"{self.store.describe()}, lanes {[lane.describe() for lane in self.lanes]}, "
                f"drains {drains}, "
                f"live {[d.key for d in self.live()]}, held handles {sorted(self.handle_waits)}, "
                f"free handles {list(self.free_handles)}")

    async def quiet(self, timeout=60000, settle=100):
        start = self.cycle
        while True:
            await self.cycles(settle)
            if not self.busy() and not any(d.model.drains for d in self.directions.values()
                                           if not d.deleted or d.model.drains):
                await self.cycles(settle)
                if not self.busy():
                    return
            if self.cycle - start > timeout:
                self.fail(f"cycle {self.cycle}: not quiet after {timeout} cycles: "
                          f"{self.describe()}")
                raise AssertionError("\n  ".join(self.fail.items))

    # end of a run
    def final_checks(self):
        dut = self.dut
        where = f"cycle {self.cycle}: at the end"
        for direction in self.directions.values():
            model = direction.model
            if model.drains or model.segments:
                self.fail(f"{where}: {direction.key} still holds {model.drains} "
                          f"{model.segments.segments}")
            if direction.stream.position != model.committed:
                self.fail(f"{where}: {direction.key} delivered up to "
                          f"{direction.stream.position}, committed {model.committed}")
            # a stream with nothing held at the delete is ended by dispatch, not by a drain
            if direction.held_at_delete and direction.stream.ended is None:
                self.fail(f"{where}: {direction.key} deleted without an end of stream")
            elif direction.abort_at_delete and \
                    direction.stream.ended != "abort":
                self.fail(f"{where}: {direction.key} deleted with an open stream, which ended "
                          f"with {direction.stream.ended} rather than abort")
        gauges = ((dut.free_blocks, self.pool_blocks, "blocks"),
                  (dut.free_nodes, self.node_count, "nodes"),
                  (dut.free_seg_arrays, self.arrays, "segment arrays"))
        for signal, size, name in gauges:
            if int(signal.value) != size:
                self.fail(f"{where}: {int(signal.value)} free {name} of {size}")
        for owner, name in ((self.block_owner, "blocks"), (self.node_owner, "nodes")):
            if owner:
                self.fail(f"{where}: {name} never freed: {sorted(owner)[:20]}")
        if self.handle_waits:
            self.fail(f"{where}: handles never returned: {sorted(self.handle_waits)}")
        self.dram_errors()
        self.check_datagrams()
        self.check_events()
        self.check_buf_events()
        self.check_refusals()

    def check_datagrams(self):
        """Every stored datagram hands the store engine one plan naming its chain and length."""
        seen = sorted((job["plan"], job["chain"] | 1 << 21 | job["chain_blocks"] << 22,
                       job["length"], job["port"]) for job in self.gram_seen)
        expected = sorted(self.gram_expected)
        if seen != expected:
            self.fail(f"datagram plans {seen[:6]}, expected {expected[:6]}")
        self.stats["datagram_plans"] = len(seen)

    def dram_errors(self):
        for error in self.dram.errors[:10]:
            self.fail(error)

    def check_events(self):
        expected = {}
        for direction, (kind, offset, detail), cycle in self.expected_events:
            key = (direction.handle, direction.gen, direction.dir)
            expected.setdefault(key, []).append((kind, direction.seq(offset), detail))
        seen = {}
        for source, cycle, event in self.events:
            if source != "seg":
                continue
            flow = event["flow_id"]
            key = (flow["handle"], flow["gen"], event["dir"])
            seen.setdefault(key, []).append((event["kind"], event["seq"], event["detail"]))
        for key in set(expected) | set(seen):
            want = expected.get(key, [])
            got = seen.get(key, [])
            optional = [e for e in want if e[0] == L.EVENT_PRESSURE_FLUSH]
            want = [e for e in want if e[0] != L.EVENT_PRESSURE_FLUSH]
            got_required = [e for e in got if e[0] != L.EVENT_PRESSURE_FLUSH]
            if [(k, s) for k, s, _ in want] != [(k, s) for k, s, _ in got_required]:
                self.fail(f"events of {key}: {[(k, s) for k, s, _ in got_required]}, "
                          f"expected {[(k, s) for k, s, _ in want]}")
                continue
            for (kind, seq, detail), (_, _, value) in zip(want, got_required):
                if kind == L.EVENT_QUOTA_FLUSH and (value & 0xFFFFFF) != detail:
                    self.fail(f"quota flush of {key} at {seq:#x}: {value & 0xFFFFFF} blocks, "
                              f"expected {detail}")
            extra = [e for e in got if e[0] == L.EVENT_PRESSURE_FLUSH]
            if len(extra) > len(optional):
                self.fail(f"events of {key}: {len(extra)} pressure flushes for "
                          f"{len(optional)} flushes of buffered data")
        self.stats["events"] = len(self.events)
        self.stats["first_cycle_ops"] = self.first_cycle_ops
        self.stats["suppressed"] = self.suppressed

    def check_buf_events(self):
        """Every pool event belongs to a refused store, and one run-out gives one event."""
        refused = {}
        for accepted, answered, blocks, needs_array, where, arrays_held, event_key in self.refusals:
            refused.setdefault(event_key, []).append((blocks, needs_array))
        for source, cycle, event in self.events:
            if source != "buf":
                continue
            flow = event["flow_id"]
            key = (flow["handle"], flow["gen"], event["dir"], event["seq"])
            stores = refused.get(key)
            if not stores:
                self.fail(f"cycle {cycle}: {event} names no store refused for want of blocks "
                          f"or arrays")
                continue
            blocks, needs_array = stores[0]
            if event["kind"] == L.EVENT_POOL_EMPTY and event["detail"] == 0 and not blocks:
                self.fail(f"cycle {cycle}: pool-empty event for a store that needs no block")
            if event["kind"] == L.EVENT_SEG_ARRAYS_EMPTY and not needs_array:
                self.fail(f"cycle {cycle}: arrays-empty event for a direction that holds one")
        self.stats["buf_events"] = sum(1 for source, _, _ in self.events if source == "buf")

    def check_refusals(self):
        """A store refused for want of blocks must have found fewer free than it needed at
        some cycle between its operation and its result."""
        for accepted, answered, blocks, needs_array, where, arrays_held, _ in self.refusals:
            granted = sum(count for cycle, count in self.grants if cycle <= answered + 200)
            freed = sum(1 for cycle in self.frees if cycle < accepted - 20)
            least_free = self.pool_blocks - granted + freed
            if blocks <= least_free and not (needs_array and arrays_held + TAGS
                                             >= self.arrays):
                self.fail(f"{where}: refused for {blocks} blocks, at least {least_free} free")

    def report(self):
        self.stats["delivered"] = sum(d.stream.bytes for d in self.directions.values())
        self.stats["gaps"] = sum(d.stream.gaps for d in self.directions.values())
        self.stats["cycles"] = self.cycle
        stats = " ".join(f"{name} {value}" for name, value in sorted(self.stats.items()))
        labels = " ".join(f"{name} {value}" for name, value in sorted(self.labels.items()))
        cocotb.log.info(f"seed {self.seed}: {stats}")
        cocotb.log.info(f"seed {self.seed} outcomes: {labels}")
        cocotb.log.info(f"seed {self.seed}: {self.fail.count} failures")

    def raise_failures(self):
        if self.fail:
            raise AssertionError(f"seed {self.seed}: {self.fail.count} failures\n  "
                                 + "\n  ".join(self.fail.items))
