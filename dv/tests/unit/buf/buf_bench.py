import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from cro_model.buf_model import KINDS, RESERVE_OK, STAT_INDEX, Event, PoolModel, Request
from cro_model.dram import Memory

CLOCK_PS = 2604
ROW_BYTES = 64
MAX_LATENCY = 120
CLIENTS = ("seg", "frag")
FREE_PORTS = ("free0", "free1", "free2", "free3")
KIND_CODE = {"block": 0, "node": 1, "array": 2}
POP_NAME = {"block": "block", "node": "node", "array": "array"}

BLOCK_STACK_BASE = 0x10_0000_0000
NODE_STACK_BASE = 0x20_0000_0000
SEG_STACK_BASE = 0x30_0000_0000
ARRAY_TAG = 0
NODE_TAG = 1


class StackDram:
    """One cro_mem client seen from the pool: single-beat reads and writes.

    Read data is taken when the response is sent, as cro_mem may return a
    row written after the read was accepted.
    """

    def __init__(self, dut, prefix, rng, regions, numbers):
        self.dut = dut
        self.prefix = prefix
        self.rng = rng
        self.regions = regions
        # pointer width and count of the numbers each region's entries hold
        self.numbers = numbers
        self.entries_checked = 0
        self.memory = Memory(fill=lambda line: 0)
        self.written = set()
        self.pending = []
        self.reads = {name: 0 for name in regions}
        self.writes = {name: 0 for name in regions}
        self.read_ready_rate = 0.8
        self.write_ready_rate = 0.8
        self.latency = (1, MAX_LATENCY)

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def reset(self):
        self.pending.clear()

    def traffic(self):
        return sum(self.reads.values()) + sum(self.writes.values())

    def drive(self, cycle):
        self.signal("rd_req_ready").value = int(self.rng.random() < self.read_ready_rate)
        self.signal("wr_req_ready").value = int(self.rng.random() < self.write_ready_rate)
        self.signal("wr_rsp_valid").value = 0
        self.signal("wr_rsp_tag").value = 0
        due = [entry for entry in self.pending if entry[0] <= cycle]
        if due and self.rng.random() < 0.9:
            entry = self.rng.choice(due)
            self.pending.remove(entry)
            _, address, tag = entry
            self.signal("rd_rsp_valid").value = 1
            self.signal("rd_rsp_data").value = self.memory.line(address)
            self.signal("rd_rsp_tag").value = tag
            self.signal("rd_rsp_last").value = 1
        else:
            self.signal("rd_rsp_valid").value = 0
            self.signal("rd_rsp_data").value = self.rng.getrandbits(512)
            self.signal("rd_rsp_tag").value = self.rng.getrandbits(8)
            self.signal("rd_rsp_last").value = 0

    def region_of(self, address, tag, kind):
        assert address % ROW_BYTES == 0, f"{self.prefix} {kind} at {address:#x} not beat aligned"
        for name, (low, high, region_tag) in self.regions.items():
            if low <= address < high:
                assert tag == region_tag, f"{name} stack {kind} with tag {tag}"
                return name
        raise AssertionError(f"{self.prefix} {kind} at {address:#x} outside every stack region")

    def sample(self, cycle):
        if int(self.signal("rd_req_valid").value) and int(self.signal("rd_req_ready").value):
            address = int(self.signal("rd_req_addr").value)
            tag = int(self.signal("rd_req_tag").value)
            name = self.region_of(address, tag, "read")
            assert int(self.signal("rd_req_beats").value) == 0, "stack read longer than a beat"
            assert address in self.written, f"{name} stack read of a row never written"
            self.pending.append((cycle + self.rng.randint(*self.latency), address, tag))
            self.reads[name] += 1
        if int(self.signal("wr_req_valid").value) and int(self.signal("wr_req_ready").value):
            address = int(self.signal("wr_req_addr").value)
            name = self.region_of(address, int(self.signal("wr_req_tag").value), "write")
            assert int(self.signal("wr_req_ack").value) == 0
            data = int(self.signal("wr_req_data").value)
            assert int(self.signal("wr_req_strb").value) == (1 << ROW_BYTES) - 1, \
                f"{name} stack spill with a partial row"
            self.check_entries(name, address, data)
            self.memory.write(address, data, int(self.signal("wr_req_strb").value))
            self.written.add(address)
            self.writes[name] += 1

    def check_entries(self, name, address, data):
        """Every spilled entry is one number in the low bits of 4 little-endian bytes, the rest
        zero (doc/buf.rst)."""
        width, count = self.numbers[name]
        for index in range(ROW_BYTES // 4):
            entry = (data >> (32 * index)) & 0xFFFFFFFF
            assert entry >> width == 0, \
                f"{name} stack entry {entry:#010x} at {address + 4 * index:#x} has bits above " \
                f"the {width}-bit number"
            assert entry < count, f"{name} stack entry {entry} at {address + 4 * index:#x} " \
                f"outside the {count} numbers"
            self.entries_checked += 1


class ClientAgent:
    """cro_seg or cro_frag: reservations, then the pops they were granted."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.name = CLIENTS[index]
        self.requests = deque()
        self.current = None
        self.waiting = 0
        self.popping = {kind: 0 for kind in KINDS}
        self.pop_now = {kind: False for kind in KINDS}
        self.pop_rate = 1.0
        self.request_rate = 1.0
        self.overlap = True
        self.got = {kind: [] for kind in KINDS}
        self.answers = []
        self.pops = 0

    def signal(self, name):
        return getattr(self.bench.dut, f"{self.name}_{name}")

    def reset(self):
        self.requests.clear()
        self.current = None
        self.waiting = 0
        self.popping = {kind: 0 for kind in KINDS}
        self.got = {kind: [] for kind in KINDS}

    def busy(self):
        return bool(self.requests) or self.current is not None or self.waiting or \
            any(self.popping.values())

    def drive(self):
        rng = self.bench.rng
        if self.current is None and self.requests and \
                (self.overlap or not (self.waiting or any(self.popping.values()))) and \
                rng.random() < self.request_rate:
            self.current = self.requests.popleft()
        request = self.current
        self.signal("reserve_valid").value = int(request is not None)
        if request is None:
            request = Request(blocks=rng.randint(0, 39), nodes=rng.randint(0, 3),
                              array=rng.randint(0, 1), quota=rng.randint(0, 1),
                              dir_blocks=rng.getrandbits(10), flow_id=rng.getrandbits(32),
                              dir=rng.randint(0, 1), seq=rng.getrandbits(32),
                              length=rng.getrandbits(14))
        self.signal("reserve_blocks").value = request.blocks
        self.signal("reserve_nodes").value = request.nodes
        self.signal("reserve_array").value = request.array
        self.signal("reserve_quota").value = int(request.quota)
        self.signal("reserve_dir_blocks").value = request.dir_blocks
        self.signal("reserve_flow_id").value = request.flow_id
        self.signal("reserve_dir").value = request.dir
        self.signal("reserve_seq").value = request.seq
        self.signal("reserve_length").value = request.length
        for kind in KINDS:
            self.pop_now[kind] = self.popping[kind] > 0 and rng.random() < self.pop_rate
            self.signal(f"{POP_NAME[kind]}_pop").value = int(self.pop_now[kind])

    def sample(self, cycle):
        model = self.bench.model
        if self.current is not None and int(self.signal("reserve_ready").value):
            model.capture(self.index, self.current)
            self.waiting += 1
            self.current = None
        if int(self.signal("grant_valid").value):
            assert self.waiting, f"{self.name} grant without a request"
            outcome = int(self.signal("grant").value)
            request = model.pending[self.index][0]
            model.answer(self.index, outcome, cycle)
            self.answers.append((request, outcome, cycle))
            self.waiting -= 1
            if outcome == RESERVE_OK:
                for kind in KINDS:
                    self.popping[kind] += request.need(kind)
        for kind in KINDS:
            if self.pop_now[kind]:
                number = int(self.signal(f"{POP_NAME[kind]}_ptr").value)
                model.pop(self.index, kind, number)
                self.popping[kind] -= 1
                self.got[kind].append(number)
                self.bench.owned[kind].add(number)
                self.pops += 1
                if kind == "block":
                    self.bench.block_pops.append((cycle, number))


class FreeAgent:
    def __init__(self, bench, name):
        self.bench = bench
        self.name = name
        self.queue = deque()
        self.current = None
        self.rate = 1.0
        self.accepted = 0

    def signal(self, name):
        return getattr(self.bench.dut, f"{self.name}_{name}")

    def reset(self):
        self.queue.clear()
        self.current = None

    def drive(self):
        rng = self.bench.rng
        if self.current is None and self.queue and rng.random() < self.rate:
            self.current = self.queue.popleft()
        self.signal("valid").value = int(self.current is not None)
        kind, number = self.current if self.current else (rng.choice(KINDS), rng.getrandbits(23))
        self.signal("kind").value = KIND_CODE[kind]
        self.signal("ptr").value = number

    def sample(self, cycle):
        if self.current is not None and int(self.signal("ready").value):
            kind, number = self.current
            self.bench.model.free(kind, number, cycle)
            self.bench.freeing[kind].discard(number)
            self.bench.free_cycles.append(cycle)
            self.current = None
            self.accepted += 1


class BufBench:
    def __init__(self, dut, name, blocks=1024, nodes=256, array_log2=6, quota=961, low=256,
                 high=512):
        self.dut = dut
        self.rng = random.Random(f"{name}:{dut._name}")
        self.cycle = 0
        self.stage_blocks = int(dut.STAGE_BLOCKS.value)
        self.stage_nodes = int(dut.STAGE_NODES.value)
        self.blocks = blocks
        self.nodes = nodes
        self.array_log2 = array_log2
        self.quota = quota
        self.low = low
        self.high = high
        self.model = None
        self.clients = [ClientAgent(self, index) for index in range(len(CLIENTS))]
        self.frees = [FreeAgent(self, name) for name in FREE_PORTS]
        self.block_dram = StackDram(dut, "block", self.rng, {
            "block": (BLOCK_STACK_BASE, BLOCK_STACK_BASE + 4 * blocks + ROW_BYTES, 0)},
            {"block": (int(dut.BLOCK_W.value), blocks)})
        self.stack_dram = StackDram(dut, "stack", self.rng, {
            "node": (NODE_STACK_BASE, NODE_STACK_BASE + 4 * nodes + ROW_BYTES, NODE_TAG),
            "array": (SEG_STACK_BASE, SEG_STACK_BASE + 4 * (1 << array_log2) + ROW_BYTES,
                      ARRAY_TAG)},
            {"node": (int(dut.NODE_W.value), nodes),
             "array": (int(dut.ARRAY_W.value), 1 << array_log2)})
        self.events = []
        self.stats = [0] * 4
        self.in_reset = False
        self.reset_cycle = 0
        self.enable = 1
        self.reset_state()

    def reset_state(self):
        self.model = PoolModel(self.blocks, self.nodes, 1 << self.array_log2, self.quota,
                               self.low, self.high)
        self.owned = {kind: set() for kind in KINDS}
        self.freeing = {kind: set() for kind in KINDS}
        self.block_pops = []
        self.free_cycles = []
        self.events = []
        self.stats = [0] * 4
        for agent in self.clients + self.frees:
            agent.reset()
        self.block_dram.reset()
        self.stack_dram.reset()

    def configure(self):
        dut = self.dut
        dut.cfg_enable.value = self.enable
        dut.cfg_pool_blocks.value = self.blocks
        dut.cfg_node_count.value = self.nodes
        dut.cfg_seg_array_log2.value = self.array_log2
        dut.cfg_base_block_stack.value = BLOCK_STACK_BASE
        dut.cfg_base_node_stack.value = NODE_STACK_BASE
        dut.cfg_base_seg_stack.value = SEG_STACK_BASE
        dut.cfg_dir_quota.value = self.quota
        dut.cfg_low_watermark.value = self.low
        dut.cfg_high_watermark.value = self.high

    async def start(self):
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        self.configure()
        await self.reset(3)

    async def reset(self, length):
        self.dut.rst_n.value = 0
        self.in_reset = True
        for cycle in range(length):
            self.reset_cycle = cycle
            await self.step()
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.reset_state()

    def check_reset_outputs(self):
        dut = self.dut
        for name in CLIENTS:
            assert int(getattr(dut, f"{name}_reserve_ready").value) == 0, "reserve_ready in reset"
        for name in FREE_PORTS:
            assert int(getattr(dut, f"{name}_ready").value) == 0, "free ready in reset"
        if self.reset_cycle >= 1:
            for name in CLIENTS:
                assert int(getattr(dut, f"{name}_grant_valid").value) == 0, "grant in reset"
            for prefix in ("block", "stack"):
                assert int(getattr(dut, f"{prefix}_rd_req_valid").value) == 0
                assert int(getattr(dut, f"{prefix}_wr_req_valid").value) == 0
            assert int(dut.event_valid.value) == 0

    async def step(self):
        for agent in self.clients + self.frees:
            agent.drive()
        self.block_dram.drive(self.cycle)
        self.stack_dram.drive(self.cycle)
        await ReadOnly()
        if self.in_reset:
            self.check_reset_outputs()
        else:
            for agent in self.clients + self.frees:
                agent.sample(self.cycle)
            self.sample_outputs()
            self.block_dram.sample(self.cycle)
            self.stack_dram.sample(self.cycle)
        await RisingEdge(self.dut.clk)
        self.cycle += 1

    def sample_outputs(self):
        dut = self.dut
        if int(dut.event_valid.value):
            value = int(dut.event_data.value)
            self.events.append(Event(kind=value >> 91, flow_id=(value >> 59) & 0xFFFF_FFFF,
                                     dir=(value >> 58) & 1, seq=(value >> 26) & 0xFFFF_FFFF,
                                     detail=value & ((1 << 26) - 1)))
        incs = int(dut.stat_inc.value)
        for bit in range(4):
            if incs >> bit & 1:
                self.stats[bit] += 1

    # traffic helpers

    def request(self, client, blocks=0, nodes=0, array=0, quota=False, dir_blocks=0):
        request = Request(blocks=blocks, nodes=nodes, array=array, quota=quota,
                          dir_blocks=dir_blocks, flow_id=self.rng.getrandbits(32),
                          dir=self.rng.randint(0, 1), seq=self.rng.getrandbits(32),
                          length=self.rng.randint(1, 9000))
        self.clients[client].requests.append(request)
        return request

    def queue_free(self, kind, number, port=None):
        assert number in self.owned[kind] and number not in self.freeing[kind]
        self.owned[kind].discard(number)
        self.freeing[kind].add(number)
        agent = self.frees[self.rng.randrange(len(self.frees)) if port is None else port]
        agent.queue.append((kind, number))

    def busy(self):
        return any(agent.busy() for agent in self.clients) or \
            any(agent.queue or agent.current for agent in self.frees)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not self.busy():
                break
            await self.step()
        assert not self.busy(), "traffic did not finish"
        await self.run(self.model.settle + 8)
        self.model.forget_old_frees(self.cycle)

    async def answered(self, client, count, limit=4000):
        """Wait for the next count answers of a client and return their outcomes."""
        agent = self.clients[client]
        start = len(agent.answers)
        for _ in range(limit):
            if len(agent.answers) >= start + count:
                break
            await self.step()
        assert len(agent.answers) >= start + count, "no grant came back"
        return [outcome for _, outcome, _ in agent.answers[start:start + count]]

    def check_levels(self):
        """Gauges and pressure once no traffic is in flight."""
        dut = self.dut
        model = self.model
        assert int(dut.free_blocks.value) == model.free_count("block"), \
            f"free_blocks {int(dut.free_blocks.value)}, model {model.free_count('block')}"
        assert int(dut.free_nodes.value) == model.free_count("node")
        assert int(dut.free_seg_arrays.value) == model.free_count("array")
        levels = {kind: model.free_count(kind) for kind in KINDS}
        pressure = int(dut.pressure.value)
        expected = model.pressure()
        if expected is not None:
            assert pressure == int(expected), f"pressure {pressure} at free counts {levels}"
        for name in CLIENTS:
            assert int(getattr(dut, f"{name}_pressure").value) == pressure

    def check_events(self):
        expected = self.model.events
        if self.model.exact_events:
            assert self.events == expected, f"events {self.events}, model {expected}"
        else:
            # with both clients deciding, the arming order is only partly known
            assert len(self.events) <= sum(self.model.refusals[reason] for reason in (1, 3, 4))
            if expected:
                assert self.events, "no empty event raised"
        for reason, count in self.model.refusals.items():
            assert self.stats[STAT_INDEX[reason]] == count, \
                f"refusal count {reason}: {self.stats[STAT_INDEX[reason]]}, model {count}"

    def held_numbers(self, kind):
        return sorted(self.owned[kind])

    async def free_everything(self):
        for kind in KINDS:
            numbers = self.held_numbers(kind)
            self.rng.shuffle(numbers)
            for number in numbers:
                self.queue_free(kind, number)
        await self.drain()

    async def take_whole_pool(self):
        """Reserve and pop every number; each must come out exactly once."""
        model = self.model
        wanted = {kind: model.free_count(kind) for kind in KINDS}
        client = self.clients[0]
        before = {kind: len(client.got[kind]) for kind in KINDS}
        left = dict(wanted)
        while any(left.values()):
            blocks = min(left["block"], self.stage_blocks, 39)
            nodes = min(left["node"], self.stage_nodes, 3)
            array = min(left["array"], 1)
            self.request(0, blocks=blocks, nodes=nodes, array=array)
            assert await self.answered(0, 1) == [RESERVE_OK]
            left["block"] -= blocks
            left["node"] -= nodes
            left["array"] -= array
        await self.drain()
        for kind in KINDS:
            taken = client.got[kind][before[kind]:]
            assert len(taken) == wanted[kind]
            assert model.free_count(kind) == 0
            assert sorted(self.owned[kind]) == list(range(model.size[kind])), \
                f"{kind} numbers lost or duplicated"
