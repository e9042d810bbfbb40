import os

from cocotb.triggers import ReadOnly, RisingEdge

# the probe reads internal signals every cycle, so it runs only when asked for
ENABLED = os.environ.get("CRO_PROBE", "0") == "1"

PARSE = "g_port[{p}].u_parse"
FRONT = "u_seg.u_ctrl.u_front"
MISS = "u_seg.u_ctrl.u_miss"
CTRL = "u_seg.u_ctrl"
DISPATCH = "u_flow.u_dispatch"
FETCHES = 8
LINES = 32


def ones(value):
    return bin(value).count("1")


def fetch_slots(value):
    # state of every fetch slot, four bits each, idle is zero
    return sum(1 for s in range(FETCHES) if (value >> (4 * s)) & 0xF)


# name, path, reduction, level that counts as full or stalled
SIGNALS = []
for port in (0, 1):
    base = PARSE.format(p=port)
    SIGNALS += [
        (f"p{port} rx_ready low", f"{base}.u_rx.rx_ready", None, 0),
        (f"p{port} ring beats used", f"{base}.u_rx.ring_used", None, 500),
        (f"p{port} slots used", f"{base}.u_rx.slots_used", None, 127),
        (f"p{port} front-end records", f"{base}.u_rx.fe_count", None, 24),
        (f"p{port} descriptors queued", f"{base}.u_slots.pipe_q_count", None, 4),
        (f"p{port} verdict waiting", f"{base}.u_readout.verdict_valid", None, 1),
        (f"p{port} store stalled", ("and_not", f"{base}.u_readout.store_valid",
                                    f"{base}.u_readout.store_ready"), None, 1),
        (f"p{port} cut stalled", ("and_not", f"{base}.u_readout.cut_valid",
                                  f"{base}.u_readout.cut_ready"), None, 1),
    ]
SIGNALS += [
    ("lookup admit low", "u_flow.admit", None, 0),
    ("lookup waits for dispatch space", ("and_not", "u_fcache.u_admit.lookup_valid",
                                         "u_fcache.u_admit.take_lookup"), None, 1),
    ("dispatch space", "u_fcache.u_admit.dispatch_space", None, 0),
    ("dispatch queue", f"{DISPATCH}.queue_count", None, 16),
    ("dispatch drain-done queue", f"{DISPATCH}.drains_count", None, 16),
    ("dispatch wait slots used", f"{DISPATCH}.wait_used", ones, 7),
    ("dispatch head blocked on wait slot", ("head_blocked", DISPATCH), None, 1),
    ("seg op offered not taken", ("and_not", f"{FRONT}.op_valid", f"{FRONT}.op_ready"),
     None, 1),
    ("seg op rooms: room low", ("not", f"{CTRL}.room"), None, 1),
    ("seg ready lists room low", ("not", f"{CTRL}.ready_room"), None, 1),
    ("seg park room low", ("not", f"{CTRL}.miss_room"), None, 1),
    ("seg free room low", ("not", f"{CTRL}.free_room"), None, 1),
    ("seg plan builder room low", ("not", f"{CTRL}.back_room"), None, 1),
    ("seg second pass waiting", ("not", f"{FRONT}.again_free"), None, 1),
    ("seg stage 1 parks", f"{FRONT}.s1_park", None, 1),
    ("seg stage 1 conflict", ("and", f"{FRONT}.s1_valid", f"{FRONT}.s1_conflict"), None, 1),
    ("seg pipe takes a request", f"{FRONT}.take", None, 1),
    ("seg pipe takes a fill", ("and", f"{FRONT}.take", f"{FRONT}.fill_valid"), None, 1),
    ("seg pipe takes an eviction", f"{FRONT}.evict_ready", None, 1),
    ("seg pipe takes a retry", f"{FRONT}.retry_ready", None, 1),
    ("seg pipe takes a commit", f"{FRONT}.commit_ready", None, 1),
    ("seg pipe takes an operation", ("and", f"{FRONT}.op_valid", f"{FRONT}.op_ready"),
     None, 1),
    ("seg parked requests", f"{MISS}.park_count", None, 8),
    ("seg fetch slots busy", f"{MISS}.state", fetch_slots, FETCHES),
    ("seg park head's line busy", ("and", f"{MISS}.head_valid", f"{MISS}.head_ahead"), None, 1),
    ("seg slots queued behind their line", f"{MISS}.queued", ones, FETCHES),
    ("seg park head waits for a slot", ("and_not", f"{MISS}.head_valid", f"{MISS}.free_any"),
     None, 1),
    ("seg eviction lock", f"{MISS}.evict_lock", None, 1),
    ("seg lines valid", f"{FRONT}.line_valid", ones, LINES),
    ("seg reservation waits", ("and_not", f"{CTRL}.u_back.reserve_valid",
                               f"{CTRL}.u_back.reserve_ready"), None, 1),
    ("mem reads in flight port0", "u_mem.reads_in_flight", lambda v: v & 0xFF, 128),
    ("mem reads in flight port1", "u_mem.reads_in_flight", lambda v: (v >> 8) & 0xFF, 128),
    ("mem seg array read stalled", ("bit_and_not", "u_mem.rd_req_valid", "u_mem.rd_req_ready",
                                    5), None, 1),
    ("mem seg array write stalled", ("bit_and_not", "u_mem.wr_req_valid", "u_mem.wr_req_ready",
                                     5), None, 1),
    ("mem reads stalled, any client", ("any_and_not", "u_mem.rd_req_valid",
                                       "u_mem.rd_req_ready"), None, 1),
    ("mem writes stalled, any client", ("any_and_not", "u_mem.wr_req_valid",
                                        "u_mem.wr_req_ready"), None, 1),
]


