import logging
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from cro_model import layout as L
from cro_model.dram import ClientDram, Memory
from cro_model.fragments import OUTCOME_EVENTS, COMPLETE, FragmentTable, OVERSIZE
from cro_model.parse_model import parse_frame

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

from scapy.layers.inet import IP, TCP  # noqa: E402
from scapy.layers.inet6 import IPv6, IPv6ExtHdrFragment  # noqa: E402
from scapy.layers.l2 import Ether  # noqa: E402

BEAT = 64
CLOCK_PS = 2604
BASES = {
    "block_pool": 0x10_0000_0000,
    "link_table": 0x20_0000_0000,
    "frag": 0x30_0000_0000,
    "block_stack": 0x40_0000_0000,
    "node_stack": 0x50_0000_0000,
    "seg_stack": 0x58_0000_0000,
}
STATS = ["received", "datagrams", "overlap", "tiny", "oversize", "timeout", "table_full",
         "pool_empty", "second_last", "malformed", "checksum"]
OUTCOME_STATS = {"malformed": "malformed", "tiny": "tiny", "oversize": "oversize",
                 "overlap": "overlap", "second_last": "second_last",
                 "table_full": "table_full"}
CLOCK_TASK = None


def exact_key(frame):
    packet = Ether(frame)
    if packet.haslayer(IPv6ExtHdrFragment):
        return (1, packet[IPv6].src, packet[IPv6].dst, packet[IPv6ExtHdrFragment].id)
    return (0, packet[IP].src, packet[IP].dst, packet[IP].id)


class QuietDram(ClientDram):
    """ClientDram that writes a signal only when its value changes, to keep the bench fast."""

    def __init__(self, *args, **kwargs):
        self.driven = {}
        super().__init__(*args, **kwargs)

    def _set(self, name, value):
        if self.driven.get(name) != value:
            self.driven[name] = value
            self.sig[name].value = value

    def _drive_idle(self):
        for name in ("rd_req_ready", "rd_rsp_valid", "rd_rsp_last", "wr_req_ready",
                     "wr_rsp_valid"):
            self._set(name, 0)

    def _drive(self, cycle):
        rng = self.rng
        self.rd_ready = int(self.rd_rate >= 1.0 or rng.random() < self.rd_rate)
        self.wr_ready = int(self.wr_rate >= 1.0 or rng.random() < self.wr_rate)
        self._set("rd_req_ready", self.rd_ready)
        self._set("wr_req_ready", self.wr_ready)
        if self.active is None and self.reads:
            ready = [read for read in self.reads if read[0] <= cycle]
            if ready:
                self.active = ready[rng.randrange(len(ready))]
        if self.active is not None:
            _, tag, data, sent = self.active
            self._set("rd_rsp_valid", 1)
            self._set("rd_rsp_tag", tag)
            self.sig["rd_rsp_data"].value = data[sent]
            self._set("rd_rsp_last", int(sent == len(data) - 1))
            self.active[3] += 1
            if self.active[3] == len(data):
                self.reads.remove(self.active)
                self.active = None
        else:
            self._set("rd_rsp_valid", 0)
            self._set("rd_rsp_last", 0)
        due = [entry for entry in self.acks if entry[0] <= cycle] if self.acks else []
        if due:
            entry = due[0]
            self.acks.remove(entry)
            self._set("wr_rsp_valid", 1)
            self._set("wr_rsp_tag", entry[1])
        else:
            self._set("wr_rsp_valid", 0)


