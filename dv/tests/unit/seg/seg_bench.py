from collections import deque

from cocotb.triggers import ReadOnly, RisingEdge

from cro_model import layout as L
from cro_model.lookup_model import seg_op_t, seg_res_t

LANES = 2
PLAN_W = 8
PLAN_SEQ_W = 9
ITEM_INDEX_W = 10
NODE_PTR_W = 21
BLOCK_PTR_W = 23
SEG_PTR_W = 18
BLOCK_BYTES = 256
MEM_LATENCY = 30

ITEM_WRITE, ITEM_COMPARE, ITEM_OVERWRITE, ITEM_WORD, ITEM_COPY = range(5)
ACTION_NONE, ACTION_CUT, ACTION_STORE = range(3)

drain_t = L.Struct("drain_t", [
    ("flow_id", L.flow_id_t),
    ("dir", 1),
    ("seg_ptr", SEG_PTR_W),
    ("leaf", NODE_PTR_W),
    ("entry", 5),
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



# a drain-done report names the array, the stop's flags and a drain without a leaf (entry 0)
def done_detail(drain):
    return (drain["seg_ptr"] | drain["end_of_stream"] << SEG_PTR_W | drain["abort"] << (SEG_PTR_W + 1)
            | int(drain["entry"] == 0) << (SEG_PTR_W + 2))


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

leaf_entry_t = L.Struct("leaf_entry_t", [
    ("spare", 64 - 23 - 8 - 9 - 13),
    ("span_offset", 13),
    ("bytes", 9),
    ("first", 8),
    ("block", BLOCK_PTR_W),
])

item_write_t = L.Struct("item_write_t", [
    ("spare", 124 - 14 - 9 - 8 - 64 - 5 - 21),
    ("leaf", NODE_PTR_W),
    ("word", 5),
    ("entry", leaf_entry_t),
    ("offset", 8),
    ("bytes", 9),
    ("src", L.FRAME_LEN_W),
])

item_overlap_t = L.Struct("item_overlap_t", [
    ("spare", 124 - 28 - 32 - 21),
    ("root", NODE_PTR_W),
    ("seq", 32),
    ("bytes", L.FRAME_LEN_W),
    ("src", L.FRAME_LEN_W),
])

item_word_t = L.Struct("item_word_t", [
    ("spare", 124 - 64 - 5 - 21),
    ("node", NODE_PTR_W),
    ("word", 5),
    ("value", 64),
])

item_copy_t = L.Struct("item_copy_t", [
    ("spare", 124 - 42 - 5 - 5 - 13 - 1),
    ("header", 1),
    ("span", 13),
    ("from", NODE_PTR_W),
    ("to", NODE_PTR_W),
    ("at", 5),
    ("count", 5),
])

BODIES = {ITEM_WRITE: item_write_t, ITEM_COMPARE: item_overlap_t,
          ITEM_OVERWRITE: item_overlap_t, ITEM_WORD: item_word_t, ITEM_COPY: item_copy_t}


def decode_item(word):
    kind = word >> 124
    body = BODIES[kind].unpack(word & ((1 << 124) - 1))
    body["kind"] = kind
    return body


class Direction:
    """The two record fields that dispatch keeps for cro_seg, per flow direction."""

    def __init__(self, flow, dir, isn, lane):
        self.flow = flow
        self.dir = dir
        self.isn = isn
        self.lane = lane
        self.next_seq = (isn + 1) & 0xFFFFFFFF
        self.seg_ptr = 0
        self.seg_valid = 0
        self.gap = 0
        self.open = 0
        self.busy = False
        self.queue = deque()


class SegModel:
    """The buffering rules of the specification for one direction, with sequence numbers that
    do not wrap."""

    def __init__(self, next_seq, lane, segments=8):
        self.n = next_seq
        self.delivered = next_seq
        self.lane = lane
        self.segments = []
        self.limit = segments
        self.drain = None
        self.fin = None

    def data(self, seq, length, port, fin=False):
        start, stop = seq, seq + length
        out = {"action": ACTION_NONE, "reason": 0, "new": 0, "overlap": 0, "drain": None,
               "ninth": False, "eos": 0}
        head = self.segments[0] if self.segments else None
        if (start == self.n and self.drain is None and port == self.lane
                and self.delivered == self.n and length
                and (head is None or stop <= head[0])):
            out["action"] = ACTION_CUT
            self.n = self.delivered = stop
            out["eos"] = int(fin)
        else:
            touched = [s for s in self.segments if s[0] <= stop and s[1] >= start
                       and s[1] >= self.n]
            holes = len(self.segments) - (1 if self.drain is not None else 0)
            if not touched and start != self.n and holes >= self.limit:
                out["ninth"] = True
                out["reason"] = L.REASON_NO_BUFFER
                if start == self.n:
                    self.n = stop
            else:
                overlap = sum(max(0, min(stop, s[1]) - max(start, s[0])) for s in touched)
                merged = [min([start] + [s[0] for s in touched]),
                          max([stop] + [s[1] for s in touched])]
                draining = any(s is head and self.drain for s in touched)
                self.segments = sorted([s for s in self.segments if s not in touched] + [merged])
                if draining:
                    self.segments[0] = merged
                out["action"] = ACTION_STORE
                out["new"] = length - overlap
                out["overlap"] = overlap
                if start == self.n and port != self.lane:
                    out["reason"] = L.REASON_OTHER_LANE
                if fin:
                    self.fin = stop
        self.settle(out)
        out["next_seq"] = self.n
        return out

    def settle(self, out):
        if not self.segments:
            return
        head = self.segments[0]
        if self.drain is None and head[0] <= self.n:
            self.drain = {"start": head[0], "stop": head[1], "gap": int(head[0] != self.delivered)}
            self.n = max(self.n, head[1])
            self.delivered = head[1]
            out["drain"] = dict(self.drain)
        elif self.drain is not None and head[1] != self.drain["stop"]:
            self.drain["stop"] = head[1]
            self.n = max(self.n, head[1])
            self.delivered = head[1]
            out["extend"] = head[1]

    def finish(self):
        self.segments.pop(0)
        self.drain = None
        out = {}
        if self.segments and self.segments[0][0] <= self.n:
            self.settle(out)
        return out


class SegBench:
    def __init__(self, dut, store_delay=20, drain_delay=40):
        self.dut = dut
        self.cycle = 0
        self.failures = []
        self.store_delay = store_delay
        self.drain_delay = drain_delay
        self.memory = {}
        self.reads = [deque() for _ in range(3)]
        self.beats = [deque() for _ in range(3)]
        self.writes = [deque() for _ in range(3)]
        self.directions = {}
        self.holding = None
        self.free_tags = deque(range(16))
        self.waiting = {}
        self.results = []
        self.counts = deque()
        self.plans = deque()
        self.plan_read = None
        self.item_reads = deque()
        self.reporting = None
        self.plan_log = {}
        self.plan_history = []
        self.drains = []
        self.running = {}
        self.extends = []
        self.finishes = []
        self.events = []
        self.result_events = []
        self.handles = []
        self.tracks = []
        self.sampled = None
        self.pops_held = False
        self.counts_held = False
        self.plan_ranges = {}
        self.reported = set()
        self.drain_end_record = True
        # a drain-done report carries the notices of whichever lane dispatch picks
        self.drain_end_cut_count = 0

    # configuration and reset
    async def start(self, quota=512, pool_blocks=4096):
        dut = self.dut
        dut.cfg_enable.value = 1
        dut.cfg_pool_blocks.value = pool_blocks
        dut.cfg_node_count.value = 4096
        dut.cfg_seg_array_log2.value = 10
        dut.cfg_base_block_stack.value = 0x100000
        dut.cfg_base_node_stack.value = 0x200000
        dut.cfg_base_seg_stack.value = 0x300000
        dut.cfg_base_seg_array.value = 0x400000
        dut.cfg_dir_quota.value = quota
        dut.cfg_low_watermark.value = 16
        dut.cfg_high_watermark.value = 32
        self.drive_idle()
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.op_valid.value = 0
        dut.op.value = 0
        dut.count_valid.value = 0
        dut.count_seg_ptr.value = 0
        dut.count_cut_count.value = 0
        dut.handle_ready.value = 1
        dut.pop_ready.value = (1 << LANES) - 1
        dut.slot_free_valid.value = 0
        dut.slot_free_kind.value = 0
        dut.slot_free_ptr.value = 0
        dut.plan_read_valid.value = 0
        dut.plan_read_plan.value = 0
        dut.item_read_valid.value = 0
        dut.item_read_index.value = 0
        dut.issued_valid.value = 0
        dut.issued_plan.value = 0
        dut.rd_req_ready.value = 0b111
        dut.rd_rsp_valid.value = 0
        dut.rd_rsp_data.value = 0
        dut.rd_rsp_tag.value = 0
        dut.rd_rsp_last.value = 0
        dut.wr_req_ready.value = 0b111
        dut.wr_rsp_valid.value = 0
        dut.wr_rsp_tag.value = 0

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if not int(self.dut.rst_n.value):
                self.sampled = None
                self.drive_idle()
                continue
            if self.sampled is not None:
                self.apply(self.sampled)
            self.drive()
            await ReadOnly()
            self.sampled = self.sample()

    # directions and operations
    def direction(self, flow, dir=0, isn=999, lane=0):
        direction = Direction(flow, dir, isn, lane)
        self.directions[(flow, dir)] = direction
        return direction

    def op(self, direction, kind, seq=0, length=0, port=None, fin=0, policy=0, detail=0,
           flow=None, peer=None, delay=0, cut_count=0):
        done = {}
        op = seg_op_t.zero()
        op.update(op=kind, flow_id=L.flow_id_t.unpack(flow if flow is not None else
                                                      direction.flow),
                  dir=direction.dir, port=direction.lane if port is None else port,
                  lane=direction.lane, seq=seq & 0xFFFFFFFF, length=length, fin=fin,
                  policy=policy, detail=detail, isn=direction.isn, cut_count=cut_count)
        direction.queue.append((op, done, peer, self.cycle + delay))
        return done

    async def wait(self, done, timeout=4000):
        start = self.cycle
        while "res" not in done:
            await RisingEdge(self.dut.clk)
            if self.cycle - start > timeout:
                raise AssertionError(f"cycle {self.cycle}: no result for {done}")
        return done["res"]

    async def data(self, direction, seq, length, port=None, fin=0, policy=0):
        return await self.wait(self.op(direction, L.SEG_DATA, seq, length, port, fin, policy))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def quiet(self, settle=200, timeout=20000):
        start = self.cycle
        while True:
            await self.cycles(settle)
            busy = (self.holding or self.waiting or self.plans or self.reporting
                    or any(d.queue or d.busy for d in self.directions.values())
                    or any(self.reads) or any(self.beats) or self.running)
            if not busy:
                return
            if self.cycle - start > timeout:
                queued = {key: len(d.queue) for key, d in self.directions.items() if d.queue}
                busy = [key for key, d in self.directions.items() if d.busy]
                raise AssertionError(
                    f"cycle {self.cycle}: bench not quiet: holding {self.holding is not None}, "
                    f"waiting {list(self.waiting)}, plans {list(self.plans)}, reporting "
                    f"{self.reporting}, queued {queued}, busy {busy}, running "
                    f"{list(self.running)}, drains {self.drains}, extends {self.extends}, "
                    f"results {[(op['op'], op['seq'], r['action'], r['reason']) for op, r in self.results[-6:]]}")

    # one cycle
    def drive(self):
        dut = self.dut

        # operations, one direction at a time per flow direction
        if self.holding is None and self.free_tags:
            for direction in self.directions.values():
                # requests of one direction that are due go in order, later ones may pass
                due = [entry for entry in direction.queue if entry[3] <= self.cycle]
                if due and not direction.busy:
                    direction.queue.remove(due[0])
                    op, done, peer, _ = due[0]
                    tag = self.free_tags.popleft()
                    op["tag"] = tag
                    op["seg_ptr"] = direction.seg_ptr
                    op["seg_valid"] = direction.seg_valid
                    op["next_seq"] = direction.next_seq
                    op["open"] = direction.open
                    op["gap"] = int(op["op"] == L.SEG_DATA and not direction.seg_valid and
                                    direction.gap)
                    op["ctx_valid"] = 1
                    if op["op"] == L.SEG_DRAIN_END and not self.drain_end_record:
                        op["seg_valid"] = 0
                    if peer is not None:
                        op["peer_seg_ptr"] = peer.seg_ptr
                        op["peer_seg_valid"] = peer.seg_valid
                        op.update(peer_next_seq=peer.next_seq, peer_isn=peer.isn,
                                  peer_lane=peer.lane, peer_ctx_valid=1, peer_open=peer.open)
                    direction.busy = True
                    self.holding = (op, done, direction)
                    self.waiting[tag] = (op, done, direction)
                    break
        dut.op_valid.value = int(self.holding is not None)
        if self.holding is not None:
            dut.op.value = seg_op_t.pack(self.holding[0])

        dut.pop_ready.value = 0 if self.pops_held else (1 << LANES) - 1
        if self.counts and not self.counts_held:
            seg_ptr, count = self.counts.popleft()
            dut.count_valid.value = 1
            dut.count_seg_ptr.value = seg_ptr
            dut.count_cut_count.value = count
        else:
            dut.count_valid.value = 0

        # store engine: read the plan head, its items, then report it
        dut.plan_read_valid.value = 0
        dut.item_read_valid.value = 0
        if self.plan_read is None and self.plans and self.plans[0][0] <= self.cycle:
            _, plan = self.plans.popleft()
            self.plan_read = {"plan": plan, "step": "head", "items": []}
            dut.plan_read_valid.value = 1
            dut.plan_read_plan.value = plan
        elif self.plan_read is not None and self.plan_read["step"] == "items":
            read = self.plan_read
            if read["next"] < read["count"]:
                dut.item_read_valid.value = 1
                dut.item_read_index.value = (read["first"] + read["next"]) % 1024
                read["next"] += 1
        dut.issued_valid.value = int(self.reporting is not None)
        if self.reporting is not None:
            dut.issued_plan.value = self.reporting

        # dram read beats
        valid = 0
        data = 0
        tags = 0
        last = 0
        for client in range(3):
            while self.reads[client] and self.reads[client][0][0] <= self.cycle:
                _, addr, beats, tag = self.reads[client].popleft()
                for beat in range(beats + 1):
                    self.beats[client].append((addr + 64 * beat, tag, beat == beats))
            if self.beats[client]:
                addr, tag, final = self.beats[client].popleft()
                valid |= 1 << client
                data |= int.from_bytes(self.memory.get(addr, bytes(64)), "little") << (512 * client)
                tags |= tag << (8 * client)
                last |= int(final) << client
        dut.rd_rsp_valid.value = valid
        dut.rd_rsp_data.value = data
        dut.rd_rsp_tag.value = tags
        dut.rd_rsp_last.value = last

    def sample(self):
        dut = self.dut
        seen = {}
        seen["op"] = self.holding is not None and int(dut.op_ready.value)
        seen["res"] = seg_res_t.unpack(int(dut.res.value)) if int(dut.res_valid.value) else None
        seen["handle"] = (L.flow_id_t.unpack(int(dut.handle_id.value))
                          if int(dut.handle_valid.value) else None)
        pops = int(dut.pop_valid.value) & int(dut.pop_ready.value)
        word = int(dut.pop.value)
        seen["pops"] = [(lane, drain_t.unpack((word >> (drain_t.width * lane))
                                              & ((1 << drain_t.width) - 1)))
                        for lane in range(LANES) if pops >> lane & 1]
        extends = int(dut.extend_valid.value)
        seen["extends"] = []
        for lane in range(LANES):
            if extends >> lane & 1:
                seen["extends"].append({
                    "lane": lane,
                    "flow": (int(dut.extend_flow_id.value) >> (32 * lane)) & 0xFFFFFFFF,
                    "dir": int(dut.extend_dir.value) >> lane & 1,
                    "stop": (int(dut.extend_stop.value) >> (32 * lane)) & 0xFFFFFFFF,
                    "end_of_stream": int(dut.extend_end_of_stream.value) >> lane & 1,
                    "abort": int(dut.extend_abort.value) >> lane & 1,
                })
        finishes = int(dut.finish_valid.value)
        seen["finishes"] = [{"lane": lane,
                             "flow": (int(dut.finish_flow_id.value) >> (32 * lane)) & 0xFFFFFFFF,
                             "dir": int(dut.finish_dir.value) >> lane & 1}
                            for lane in range(LANES) if finishes >> lane & 1]
        seen["head"] = (plan_head_t.unpack(int(dut.plan_read_head.value))
                        if int(dut.plan_read_valid.value) else None)
        seen["item"] = int(dut.item_read_valid.value)
        seen["item_word"] = None
        seen["issued"] = self.reporting is not None and int(dut.issued_ready.value)
        seen["event"] = (L.event_t.unpack(int(dut.seg_event_data.value))
                         if int(dut.seg_event_valid.value) else None)
        seen["track"] = ((int(dut.track_flow_id.value), int(dut.track_dir.value),
                          int(dut.track_blocks.value)) if int(dut.track_valid.value) else None)
        reqs = int(dut.rd_req_valid.value) & int(dut.rd_req_ready.value)
        seen["reads"] = []
        for client in range(3):
            if reqs >> client & 1:
                seen["reads"].append((client,
                                      (int(dut.rd_req_addr.value) >> (40 * client)) & (2**40 - 1),
                                      (int(dut.rd_req_beats.value) >> (2 * client)) & 3,
                                      (int(dut.rd_req_tag.value) >> (8 * client)) & 0xFF))
        writes = int(dut.wr_req_valid.value) & int(dut.wr_req_ready.value)
        seen["writes"] = []
        for client in range(3):
            if writes >> client & 1:
                seen["writes"].append((
                    (int(dut.wr_req_addr.value) >> (40 * client)) & (2**40 - 1),
                    (int(dut.wr_req_data.value) >> (512 * client)) & (2**512 - 1),
                    (int(dut.wr_req_strb.value) >> (64 * client)) & (2**64 - 1)))
        return seen

    def apply(self, seen):
        # the head and item reads answer one cycle after they were asked
        read = self.plan_read
        if read is not None and read["step"] == "head_wait":
            head = plan_head_t.unpack(int(self.dut.plan_read_head.value))
            read.update(head=head, first=head["first"], count=head["items"], next=0,
                        step="items", answered=0)
        elif read is not None and read["step"] == "items" and read.get("asked"):
            read["items"].append(decode_item(int(self.dut.item_read_data.value)))
        if read is not None:
            if read["step"] == "head":
                read["step"] = "head_wait"
            elif read["step"] == "items":
                read["asked"] = seen["item"]
                if len(read["items"]) == read["count"] and not seen["item"]:
                    self.plan_log[read["plan"]] = read
                    self.plan_history.append(read)
                    self.reporting = read["plan"]
                    self.plan_read = None
        if seen["issued"]:
            self.reported.add(self.reporting)
            self.reporting = None

        if seen["op"]:
            self.holding = None
        result = seen["res"]
        if result is not None:
            op, done, direction = self.waiting.pop(result["tag"])
            self.free_tags.append(result["tag"])
            direction.busy = False
            record = op["op"] != L.SEG_DRAIN_END or self.drain_end_record
            if op["op"] != L.SEG_DELETE and record:
                # as dispatch keeps it: a marker owed by a direction without an array
                owed = not result["seg_valid"] and result["gap"]
                if op["op"] == L.SEG_DATA:
                    direction.gap = int(owed and result["action"] != ACTION_CUT)
                elif owed or result["seg_valid"]:
                    direction.gap = int(bool(owed))
                direction.seg_ptr = result["seg_ptr"]
                direction.seg_valid = result["seg_valid"]
                direction.next_seq = result["next_seq"]
            done["res"] = result
            done["cycle"] = self.cycle
            self.results.append((op, result))
            if result["event_valid"]:
                self.result_events.append(result["event_data"])
            # a fin without payload is held without a plan
            if result["action"] == ACTION_STORE and op["length"]:
                self.plans.append((self.cycle + self.store_delay, result["plan"]))
                self.plan_ranges[result["plan"]] = (op["flow_id"]["handle"], op["flow_id"]["gen"],
                                                     op["dir"], op["seq"],
                                                     op["seq"] + op["length"])
                self.reported.discard(result["plan"])
            if result["count_needed"]:
                self.counts.append((result["seg_ptr"], 1000 + len(self.results)))
        if seen["handle"] is not None:
            self.handles.append(seen["handle"])

        # lanes: each drain reports drain-done after a while, again after every extend
        for lane, drain in seen["pops"]:
            self.check_published(drain["flow_id"], drain["dir"], drain["start"], drain["stop"],
                                 "pop")
            drain["lane"] = lane
            drain["cycle"] = self.cycle
            self.drains.append(dict(drain))
            key = (L.flow_id_t.pack(drain["flow_id"]), drain["dir"])
            self.running[key] = drain
            self.report_done(key, drain)
        for extend in seen["extends"]:
            extend["cycle"] = self.cycle
            self.extends.append(extend)
            key = (extend["flow"], extend["dir"])
            self.check_published(L.flow_id_t.unpack(extend["flow"]), extend["dir"], 0,
                                 extend["stop"], "extension")
            if key in self.running:
                self.running[key].update(stop=extend["stop"],
                                         end_of_stream=extend["end_of_stream"],
                                         abort=extend["abort"])
                self.report_done(key, self.running[key])
        for finish in seen["finishes"]:
            self.finishes.append(finish)
            self.running.pop((finish["flow"], finish["dir"]), None)
        if seen["event"] is not None:
            self.events.append(seen["event"])
        if seen["track"] is not None:
            self.tracks.append(seen["track"])

        # dram
        for client, addr, beats, tag in seen["reads"]:
            self.reads[client].append((self.cycle + MEM_LATENCY, addr, beats, tag))
        for addr, data, strb in seen["writes"]:
            line = bytearray(self.memory.get(addr, bytes(64)))
            raw = data.to_bytes(64, "little")
            for index in range(64):
                if strb >> index & 1:
                    line[index] = raw[index]
            self.memory[addr] = bytes(line)

    def report_done(self, key, drain):
        flow, dir = key
        direction = self.directions.get((flow, dir))
        if direction is None:
            direction = self.dying_direction(flow, dir)
        self.op(direction, L.SEG_DRAIN_END, seq=drain["stop"], flow=flow,
                detail=done_detail(drain), delay=self.drain_delay,
                cut_count=self.drain_end_cut_count)

    def dying_direction(self, flow, dir):
        direction = Direction(flow, dir, 0, 0)
        self.directions[(flow, dir)] = direction
        return direction

    # checks
    def check_published(self, flow_id, dir, start, stop, what):
        # a drain or extension covers only bytes whose plans have been reported
        for plan, (handle, gen, plan_dir, first, last) in self.plan_ranges.items():
            if (handle, gen, plan_dir) != (flow_id["handle"], flow_id["gen"], dir):
                continue
            if first < stop and last > start and plan not in self.reported:
                self.failures.append(f"cycle {self.cycle}: {what} to {stop} covers bytes "
                                     f"{first}..{last} of plan {plan}, not yet issued")

    def plan_items(self, plan):
        read = self.plan_log.get(plan)
        return None if read is None else read["items"]

    def check(self, condition, message):
        if not condition:
            self.failures.append(f"cycle {self.cycle}: {message}")