def resolve(dut, path):
    handle = dut
    for part in path.split("."):
        if "[" in part:
            name, index = part[:-1].split("[")
            handle = handle[name][int(index)]
        else:
            handle = handle[part]
    return handle


class Probe:
    def __init__(self, dut, history=4096):
        self.dut = dut
        self.readers = []
        for name, path, reduce, level in SIGNALS:
            self.readers.append((name, self._reader(path, reduce), level))
        self.history = history
        self.rows = []
        self.running = False

    def _reader(self, path, reduce):
        dut = self.dut
        if isinstance(path, str):
            handle = resolve(dut, path)
            if reduce is None:
                return lambda: int(handle.value)
            return lambda: reduce(int(handle.value))
        kind = path[0]
        if kind == "head_blocked":
            head = resolve(dut, f"{path[1]}.head_valid")
            need = resolve(dut, f"{path[1]}.need_seg")
            enter = resolve(dut, f"{path[1]}.enter")
            drain = resolve(dut, f"{path[1]}.enter_drain")
            return lambda: int(int(head.value) and int(need.value) and not
                               (int(enter.value) and not int(drain.value)))
        first = resolve(dut, path[1])
        if kind == "not":
            return lambda: int(not int(first.value))
        second = resolve(dut, path[2])
        if kind == "and":
            return lambda: int(bool(int(first.value)) and bool(int(second.value)))
        if kind == "and_not":
            return lambda: int(int(first.value) and not int(second.value))
        if kind == "bit_and_not":
            bit = path[3]
            return lambda: (int(first.value) >> bit) & ~(int(second.value) >> bit) & 1
        if kind == "any_and_not":
            return lambda: int(int(first.value) & ~int(second.value) != 0)
        raise ValueError(kind)

    def _trace_handles(self):
        dut = self.dut
        names = {
            "take": f"{FRONT}.take", "pick": f"{FRONT}.pick", "pick_valid": f"{FRONT}.pick_valid",
            "park": f"{FRONT}.s1_park", "s1_req": f"{FRONT}.s1_req",
            "build_valid": f"{FRONT}.build_valid", "build": f"{FRONT}.build",
            "state": f"{MISS}.state", "request": f"{MISS}.request",
            "used": f"{DISPATCH}.wait_used", "sent": f"{DISPATCH}.wait_sent",
            "done": f"{DISPATCH}.wait_done",
        }
        return {key: resolve(dut, path) for key, path in names.items()}

    @staticmethod
    def _request(value, width):
        # kind, array and the operation's code and tag from the top of seg_req_t
        kind = (value >> (width - 4)) & 0xF
        array = (value >> (width - 22)) & 0x3FFFF
        op = (value >> (width - 25)) & 0x7
        tag = (value >> (width - 29)) & 0xF
        return kind, array, op, tag

    async def run(self, bench):
        self.running = True
        handles = self._trace_handles()
        self.trace = []
        last = {"state": None, "used": None, "sent": None, "done": None}
        while self.running:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not bench.measuring:
                continue
            cycle = len(self.rows)
            self.rows.append(tuple(read() for _, read, _ in self.readers))
            if int(handles["take"].value) and int(handles["pick_valid"].value):
                value = handles["pick"].value
                self.trace.append((cycle, "take") + self._request(int(value), len(value)))
            if int(handles["park"].value):
                value = handles["s1_req"].value
                self.trace.append((cycle, "park") + self._request(int(value), len(value)))
            if int(handles["build_valid"].value):
                value = handles["build"].value
                width = len(value)
                self.trace.append((cycle, "build", 0, 0, (int(value) >> (width - 3)) & 7,
                                   (int(value) >> (width - 7)) & 0xF))
            state = int(handles["state"].value)
            if state != last["state"]:
                requests = handles["request"].value
                width = len(requests) // FETCHES
                word = int(requests)
                for slot in range(FETCHES):
                    new = (state >> (4 * slot)) & 0xF
                    old = None if last["state"] is None else (last["state"] >> (4 * slot)) & 0xF
                    if new != old:
                        part = (word >> (width * slot)) & ((1 << width) - 1)
                        self.trace.append((cycle, f"slot{slot}:{new}") +
                                          self._request(part, width))
                last["state"] = state
            for key in ("used", "sent", "done"):
                value = int(handles[key].value)
                if value != last[key]:
                    self.trace.append((cycle, key, value, 0, 0, 0))
                    last[key] = value

    def write_trace(self, path):
        with open(path, "w") as out:
            for event in self.trace:
                out.write("\t".join(str(field) for field in event) + "\n")

    def stop(self):
        self.running = False

    def report(self):
        names = [name for name, _, _ in self.readers]
        levels = [level for _, _, level in self.readers]
        cycles = len(self.rows)
        lines = [f"probe over {cycles} cycles: mean, max, cycles at the level"]
        if not cycles:
            return lines + ["no cycles sampled"]
        for index, name in enumerate(names):
            column = [row[index] for row in self.rows]
            at = sum(1 for value in column if value == levels[index])
            lines.append(f"  {name:44s} {sum(column) / cycles:9.3f} {max(column):6d} "
                         f"{at:7d} (level {levels[index]})")

        # every run of backpressure: how long each signal had been at its level when it began
        stalls = [names.index(f"p{port} rx_ready low") for port in (0, 1)]
        onsets = []
        for cycle, row in enumerate(self.rows):
            begins = [row[s] == 0 and (cycle == 0 or self.rows[cycle - 1][s] != 0)
                      for s in stalls]
            if any(begins):
                onsets.append(cycle)
        lines.append(f"ingress stalls begin {len(onsets)} times; for the first 40, cycles each "
                     "signal had been at its level (0 not at the level)")
        for cycle in onsets[:40]:
            held = []
            for index, name in enumerate(names):
                age = 0
                back = cycle
                while back >= 0 and self.rows[back][index] == levels[index] and \
                        age < self.history:
                    age += 1
                    back -= 1
                if age and "rx_ready" not in name:
                    held.append(f"{name}={age}")
            lines.append(f"  cycle {cycle}: " + ", ".join(held))
        return lines

    def write_series(self, path, step=64):
        # means over windows of step cycles, one line per window
        names = [name for name, _, _ in self.readers]
        with open(path, "w") as out:
            out.write("cycle\t" + "\t".join(name.replace(" ", "_") for name in names) + "\n")
            for start in range(0, len(self.rows), step):
                window = self.rows[start:start + step]
                means = [sum(row[i] for row in window) / len(window) for i in range(len(names))]
                out.write(f"{start}\t" + "\t".join(f"{m:.2f}" for m in means) + "\n")