class Fragment:
    def __init__(self, frame, port, slot, cfg):
        result = parse_frame(frame, 0, cfg, port)
        assert result.kind == "frag", "test frame is not a tcp fragment"
        self.frame = frame
        self.port = port
        self.desc = dict(result.desc)
        self.desc["slot"] = slot
        self.stream = result.payload
        self.meta = dict(result.frag_meta, plan=slot)
        frag = result.desc["frag"]
        self.ident = frag["ident"]
        self.offset_units = frag["offset_units"]
        self.more = frag["more"]
        self.l3_len = self.meta["offset"] & 0xFF
        self.data_offset = (self.meta["offset"] >> 8) & 0xF
        self.payload = self.stream[self.l3_len:]
        self.key = exact_key(frame)
        self.detail = (self.offset_units & 0x1FFF) | (((-(-len(self.payload) // 8)) & 0x7FF) << 13) \
            | (self.more << 24)

        self.desc_word = L.desc_t.pack(self.desc)
        self.meta_word = L.pay_meta_t.pack(self.meta)

    def beats(self):
        data = self.stream
        return [(int.from_bytes(data[i:i + BEAT], "little"), (1 << len(data[i:i + BEAT])) - 1,
                 i + BEAT >= len(data)) for i in range(0, len(data), BEAT)]


class PortDriver:
    def __init__(self, dut, index, rng):
        self.dut = dut
        self.prefix = f"frag{index}_"
        self.rng = rng
        self.rate = 1.0
        self.pay_rate = 1.0
        self.driven = {}
        self.handles = {name: getattr(dut, self.prefix + name)
                        for name in ("valid", "ready", "desc", "pay_valid", "pay_ready",
                                     "pay_data", "pay_keep", "pay_last", "pay_meta")}
        self.reset()

    def signal(self, name):
        return self.handles[name]

    def set(self, name, value):
        if self.driven.get(name) != value:
            self.driven[name] = value
            self.handles[name].value = value

    def reset(self):
        self.descs = deque()
        self.pays = deque()
        self.desc_on = None
        self.beat_on = None

    def add(self, fragment):
        self.descs.append(fragment)
        self.pays.append((fragment, deque(fragment.beats())))

    def busy(self):
        return bool(self.descs or self.pays or self.desc_on or self.beat_on)

    def drive(self, in_reset):
        if in_reset:
            self.set("valid", 0)
            self.set("pay_valid", 0)
            return
        if self.desc_on is None and self.descs and (self.rate >= 1.0
                                                    or self.rng.random() < self.rate):
            self.desc_on = self.descs.popleft()
        self.set("valid", int(self.desc_on is not None))
        if self.desc_on is not None:
            self.set("desc", self.desc_on.desc_word)
        if self.beat_on is None and self.pays and (self.pay_rate >= 1.0
                                                   or self.rng.random() < self.pay_rate):
            fragment, beats = self.pays[0]
            data, keep, last = beats.popleft()
            if last:
                self.pays.popleft()
            self.beat_on = (fragment, data, keep, last)
        self.set("pay_valid", int(self.beat_on is not None))
        if self.beat_on is not None:
            fragment, data, keep, last = self.beat_on
            self.set("pay_data", data)
            self.set("pay_keep", keep)
            self.set("pay_last", int(last))
            self.set("pay_meta", fragment.meta_word)

    def sample(self):
        taken = None
        if self.desc_on is not None and int(self.handles["ready"].value):
            taken = self.desc_on
            self.desc_on = None
        if self.beat_on is not None and int(self.handles["pay_ready"].value):
            self.beat_on = None
        return taken


class FragBench:
    def __init__(self, dut, name, pool_blocks=16384, node_count=4096, latency=120,
                 mem_ready=0.8, req_ready=0.7, timeout=0):
        self.dut = dut
        self.name = name
        self.rng = random.Random(name)
        self.cfg = L.cfg_t.zero()
        self.cfg.update(enable=1, digest_key=self.rng.getrandbits(L.DIGEST_KEY_W),
                        default_policy=1)
        self.pool_blocks = pool_blocks
        self.node_count = node_count
        self.timeout = timeout
        self.memory = Memory()
        self.drams = [QuietDram(dut, prefix, self.memory, f"{name}:{prefix}", latency=latency,
                                 rd_rate=mem_ready, wr_rate=mem_ready)
                      for prefix in ("frag_", "block_", "stack_")]
        self.ports = [PortDriver(dut, index, self.rng) for index in range(2)]
        self.req_rate = req_ready
        self.table = FragmentTable()
        self.errors = []
        self.cycle = 0
        self.now = 0
        self.tick = 0
        self.in_reset = True
        self.reset_left = 0
        self.req_driven = None
        self.rst_driven = 0
        self.handles = {name: getattr(dut, name) for name in (
            "req_valid", "event_valid", "buf_event_valid", "stat_inc")}
        self.slot = [0, 0]
        self.completed = []
        self.expected_done = Counter()
        self.expected_events = Counter()
        self.events = []
        self.buf_events = []
        self.stats = Counter()
        self.expected_stats = Counter()
        self.held_blocks = 0
        self.held_nodes = 0
        self.pool_free = pool_blocks
        self.return_chains = False
        self.returns = []
        self.chain_driven = 0
        self.accepted = {}
        self.done_fragments = {}
        self.taken = 0
        self.sent = 0
        dut.rst_n.value = 0
        dut.chain_valid.value = 0
        dut.chain_leaf.value = 0
        self.write_cfg()

    def write_cfg(self):
        dut = self.dut
        dut.cfg_enable.value = 1
        dut.cfg_pool_blocks.value = self.pool_blocks
        dut.cfg_node_count.value = self.node_count
        for name, value in BASES.items():
            getattr(dut, f"cfg_base_{name}").value = value
        dut.cfg_digest_key.value = self.cfg["digest_key"]
        dut.cfg_frag_timeout.value = self.timeout
        dut.now.value = self.now

    def error(self, text):
        if len(self.errors) < 40:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def check(self):
        problems = list(self.errors)
        for dram in self.drams:
            problems += dram.errors
        assert not problems, "\n".join(problems[:30])

    # stimulus

    def send(self, frame, port=0):
        fragment = Fragment(frame, port, self.slot[port], self.cfg)
        self.slot[port] = (self.slot[port] + 1) % 256
        self.ports[port].add(fragment)
        self.sent += 1
        return fragment

    def send_all(self, frames, port=None):
        for frame in frames:
            self.send(frame, self.rng.randrange(2) if port is None else port)

    # one fragment taken by cro_frag, judged by the table model in the order taken
    def judge(self, fragment):
        self.taken += 1
        self.expected_stats["received"] += 1
        before = self.table.open.get(fragment.key)
        had = set(FragmentTable.blocks(before)) if before is not None else set()
        snapshot = None
        if before is not None:
            snapshot = (set(before.units), dict(before.pieces), before.total, before.max_end,
                        before.header)
        outcome, entry = self.table.add(fragment.key, fragment.offset_units, fragment.more,
                                        fragment.payload, fragment.data_offset, self.now)
        if outcome in ("accepted", "complete"):
            need = len(set(FragmentTable.blocks(entry)) - had)
            if need > self.pool_free:
                # the pool refuses: the fragment is dropped and a new datagram is not opened
                if before is None:
                    self.table.open.pop(fragment.key, None)
                else:
                    (before.units, before.pieces, before.total, before.max_end,
                     before.header) = snapshot
                    self.table.open[fragment.key] = before
                self.expected_stats["pool_empty"] += 1
                return "pool_empty"
            self.pool_free -= need
        if outcome == "oversize" and entry is not None:
            self.pool_free += len(FragmentTable.blocks(entry))
        if outcome in OUTCOME_STATS:
            self.expected_stats[OUTCOME_STATS[outcome]] += 1
        if outcome in OUTCOME_EVENTS:
            self.expected_events[(OUTCOME_EVENTS[outcome], fragment.ident, fragment.detail)] += 1
        if outcome in ("accepted", "complete"):
            self.accepted.setdefault(fragment.key, []).append(fragment)
        if outcome == "oversize":
            self.accepted.pop(fragment.key, None)
        if outcome == COMPLETE:
            self.done_fragments[fragment.key] = self.accepted.pop(fragment.key)
            self.expected_done[fragment.key] += 1
            self.expected_stats["datagrams"] += 1
        return outcome

    # per-cycle loop

    async def step(self, count=1):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        self.in_reset = self.reset_left > 0
        if self.rst_driven != int(not self.in_reset):
            self.rst_driven = int(not self.in_reset)
            dut.rst_n.value = self.rst_driven
        if self.in_reset:
            self.reset_left -= 1
            for port in self.ports:
                port.reset()
        for dram in self.drams:
            dram.edge(self.cycle, self.in_reset)
        for port in self.ports:
            port.drive(self.in_reset)
        ready = int(not self.in_reset and (self.req_rate >= 1.0
                                           or self.rng.random() < self.req_rate))
        if ready != self.req_driven:
            self.req_driven = ready
            dut.req_ready.value = ready
        # chains handed back as the lookup does for a datagram it does not store
        chain = int(not self.in_reset and bool(self.returns))
        if chain:
            dut.chain_leaf.value = self.returns[0][0]
        if chain != self.chain_driven:
            self.chain_driven = chain
            dut.chain_valid.value = chain
        if self.tick and self.cycle % self.tick == 0:
            self.now = (self.now + 1) % (1 << 24)
            dut.now.value = self.now

    def sample(self):
        dut = self.dut
        if self.in_reset:
            return
        for dram in self.drams:
            dram.sample()
        for port in self.ports:
            fragment = port.sample()
            if fragment is not None:
                self.judge(fragment)
        handles = self.handles
        if self.chain_driven and int(dut.chain_ready.value):
            _, blocks, leaves = self.returns.pop(0)
            self.held_blocks -= blocks
            self.held_nodes -= leaves
            self.pool_free += blocks
        if self.req_driven and int(handles["req_valid"].value):
            self.take_request()
        if int(handles["event_valid"].value):
            event = L.event_t.unpack(int(dut.event_data.value))
            self.events.append(event)
        if int(handles["buf_event_valid"].value):
            self.buf_events.append(L.event_t.unpack(int(dut.buf_event_data.value)))
        inc = int(handles["stat_inc"].value)
        if inc:
            for index, name in enumerate(STATS):
                if inc >> index & 1:
                    self.stats[name] += 1

    # a reassembled datagram: its chain is read back from dram through the leaf nodes
    def take_request(self):
        dut = self.dut
        req = L.ctl_req_t.unpack(int(dut.req.value))
        desc = L.desc_t.unpack(int(dut.req_desc.value))
        detail = req["detail"]
        leaf = detail & ((1 << 21) - 1)
        chain = detail >> 21 & 1
        blocks = detail >> 22 & 0x3F
        first_leaf = leaf
        data = bytearray()
        leaves = 0
        if chain:
            while True:
                leaves += 1
                node = self.memory.read_bytes(BASES["link_table"] + 256 * leaf, 256)
                header = int.from_bytes(node[0:8], "little")
                count = header & 0x1F
                span = 0
                for index in range(count):
                    word = int.from_bytes(node[8 + 8 * index:16 + 8 * index], "little")
                    block = word & ((1 << 23) - 1)
                    first = word >> 23 & 0xFF
                    size = word >> 31 & 0x1FF
                    offset = word >> 40 & 0x1FFF
                    if offset != span:
                        self.error(f"leaf entry {index} span offset {offset}, expected {span}")
                    span += size
                    data += self.memory.read_bytes(BASES["block_pool"] + 256 * block + first, size)
                if not header >> 26 & 1:
                    break
                leaf = header >> 5 & ((1 << 21) - 1)
        self.held_blocks += blocks
        self.held_nodes += leaves
        if self.return_chains and chain:
            self.returns.append((first_leaf, blocks, leaves))
        self.completed.append((req, desc, bytes(data), blocks))
        self.stats_seen_req = True
        if req["source"] != L.SOURCE_FRAG:
            self.error(f"request source {req['source']}")

    # settle and compare

    def busy(self):
        return any(port.busy() for port in self.ports) or bool(self.returns) or \
            not all(dram.idle() for dram in self.drams)

    # cycle watchdog: the unit must take a fragment or offer a datagram every `limit` cycles
    async def drain(self, limit=20000, quiet=400):
        mark = (self.taken, len(self.completed))
        idle = 0
        while self.busy():
            await self.step()
            progress = (self.taken, len(self.completed))
            idle = 0 if progress != mark else idle + 1
            mark = progress
            if idle > limit:
                self.check()
                raise AssertionError(f"cycle {self.cycle}: no fragment taken for {limit} cycles")
        await self.step(quiet)

    def reference(self, fragments):
        from scapy.layers.inet import defragment
        from scapy.layers.inet6 import defragment6
        out = {}
        groups = {}
        for fragment in fragments:
            groups.setdefault(fragment.key, []).append(fragment)
        for key, group in groups.items():
            # scapy's defragment expects its fragments in offset order
            group = sorted(group, key=lambda fragment: fragment.offset_units)
            packets = [Ether(fragment.frame) for fragment in group]
            if key[0]:
                whole = IPv6(bytes(defragment6([packet[IPv6] for packet in packets])))
            else:
                joined = defragment([packet[IP] for packet in packets])
                while not isinstance(joined, IP):
                    joined = joined[0]
                whole = IP(bytes(joined))
            out[key] = whole
        return out

    def forget(self):
        self.table.open.clear()
        self.accepted.clear()
        self.done_fragments.clear()
        self.completed.clear()
        self.expected_done.clear()
        self.expected_events.clear()
        self.events.clear()
        self.buf_events.clear()
        self.stats.clear()
        self.expected_stats.clear()
        self.held_blocks = 0
        self.held_nodes = 0
        self.returns.clear()
        self.pool_free = self.pool_blocks

    def check_datagrams(self, fragments=None):
        expected = self.reference([piece for group in self.done_fragments.values()
                                   for piece in group])
        seen = Counter()
        for req, desc, data, blocks in self.completed:
            match = None
            for key, whole in expected.items():
                if key[3] == desc["frag"]["ident"]:
                    match = key
                    break
            if match is None:
                self.error(f"reassembled datagram with unknown identification "
                           f"{desc['frag']['ident']:#x}")
                continue
            seen[match] += 1
            whole = expected[match]
            segment = whole[TCP]
            payload = bytes(segment.payload)
            if data != payload:
                self.error(f"datagram {match}: {len(data)} bytes read back through its chain, "
                           f"defragment gives {len(payload)} or other contents")
            frame = Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02") / whole
            rebuilt = parse_frame(bytes(frame), 0, self.cfg, desc["port"])
            for field in ("key", "dir", "seq", "ack", "flags", "window", "wscale_present",
                          "wscale", "ts_present", "ts_value", "payload_len", "policy"):
                if rebuilt.desc is not None and desc[field] != rebuilt.desc[field]:
                    self.error(f"datagram {match}: {field} {desc[field]} expected "
                               f"{rebuilt.desc[field]}")
            if req["seq"] != segment.seq or req["key"] != desc["key"]:
                self.error(f"datagram {match}: request seq or key differs from its descriptor")
        for key, count in self.expected_done.items():
            if seen[key] != count:
                self.error(f"datagram {key} completed {seen[key]} times, expected {count}")
        for key in seen:
            if key not in self.expected_done:
                self.error(f"datagram {key} completed, expected to stay open or be dropped")

    def check_events(self):
        seen = Counter((event["kind"], event["seq"], event["detail"]) for event in self.events)
        if seen != self.expected_events:
            extra = seen - self.expected_events
            missing = self.expected_events - seen
            self.error(f"events differ: extra {dict(extra)}, missing {dict(missing)}")

    def check_stats(self):
        for name in STATS:
            if self.stats[name] != self.expected_stats[name]:
                self.error(f"counter {name} {self.stats[name]}, expected "
                           f"{self.expected_stats[name]}")

    def check_levels(self):
        dut = self.dut
        open_now = len(self.table.open)
        held = sum(len(FragmentTable.blocks(entry)) for entry in self.table.open.values())
        if int(dut.frag_used.value) != open_now:
            self.error(f"frag_used {int(dut.frag_used.value)}, model holds {open_now}")
        free_blocks = int(dut.free_blocks.value)
        if free_blocks != self.pool_blocks - held - self.held_blocks:
            self.error(f"free blocks {free_blocks}, expected {self.pool_blocks} less {held} in "
                       f"open datagrams and {self.held_blocks} in reassembled ones")
        free_nodes = int(dut.free_nodes.value)
        if free_nodes != self.node_count - self.held_nodes:
            self.error(f"free nodes {free_nodes}, expected {self.node_count - self.held_nodes}")

    # clock and reset

    async def start(self, reset_cycles=5):
        global CLOCK_TASK
        if CLOCK_TASK is None or CLOCK_TASK.done():
            # the first edge comes half a period in, once rst_n low has been applied, because an
            # edge at time 0 would find the random initial rst_n and state
            CLOCK_TASK = Clock(self.dut.clk, CLOCK_PS, unit="ps").start(start_high=False)
        await self.reset(reset_cycles)

    # rst_n is applied at the next edge, and the last reset cycle is followed by the first
    # cycle in which the ports present traffic
    async def reset(self, cycles):
        self.reset_left = cycles
        await self.step(cycles)
