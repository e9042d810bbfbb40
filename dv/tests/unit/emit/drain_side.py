import random

from cro_model import layout as L
from cro_model.dram import BLOCK_BYTES, LINE_BYTES

NODE_BYTES = 256
LEAF_ENTRIES = 31
BASE_BLOCK_POOL = 0x10_0000_0000
BASE_LINK_TABLE = 0x20_0000_0000

leaf_header_t = L.Struct("leaf_header_t", [
    ("spare", 37),
    ("next_valid", 1),
    ("next", 21),
    ("count", 5),
])

leaf_entry_t = L.Struct("leaf_entry_t", [
    ("spare", 11),
    ("span_offset", 13),
    ("bytes", 9),
    ("first", 8),
    ("block", 23),
])

drain_t = L.Struct("drain_t", [
    ("flow_id", L.flow_id_t),
    ("dir", 1),
    ("seg_ptr", 18),
    ("leaf", 21),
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

FREE_BLOCK = 0
FREE_NODE = 1


def block_address(block):
    return BASE_BLOCK_POOL + block * BLOCK_BYTES


def node_address(node):
    return BASE_LINK_TABLE + node * NODE_BYTES


class Pool:
    """Block and node numbers handed out consecutively or scattered."""

    def __init__(self, rng, scattered=False):
        self.rng = rng
        self.scattered = scattered
        self.next_block = 100
        self.next_node = 10
        self.used_blocks = set()
        self.used_nodes = set()

    def block(self):
        if self.scattered:
            while True:
                block = self.rng.randrange(1, 1 << 22)
                if block not in self.used_blocks:
                    break
        else:
            block = self.next_block
            self.next_block += 1
        self.used_blocks.add(block)
        return block

    def node(self):
        if self.scattered:
            while True:
                node = self.rng.randrange(1, 1 << 20)
                if node not in self.used_nodes:
                    break
        else:
            node = self.next_node
            self.next_node += 1
        self.used_nodes.add(node)
        return node


class Chain:
    """A segment's leaf chain and blocks, written into the test memory."""

    def __init__(self, memory, pool, seq, first_byte=0, fill=BLOCK_BYTES):
        self.memory = memory
        self.pool = pool
        self.fill = fill
        self.start_seq = seq
        self.end_seq = seq
        self.first_byte = first_byte
        self.leaves = []       # [node, [entries]] with entry = [block, first, bytes]
        self.blocks = []
        self.data = bytearray()

    def _write_leaf(self, index):
        node, entries = self.leaves[index]
        last = index + 1 == len(self.leaves)
        header = leaf_header_t.pack({"count": len(entries), "next_valid": int(not last),
                                     "next": 0 if last else self.leaves[index + 1][0]})
        words = [header]
        span = 0
        for block, first, count in entries:
            words.append(leaf_entry_t.pack({"block": block, "first": first, "bytes": count,
                                            "span_offset": span & 0x1FFF}))
            span += count
        raw = b"".join(word.to_bytes(8, "little") for word in words)
        self.memory.write_bytes(node_address(node), raw)

    def append(self, payload):
        position = 0
        touched = set()
        while position < len(payload):
            if self.leaves and self.leaves[-1][1]:
                block, first, count = self.leaves[-1][1][-1]
                room = min(self.fill, BLOCK_BYTES - first) - count
            else:
                room = 0
            if room > 0:
                take = min(room, len(payload) - position)
                self.memory.write_bytes(block_address(block) + first + count,
                                        payload[position:position + take])
                self.leaves[-1][1][-1][2] += take
                touched.add(len(self.leaves) - 1)
                position += take
                continue
            if not self.leaves or len(self.leaves[-1][1]) == LEAF_ENTRIES:
                self.leaves.append([self.pool.node(), []])
                if len(self.leaves) > 1:
                    touched.add(len(self.leaves) - 2)
            block = self.pool.block()
            self.blocks.append(block)
            first = self.first_byte if not self.data and position == 0 else 0
            self.leaves[-1][1].append([block, first, 0])
            touched.add(len(self.leaves) - 1)
        for index in sorted(touched):
            self._write_leaf(index)
        self.data += payload
        self.end_seq = (self.end_seq + len(payload)) & 0xFFFFFFFF

    @property
    def nodes(self):
        return [node for node, _ in self.leaves]

    def position(self, skip_bytes):
        """Leaf, word and skip of the byte skip_bytes into the chain."""
        done = 0
        for node, entries in self.leaves:
            for word, (_, _, count) in enumerate(entries, start=1):
                if skip_bytes < done + count:
                    return node, word, skip_bytes - done
                done += count
        node, entries = self.leaves[-1]
        return node, len(entries), entries[-1][2]


class DrainPort:
    """Drives one lane's drain hand-off and answers its DRAM reads."""

    def __init__(self, dut, lane, memory, seed, latency=120, rd_rate=1.0, free_rate=1.0,
                 done_rate=1.0, jitter=0, shuffle=False):
        self.dut = dut
        self.lane = lane
        self.memory = memory
        self.rng = random.Random(seed)
        self.latency = latency
        self.rd_rate = rd_rate
        self.free_rate = free_rate
        self.done_rate = done_rate
        self.jitter = jitter
        self.shuffle = shuffle
        self.errors = []

        def signal(name):
            return getattr(dut, name)

        self.sig = {name.format(l=lane): signal(name.format(l=lane)) for name in (
            "drain{l}_pop_valid drain{l}_pop_ready drain{l}_pop drain{l}_extend_valid "
            "drain{l}_extend_flow_id drain{l}_extend_dir drain{l}_extend_stop "
            "drain{l}_extend_end_of_stream drain{l}_extend_abort drain{l}_finish_valid "
            "drain{l}_finish_flow_id drain{l}_finish_dir done{l}_valid done{l}_ready done{l}_req "
            "drain{l}_rd_req_valid drain{l}_rd_req_ready drain{l}_rd_req_addr "
            "drain{l}_rd_req_beats drain{l}_rd_req_tag drain{l}_rd_rsp_valid "
            "drain{l}_rd_rsp_data drain{l}_rd_rsp_tag drain{l}_rd_rsp_last free{l}_valid "
            "free{l}_ready free{l}_kind free{l}_ptr").split()}
        self.sig = {name.replace(f"drain{lane}_", "").replace(f"done{lane}_", "done_")
                    .replace(f"free{lane}_", "free_"): value for name, value in self.sig.items()}
        self.pops = []
        self.controls = []
        self.done_log = []
        self.free_log = []
        self.read_log = []
        self.return_log = {}
        self.pop_log = []
        self.on_done = None
        self.reads_issued = 0
        self.max_in_flight = 0
        self.reset_state()
        self._drive_idle()

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"drain lane {self.lane}: {text}")

    def reset_state(self):
        self.reads = []
        self.active = None
        self.pop_offer = None
        self.sampled = None
        self.rd_ready = 0
        self.free_ready = 0
        self.done_ready = 0

    def _drive_idle(self):
        for name in ("pop_valid", "extend_valid", "finish_valid", "rd_req_ready", "rd_rsp_valid",
                     "rd_rsp_last", "free_ready", "done_ready"):
            self.sig[name].value = 0
        self.sig["pop"].value = 0

    def forget(self):
        self.pops.clear()
        self.controls.clear()

    def offer(self, drain, cycle=0):
        self.pops.append((cycle, drain))

    def extend(self, cycle, flow_id, direction, stop, end_of_stream=0, abort=0):
        self.controls.append((cycle, "extend", flow_id, direction, stop, end_of_stream, abort))

    def finish(self, cycle, flow_id, direction):
        self.controls.append((cycle, "finish", flow_id, direction))

    def idle(self):
        return not self.reads and self.active is None and not self.pops and not self.controls \
            and self.pop_offer is None

    def edge(self, cycle, in_reset):
        seen = self.sampled
        self.sampled = None
        if in_reset:
            self.reset_state()
            self._drive_idle()
            return
        if seen:
            if "rd" in seen:
                addr, beats, tag = seen["rd"]
                if addr % LINE_BYTES or (addr % BLOCK_BYTES) + LINE_BYTES * (beats + 1) > BLOCK_BYTES:
                    self.error(f"read {addr:#x} of {beats + 1} beats leaves its block")
                data = [self.memory.line(addr + LINE_BYTES * beat) for beat in range(beats + 1)]
                due = cycle + self.latency + (self.rng.randint(0, self.jitter) if self.jitter else 0)
                self.reads.append([due, tag, data, 0, addr])
                self.read_log.append((cycle, addr, beats, tag))
                self.reads_issued += 1
                self.max_in_flight = max(self.max_in_flight, len(self.reads))
            if "pop" in seen:
                self.pop_log.append((cycle, self.pop_offer))
                self.pop_offer = None
            if "free" in seen:
                self.free_log.append((cycle,) + seen["free"])
            if "done" in seen:
                self.done_log.append((cycle,) + seen["done"])
                if self.on_done:
                    self.on_done(self, cycle, *seen["done"])
        self._drive(cycle)

    def _drive(self, cycle):
        sig = self.sig
        rng = self.rng
        self.rd_ready = int(rng.random() < self.rd_rate)
        self.free_ready = int(rng.random() < self.free_rate)
        self.done_ready = int(rng.random() < self.done_rate)
        sig["rd_req_ready"].value = self.rd_ready
        sig["free_ready"].value = self.free_ready
        sig["done_ready"].value = self.done_ready

        if self.pop_offer is None and self.pops and self.pops[0][0] <= cycle:
            self.pop_offer = self.pops.pop(0)[1]
        sig["pop_valid"].value = int(self.pop_offer is not None)
        sig["pop"].value = drain_t.pack(self.pop_offer) if self.pop_offer else 0

        extend = finish = None
        for entry in list(self.controls):
            if entry[0] <= cycle:
                if entry[1] == "extend" and extend is None:
                    extend = entry
                    self.controls.remove(entry)
                elif entry[1] == "finish" and finish is None:
                    finish = entry
                    self.controls.remove(entry)
        sig["extend_valid"].value = int(extend is not None)
        if extend:
            _, _, flow_id, direction, stop, end_of_stream, abort = extend
            sig["extend_flow_id"].value = flow_id
            sig["extend_dir"].value = direction
            sig["extend_stop"].value = stop & 0xFFFFFFFF
            sig["extend_end_of_stream"].value = end_of_stream
            sig["extend_abort"].value = abort
        sig["finish_valid"].value = int(finish is not None)
        if finish:
            sig["finish_flow_id"].value = finish[2]
            sig["finish_dir"].value = finish[3]

        if self.active is None:
            ready = [read for read in self.reads if read[0] <= cycle]
            if ready:
                # oldest due read first unless the test asks for any order
                self.active = ready[rng.randrange(len(ready))] if self.shuffle else \
                    min(ready, key=lambda read: read[0])
        if self.active is not None:
            _, tag, data, sent, addr = self.active
            sig["rd_rsp_valid"].value = 1
            sig["rd_rsp_tag"].value = tag
            sig["rd_rsp_data"].value = data[sent]
            sig["rd_rsp_last"].value = int(sent == len(data) - 1)
            self.active[3] += 1
            if self.active[3] == len(data):
                self.reads.remove(self.active)
                self.return_log.setdefault(addr & ~(BLOCK_BYTES - 1), []).append(cycle)
                self.active = None
        else:
            sig["rd_rsp_valid"].value = 0
            sig["rd_rsp_last"].value = 0

    def sample(self):
        sig = self.sig
        seen = {}
        if self.rd_ready and int(sig["rd_req_valid"].value):
            seen["rd"] = (int(sig["rd_req_addr"].value), int(sig["rd_req_beats"].value),
                          int(sig["rd_req_tag"].value))
        if self.pop_offer is not None and int(sig["pop_ready"].value):
            seen["pop"] = True
        if self.free_ready and int(sig["free_valid"].value):
            seen["free"] = (int(sig["free_kind"].value), int(sig["free_ptr"].value))
        if self.done_ready and int(sig["done_valid"].value):
            req = L.ctl_req_t.unpack(int(sig["done_req"].value))
            flow = req["flow_id"]
            flow_id = (flow["gen"] << L.HANDLE_W) | flow["handle"] \
                if isinstance(flow, dict) else flow
            seen["done"] = (req["source"], flow_id, req["dir"], req["seq"])
        self.sampled = seen