DRAIN = "u_emit.g_lane[{lane}].u_drain"
# read client of lane 0's drain in cro_mem (lane 1's is the next), and the clients in each port's
# part of cro_mem's flattened vectors
DRAIN_CLIENT = 3
MEM_CLIENTS = 13
# the top three bits of an 8-bit read tag mark a leaf read
LEAF_TAG_SHIFT = 5


class DrainProbe:
    """Per-cycle record of one lane's drain read path and its cro_mem client."""

    FIELDS = ("block_issue", "leaf_issue", "req_valid", "req_ready", "ring_space", "turn_active",
              "left_ok", "cur_ready", "next_ready", "held_ok", "stall_back", "hand_back",
              "move_leaf", "continue_next", "quantum_done", "piece_ready", "leaf_done",
              "rsp_valid", "rsp_tag", "rsp_last", "take_data", "head_valid", "head_data",
              "ring_rd_full", "out_count", "beat_pop", "head_valid_mem", "head_port",
              "head_taken", "blocked0", "blocked1", "issue0", "issue1", "any0", "any1",
              "leaf_queue", "leaf_states", "pick_valid")

    def __init__(self, dut, lane=0):
        self.dut = dut
        self.client = DRAIN_CLIENT + lane
        drain = DRAIN.format(lane=lane)
        fetch = f"{drain}.u_fetch"
        ring = f"{drain}.u_ring"
        leaf = f"{fetch}.u_leaf"
        names = {
            "block_issue": f"{fetch}.block_issue", "leaf_issue": f"{fetch}.leaf_issue",
            "req_valid": f"{fetch}.req_valid", "req_ready": f"{fetch}.req_ready",
            "ring_space": f"{fetch}.ring_space", "turn_active": f"{fetch}.turn_active",
            "left_ok": f"{fetch}.left_ok", "cur_ready": f"{fetch}.cur_ready",
            "next_ready": f"{fetch}.next_ready", "held_ok": f"{fetch}.held_ok",
            "stall_back": f"{fetch}.stall_back", "hand_back": f"{fetch}.hand_back",
            "move_leaf": f"{fetch}.move_leaf", "continue_next": f"{fetch}.continue_next",
            "quantum_done": f"{fetch}.quantum_done", "piece_ready": f"{fetch}.piece_ready",
            "leaf_done": f"{fetch}.leaf_done", "rsp_valid": f"{fetch}.rsp_valid",
            "rsp_tag": f"{fetch}.rsp_tag", "rsp_last": f"{fetch}.rsp_last",
            "take_data": f"{ring}.take_data", "head_valid": f"{ring}.head_valid",
            "ring_rd": f"{ring}.ring_rd", "ring_full": f"{ring}.ring_full",
            "head": f"{ring}.head", "out_count": f"{ring}.out_count",
            "beat_pop": f"{ring}.beat_pop", "mem_head_valid": "u_mem.rd_head_valid",
            "mem_head_port": "u_mem.rd_head_port", "mem_head_taken": "u_mem.rd_head_taken",
            "blocked": "u_mem.rd_blocked", "issue": "u_mem.rd_issue",
            "leaf_queue": f"{leaf}.queue_count", "leaf_states": f"{leaf}.buf_state",
            "pick_valid": f"{drain}.pick_valid",
        }
        self.handles = {key: resolve(dut, path) for key, path in names.items()}
        self.rows = []
        self.running = False

    async def run(self):
        self.running = True
        handles = self.handles
        width = MEM_CLIENTS
        bit = self.client
        while self.running:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            value = {key: int(handle.value) for key, handle in handles.items()}
            ring_rd = value["ring_rd"]
            head = handles["head"].value
            head_kind = (int(head) >> (len(head) - 2)) & 3
            blocked = value["blocked"]
            issue = value["issue"]
            self.rows.append((
                value["block_issue"], value["leaf_issue"], value["req_valid"],
                value["req_ready"], value["ring_space"], value["turn_active"], value["left_ok"],
                value["cur_ready"], value["next_ready"], value["held_ok"], value["stall_back"],
                value["hand_back"], value["move_leaf"], value["continue_next"],
                value["quantum_done"], value["piece_ready"], value["leaf_done"],
                value["rsp_valid"], value["rsp_tag"], value["rsp_last"], value["take_data"],
                value["head_valid"], int(head_kind == 0), (value["ring_full"] >> ring_rd) & 1,
                value["out_count"], value["beat_pop"], (value["mem_head_valid"] >> bit) & 1,
                (value["mem_head_port"] >> bit) & 1, (value["mem_head_taken"] >> bit) & 1,
                (blocked >> bit) & 1, (blocked >> (width + bit)) & 1, (issue >> bit) & 1,
                (issue >> (width + bit)) & 1, int(issue & ((1 << width) - 1) != 0),
                int((issue >> width) != 0), value["leaf_queue"], value["leaf_states"],
                value["pick_valid"]))

    def stop(self):
        self.running = False

    def report(self):
        column = {name: index for index, name in enumerate(self.FIELDS)}
        pops = [cycle for cycle, row in enumerate(self.rows) if row[column["beat_pop"]]]
        if not pops:
            return ["drain probe: no drain beat seen"]
        first, last = pops[0], pops[-1]
        late = other = waiting = 0
        for row in self.rows[first:last + 1]:
            if row[column["beat_pop"]] or row[column["out_count"]]:
                continue
            if row[column["head_valid"]] and row[column["head_data"]] and \
                    not row[column["ring_rd_full"]]:
                late += 1
            else:
                other += 1
        headers = []
        beat = 0
        for cycle, row in enumerate(self.rows):
            if row[column["head_valid_mem"]] and not row[column["head_taken"]]:
                waiting += 1
            if row[column["rsp_valid"]]:
                if beat == 0 and (row[column["rsp_tag"]] >> LEAF_TAG_SHIFT) == 7:
                    headers.append(cycle)
                beat = 0 if row[column["rsp_last"]] else beat + 1
        gaps = [b - a for a, b in zip(headers, headers[1:])]
        return [
            f"drain probe: {len(pops)} drain beats in {last - first + 1} cycles, "
            f"first at probe cycle {first}",
            f"  cycles without a beat: {late} with the ring head waiting for its read, "
            f"{other} other",
            f"  leaf headers at {headers}, apart by {min(gaps, default=0)} to "
            f"{max(gaps, default=0)} cycles",
            f"  cycles a drain read waited at cro_mem: {waiting}",
        ]

    def write(self, path, start, end):
        with open(path, "w") as out:
            out.write("cycle\t" + "\t".join(self.FIELDS) + "\n")
            for cycle, row in enumerate(self.rows[start:end], start):
                out.write(f"{cycle}\t" + "\t".join(str(field) for field in row) + "\n")
