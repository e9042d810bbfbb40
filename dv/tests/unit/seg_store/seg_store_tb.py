import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from store_ref import (BLOCK, EVENT_RETRANS_DIFFER, KIND_COMPARE, KIND_COPY, KIND_OVERWRITE,
                       KIND_WORD, KIND_WRITE, LINE, Image, Item, Plan, Reference, leaf_entry,
                       leaf_header, pack, root_entry)

CLOCK_PS = 2604
PORTS = 2
POOL_BASE = 0x01_0000_0000
LINK_BASE = 0x04_0000_0000
ADDR_BITS = 40
DATA_BITS = 512
META_BITS = 90
PLAN_RING = 512
ITEM_RING = 1024
TAG_NODE = 0x80
GRAM_JOB_BITS = 60


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, name, rd_ready=0.8, wr_ready=0.8, latency=(8, 60),
                 issued_ready=0.7, event_ready=0.7, store_rate=0.9):
        self.dut = dut
        self.name = name
        self.rng = random.Random(name)
        self.rates = dict(rd=rd_ready, wr=wr_ready, issued=issued_ready, event=event_ready,
                          store=store_rate)
        self.latency = latency
        self.image = Image()
        self.cycle = 0
        self.errors = []
        self.writes = []
        self.events = []
        self.reports = []
        self.report_cycle = {}
        self.rst_n = 0
        self.clear_traffic()

    def clear_traffic(self):
        self.plans = {}
        self.order = []
        self.items = [0] * ITEM_RING
        self.next_item = 0
        self.next_seq = 0
        self.issued = 0
        self.oldest = 0
        self.head_answer = None
        self.item_answer = None
        self.reads = [[] for _ in range(PORTS)]
        self.burst = [None] * PORTS
        self.queues = [deque() for _ in range(PORTS)]
        self.beat = [None] * PORTS
        self.accepted_beats = [0] * PORTS
        self.grams = [deque() for _ in range(PORTS)]
        self.frees = []

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    # plan table

    def add_datagram(self, port, chain, payload, items, start=0, **kwargs):
        """A datagram's plan: its kept bytes come from the chain in DRAM, not from the stream."""
        plan = self.add_plan(port, payload, items, start=start, stream=False, **kwargs)
        after_valid = plan.after is not None
        job = pack([(plan.index, 8), (port, 1), (chain.leaves[0], 21), (len(chain.blocks), 6),
                    (len(payload), 14), (int(after_valid), 1), ((plan.after or 0) & 0x1FF, 9)])
        self.grams[port].append((job, self.cycle + start))
        return plan

    def add_plan(self, port, payload, items, start=0, stream=True, **kwargs):
        seq = self.next_seq
        self.next_seq = (self.next_seq + 1) % PLAN_RING
        plan = Plan(seq, port, payload, items, **kwargs)
        assert plan.index not in self.plans, "plan ring entry still in use"
        plan.first = self.next_item
        for k, item in enumerate(items):
            self.items[(self.next_item + k) % ITEM_RING] = item.encode()
        self.next_item = (self.next_item + len(items)) % ITEM_RING
        self.issued &= ~(1 << plan.index)
        self.plans[plan.index] = plan
        self.order.append(plan)
        beats = []
        for offset in range(0, len(payload), LINE):
            chunk = payload[offset:offset + LINE]
            beats.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1))
        plan.stream = stream
        if stream:
            self.queues[port].append([plan, beats, self.cycle + start])
        return plan

    def plan_done(self, seq):
        distance = (self.oldest - seq) % PLAN_RING
        return (distance != 0 and distance < PLAN_RING // 2) or bool(
            (self.issued >> (seq & 0xFF)) & 1)

    # one clock

    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.rst_n.value = self.rst_n
        dut.base_block_pool.value = POOL_BASE
        dut.base_link_table.value = LINK_BASE

        if self.head_answer is not None and self.head_answer in self.plans:
            dut.plan_read_head.value = self.plans[self.head_answer].encode_head()
        else:
            dut.plan_read_head.value = rng.getrandbits(125)
        if self.item_answer is not None:
            dut.item_read_data.value = self.items[self.item_answer]
        else:
            dut.item_read_data.value = rng.getrandbits(127)
        dut.plan_issued.value = self.issued
        dut.plan_oldest.value = self.oldest
        gram_valid = 0
        gram_job = 0
        for port, grams in enumerate(self.grams):
            if grams:
                gram_valid |= int(grams[0][1] <= self.cycle) << port
                gram_job |= grams[0][0] << (GRAM_JOB_BITS * port)
        dut.gram_valid.value = gram_valid
        dut.gram_job.value = gram_job
        dut.free_ready.value = int(rng.random() < self.rates["issued"])
        dut.issued_ready.value = int(rng.random() < self.rates["issued"])
        dut.event_ready.value = int(rng.random() < self.rates["event"])

        rd_ready = 0
        wr_ready = 0
        rsp_valid = 0
        rsp_data = 0
        rsp_tag = 0
        rsp_last = 0
        store_valid = 0
        store_data = 0
        store_keep = 0
        store_last = 0
        store_meta = 0
        for port in range(PORTS):
            rd_ready |= int(rng.random() < self.rates["rd"]) << port
            wr_ready |= int(rng.random() < self.rates["wr"]) << port

            # read returns: one burst at a time per port, bursts in any order
            if self.burst[port] is None and self.reads[port]:
                due = [r for r in self.reads[port] if r[0] <= self.cycle]
                if due:
                    pick = rng.choice(due)
                    self.reads[port].remove(pick)
                    self.burst[port] = [pick[1], pick[2], 0]
            if self.burst[port] is not None:
                tag, beats, index = self.burst[port]
                rsp_valid |= 1 << port
                rsp_data |= beats[index] << (DATA_BITS * port)
                rsp_tag |= tag << (8 * port)
                rsp_last |= int(index == len(beats) - 1) << port

            # payload of stored packets in plan order
            if self.beat[port] is None and self.queues[port]:
                plan, beats, start = self.queues[port][0]
                if start <= self.cycle and rng.random() < self.rates["store"]:
                    self.beat[port] = 0
            if self.beat[port] is not None:
                plan, beats, _ = self.queues[port][0]
                data, keep = beats[self.beat[port]]
                store_valid |= 1 << port
                store_data |= data << (DATA_BITS * port)
                store_keep |= keep << (64 * port)
                store_last |= int(self.beat[port] == len(beats) - 1) << port
                store_meta |= (plan.index << 3) << (META_BITS * port)

        dut.rd_req_ready.value = rd_ready
        dut.wr_req_ready.value = wr_ready
        dut.rd_rsp_valid.value = rsp_valid
        dut.rd_rsp_data.value = rsp_data
        dut.rd_rsp_tag.value = rsp_tag
        dut.rd_rsp_last.value = rsp_last
        dut.store_valid.value = store_valid
        dut.store_data.value = store_data
        dut.store_keep.value = store_keep
        dut.store_last.value = store_last
        dut.store_meta.value = store_meta

    def sample(self):
        dut = self.dut
        if not self.rst_n:
            self.head_answer = None
            self.item_answer = None
            return

        self.head_answer = int(dut.plan_read_plan.value) if int(dut.plan_read_valid.value) \
            else None
        self.item_answer = int(dut.item_read_index.value) if int(dut.item_read_valid.value) \
            else None

        if int(dut.issued_valid.value) and int(dut.issued_ready.value):
            index = int(dut.issued_plan.value)
            plan = self.plans.get(index)
            if plan is None or (self.issued >> index) & 1:
                self.error(f"report of plan {index} that is not live")
            else:
                self.reports.append(plan)
                self.report_cycle[plan.seq] = self.cycle
                self.issued |= 1 << index
                if plan.after is not None and not self.plan_done(plan.after):
                    self.error(f"plan {plan.seq} reported before its after plan {plan.after}")
                for addr, value in getattr(plan, "written", ()):
                    if self.image.word(addr) != value:
                        self.error(f"plan {plan.seq} reported before its word at {addr:#x} "
                                   f"was written")
            while self.order and self.order[0].index in self.plans and \
                    (self.issued >> self.order[0].index) & 1:
                done = self.order.pop(0)
                del self.plans[done.index]
                self.oldest = (done.seq + 1) % PLAN_RING

        for port in range(PORTS):
            if (int(dut.gram_valid.value) >> port) & 1 and (int(dut.gram_ready.value) >> port) & 1:
                self.grams[port].popleft()
        if int(dut.free_valid.value) and int(dut.free_ready.value):
            self.frees.append((int(dut.free_kind.value), int(dut.free_ptr.value)))

        if int(dut.event_valid.value) and int(dut.event_ready.value):
            value = int(dut.event_data.value)
            self.events.append((value >> 91, field(value >> 59, 0, 32), (value >> 58) & 1,
                                (value >> 26) & 0xFFFFFFFF, value & 0x3FFFFFF))

        wr_valid = int(dut.wr_req_valid.value)
        wr_ready = int(dut.wr_req_ready.value)
        rd_valid = int(dut.rd_req_valid.value)
        rd_ready = int(dut.rd_req_ready.value)
        store_valid = int(dut.store_valid.value)
        store_ready = int(dut.store_ready.value)
        for port in range(PORTS):
            if (wr_valid >> port) & 1 and (wr_ready >> port) & 1:
                addr = field(int(dut.wr_req_addr.value), port, ADDR_BITS)
                data = field(int(dut.wr_req_data.value), port, DATA_BITS)
                strb = field(int(dut.wr_req_strb.value), port, 64)
                if addr % LINE:
                    self.error(f"write to unaligned address {addr:#x}")
                self.image.write_strobed(addr, data, strb)
                self.writes.append((self.cycle, port, addr, strb))
        for port in range(PORTS):
            if (rd_valid >> port) & 1 and (rd_ready >> port) & 1:
                addr = field(int(dut.rd_req_addr.value), port, ADDR_BITS)
                beats = field(int(dut.rd_req_beats.value), port, 2) + 1
                tag = field(int(dut.rd_req_tag.value), port, 8)
                data = [self.image.beat(addr + LINE * k) for k in range(beats)]
                wait = self.rng.randint(*self.latency)
                self.reads[port].append((self.cycle + wait, tag, data))
            if self.burst[port] is not None:
                self.burst[port][2] += 1
                if self.burst[port][2] == len(self.burst[port][1]):
                    self.burst[port] = None
            if self.beat[port] is not None and (store_valid >> port) & 1 and \
                    (store_ready >> port) & 1:
                self.accepted_beats[port] += 1
                self.beat[port] += 1
                if self.beat[port] == len(self.queues[port][0][1]):
                    self.queues[port].popleft()
                    self.beat[port] = None

    async def clock(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start())
        self.drive()
        cocotb.start_soon(self.clock())
        await self.reset(8)

    async def reset(self, cycles):
        self.rst_n = 0
        self.clear_traffic()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.rst_n = 1
        await RisingEdge(self.dut.clk)

    async def settle(self, limit=200000):
        start = self.cycle
        while self.order or any(self.queues) or any(self.grams):
            if self.cycle - start > limit:
                self.error(f"watchdog: {len(self.order)} plans not reported")
                return
            await RisingEdge(self.dut.clk)
        for _ in range(20):
            await RisingEdge(self.dut.clk)


def check_result(bench, plans, preload, expect_events=None):
    ref = Reference(preload, POOL_BASE, LINK_BASE)
    expected_events = []
    for plan in sorted(plans, key=lambda p: p.order):
        event = ref.apply(plan)
        if event is not None:
            expected_events.append((EVENT_RETRANS_DIFFER, plan.flow_id, plan.direction,
                                    event[0], event[1]))
    keys = set(ref.image.lines) | set(bench.image.lines)
    wrong = [k for k in sorted(keys) if ref.image.line(k * LINE) != bench.image.line(k * LINE)]
    for k in wrong[:5]:
        bench.error(f"dram line {k * LINE:#x}: got {bench.image.line(k * LINE).hex()} "
                    f"expected {ref.image.line(k * LINE).hex()}")
    if sorted(expected_events) != sorted(bench.events):
        bench.error(f"events {sorted(bench.events)} expected {sorted(expected_events)}")
    if expect_events is not None and len(expected_events) != expect_events:
        bench.error(f"scenario gave {len(expected_events)} differing plans, meant {expect_events}")
    reported = [p.seq for p in bench.reports]
    if sorted(reported) != sorted(p.seq for p in plans):
        bench.error(f"reported {len(reported)} plans of {len(plans)}")
    # a datagram joins its port's order when its chain has been read
    for port in range(PORTS):
        mine = [p.seq for p in bench.reports if p.port == port and p.stream]
        if mine != sorted(mine, key=lambda s: [p.order for p in plans if p.seq == s][0]):
            bench.error(f"port {port} reported out of stream order")


def finish(bench, label):
    bench.dut._log.info(f"{label}: {len(bench.reports)} plans, {len(bench.writes)} writes, "
                        f"{len(bench.events)} events, {bench.cycle} cycles")
    assert not bench.errors, "\n".join(bench.errors)


class Allocator:
    def __init__(self, rng, first_block=1, first_node=1):
        self.rng = rng
        self.block = first_block
        self.node = first_node

    def new_block(self):
        self.block += 1 + self.rng.randint(0, 3)
        return self.block

    def new_node(self):
        self.node += 1
        return self.node


LAYOUTS = [(0, 256), (0, 1), (255, 1), (1, 255), (63, 2), (64, 64), (60, 8), (0, 64),
           (100, 100), (192, 64), (130, 126), (3, 200), (64, 192), (127, 1), (0, 65)]


def write_plan_items(rng, alloc, payload, layouts=None):
    """Cut the payload into WRITE pieces placed at chosen block offsets, plus WORD items."""
    items = []
    src = 0
    while src < len(payload):
        if layouts:
            offset, size = layouts.pop(0)
        else:
            offset = rng.choice([0, 0, rng.randint(0, 255)])
            size = rng.randint(1, 256 - offset)
        size = min(size, len(payload) - src, 256 - offset)
        block = alloc.new_block()
        leaf = alloc.new_node()
        word = rng.randint(1, 31)
        entry = leaf_entry(block, offset, size, rng.randint(0, 8000))
        items.append(Item(KIND_WRITE, leaf=leaf, word=word, entry=entry, offset=offset,
                          bytes=size, src=src))
        src += size
        if rng.random() < 0.2:
            items.append(Item(KIND_WORD, node=alloc.new_node(), word=rng.randint(0, 31),
                              value=rng.getrandbits(64)))
    rng.shuffle(items)
    return items


async def layout_traffic(bench, plans, count, big=False):
    rng = bench.rng
    alloc = Allocator(rng, first_block=1000 * (1 + len(plans)))
    layouts = list(LAYOUTS)
    for n in range(count):
        port = n % 2 if rng.random() < 0.7 else rng.randint(0, 1)
        length = rng.randint(1400, 2400) if big and rng.random() < 0.3 else rng.randint(1, 700)
        payload = bytes(rng.getrandbits(8) for _ in range(length))
        items = write_plan_items(rng, alloc, payload, layouts if n % 3 == 0 else None)
        while len(items) > 63:
            items = write_plan_items(rng, alloc, payload)
        plan = bench.add_plan(port, payload, items, flow_id=n)
        plan.order = len(plans)
        plans.append(plan)
        while len(bench.order) > 12:
            await RisingEdge(bench.dut.clk)


@cocotb.test()
async def piece_layouts(dut):
    """Every placement of payload pieces into blocks, both ports, mild backpressure."""
    bench = Bench(dut, "piece_layouts")
    await bench.start()
    preload = bench.image.copy()
    plans = []
    await layout_traffic(bench, plans, 90, big=True)
    await bench.settle()
    check_result(bench, plans, preload)
    finish(bench, "piece_layouts")


@cocotb.test()
async def backpressure(dut):
    """The same traffic with cro_mem, the plan table and the event queue mostly stalled."""
    bench = Bench(dut, "backpressure", rd_ready=0.3, wr_ready=0.15, latency=(20, 200),
                  issued_ready=0.2, event_ready=0.2, store_rate=0.5)
    await bench.start()
    preload = bench.image.copy()
    plans = []
    await layout_traffic(bench, plans, 40, big=True)
    await bench.settle()
    check_result(bench, plans, preload)
    finish(bench, "backpressure")


def build_segment(image, rng, alloc, start, leaves, first_offset, tail_fill):
    """A segment at sequence start: root, leaves of a few entries, blocks with random bytes."""
    root = alloc.new_node()
    seq = start
    entries_of = []
    # a prepend adds its leaves at the end of the root, so root entries are not sorted
    slots = list(range(1, leaves + 1))
    rng.shuffle(slots)
    for i in range(leaves):
        leaf = alloc.new_node()
        count = rng.randint(1, 4)
        span = 0
        words = []
        for k in range(count):
            first = first_offset if (i == 0 and k == 0) else 0
            nbytes = BLOCK - first
            if i == leaves - 1 and k == count - 1:
                nbytes = min(nbytes, tail_fill)
            block = alloc.new_block()
            image.write(POOL_BASE + BLOCK * block + first,
                        bytes(rng.getrandbits(8) for _ in range(nbytes)))
            words.append(leaf_entry(block, first, nbytes, span))
            span += nbytes
        image.set_word(LINK_BASE + BLOCK * leaf, leaf_header(count))
        for k, word in enumerate(words):
            image.set_word(LINK_BASE + BLOCK * leaf + 8 * (k + 1), word)
        image.set_word(LINK_BASE + BLOCK * root + 8 * slots[i], root_entry(leaf, seq, count))
        entries_of.append((leaf, seq, span))
        seq += span
    image.set_word(LINK_BASE + BLOCK * root, leaves)
    return root, start, seq


def overlap_plan(bench, rng, alloc, segment, kind, differ, port, after, flow, policy, extra):
    root, start, stop = segment
    ref = Reference(bench.expected, POOL_BASE, LINK_BASE)
    where = ref.byte_map(root)
    length = rng.choice([1, 2, 63, 64, 65, 200, 300, 700, stop - start])
    length = min(length, stop - start)
    seq = rng.randint(start, stop - length)
    before = rng.randint(0, 40) if extra else 0
    buffered = bytes(bench.expected.read(where[s], 1)[0] for s in range(seq, seq + length))
    body = bytearray(buffered)
    if differ:
        for _ in range(rng.randint(1, 3)):
            body[rng.randrange(length)] ^= 1 + rng.randrange(255)
    payload = bytes(rng.getrandbits(8) for _ in range(before)) + bytes(body)
    items = [Item(kind, root=root, seq=seq, bytes=length, src=before)]
    if before:
        items += write_plan_items(rng, alloc, payload[:before])
    plan = bench.add_plan(port, payload, items, flow_id=flow, direction=flow & 1, policy=policy,
                          after=after)
    Reference(bench.expected, POOL_BASE, LINK_BASE).apply(plan)
    return plan


@cocotb.test()
async def compare_and_overwrite(dut):
    """First-wins compares and last-wins overwrites, equal and differing, across blocks and
    leaves, with new bytes in the same plan."""
    bench = Bench(dut, "compare_and_overwrite")
    await bench.start()
    rng = bench.rng
    alloc = Allocator(rng, first_block=50000, first_node=50000)
    segments = []
    for d in range(4):
        segments.append(build_segment(bench.image, rng, alloc, 1000 + 100000 * d,
                                      rng.randint(1, 4), rng.choice([0, 17, 200]),
                                      rng.choice([1, 100, 256])))
    segments.append(build_segment(bench.image, rng, alloc, 900000, 24, 40, 256))
    preload = bench.image.copy()
    bench.expected = preload.copy()
    plans = []
    last = [None] * len(segments)
    differing = 0
    for n in range(64):
        d = len(segments) - 1 if rng.random() < 0.3 else rng.randrange(len(segments) - 1)
        kind = KIND_OVERWRITE if rng.random() < 0.5 else KIND_COMPARE
        differ = rng.random() < 0.5
        differing += differ
        plan = overlap_plan(bench, rng, alloc, segments[d], kind, differ, rng.randint(0, 1),
                            last[d], 2 * d, int(kind == KIND_OVERWRITE), rng.random() < 0.3)
        last[d] = plan.seq
        plan.order = len(plans)
        plans.append(plan)
        while len(bench.order) > 6:
            await RisingEdge(dut.clk)
    await bench.settle()
    check_result(bench, plans, preload, expect_events=differing)
    finish(bench, "compare_and_overwrite")


@cocotb.test()
async def rule4_wait(dut):
    """A plan whose previous plan of the direction is on the other port and not yet issued
    waits for it: compares see its bytes, and node words and overwrites land after it."""
    bench = Bench(dut, "rule4_wait", wr_ready=0.6)
    await bench.start()
    rng = bench.rng
    alloc = Allocator(rng, first_block=70000, first_node=70000)
    segment = build_segment(bench.image, rng, alloc, 5000, 2, 0, 256)
    root, start, stop = segment
    preload = bench.image.copy()
    plans = []
    for trial in range(6):
        length = rng.choice([64, 130, 300])
        seq = rng.randint(start, stop - length)
        late = rng.randint(0, 1)
        new = bytes(rng.getrandbits(8) for _ in range(length))
        shared = alloc.new_node()
        first = bench.add_plan(late, new,
                               [Item(KIND_OVERWRITE, root=root, seq=seq, bytes=length, src=0),
                                Item(KIND_WORD, node=shared, word=3, value=0x1111)],
                               start=300, flow_id=7, policy=1)
        first.order = len(plans)
        plans.append(first)
        # the waiting plan compares the bytes the first one writes and rewrites its node word
        kind = KIND_COMPARE if trial % 2 else KIND_OVERWRITE
        again = bytes(new) if trial % 3 else bytes(b ^ 0x5A for b in new)
        second = bench.add_plan(1 - late, again,
                                [Item(kind, root=root, seq=seq, bytes=length, src=0),
                                 Item(KIND_WORD, node=shared, word=3, value=0x2222)],
                                flow_id=7, policy=int(kind == KIND_OVERWRITE), after=first.seq)
        second.order = len(plans)
        plans.append(second)
        await bench.settle()
        waited = [w for w in bench.writes if w[2] == LINK_BASE + BLOCK * shared and w[1] != late]
        if not waited or waited[0][0] <= bench.report_cycle.get(first.seq, 1 << 30):
            bench.error(f"trial {trial}: the waiting plan wrote before its after plan issued")
    check_result(bench, plans, preload)
    finish(bench, "rule4_wait")


@cocotb.test()
async def root_copy(dut):
    """COPY items move root entries of a merged segment, or leaf entries with their span offsets
    moved, to another node or back within the same one, after word items of the source."""
    bench = Bench(dut, "root_copy", wr_ready=0.3)
    await bench.start()
    rng = bench.rng
    alloc = Allocator(rng, first_block=90000, first_node=90000)
    preload = bench.image.copy()
    plans = []
    previous = None
    for n in range(24):
        source = alloc.new_node()
        # a prepend moves a leaf's entries back within the same leaf
        target = source if n % 4 == 3 else alloc.new_node()
        count = rng.randint(1, 30)
        at = rng.randint(1, 32 - count)
        items = [Item(KIND_WORD, node=source, word=k, value=rng.getrandbits(64))
                 for k in range(1, count + 1)]
        setup = bench.add_plan(n % 2, b"\x00", items, flow_id=3)
        setup.order = len(plans)
        plans.append(setup)
        # every other copy moves leaf entries, whose span offsets grow by the leaf in front
        span = rng.randint(1, 7936) if n % 2 else 0
        copy = bench.add_plan(n % 2 if n % 4 < 2 else 1 - n % 2, b"\x00",
                              [Item(KIND_COPY, src_root=source, dst_root=target, at=at,
                                    count=count, span=span)],
                              flow_id=3, after=setup.seq)
        copy.order = len(plans)
        plans.append(copy)
        previous = copy
        while len(bench.order) > 8:
            await RisingEdge(dut.clk)
    del previous
    await bench.settle()
    check_result(bench, plans, preload)
    finish(bench, "root_copy")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with plans, payload, reads and writes in flight, then clean traffic."""
    bench = Bench(dut, "reset_mid_traffic")
    await bench.start()
    plans = []
    traffic = cocotb.start_soon(layout_traffic(bench, plans, 30, big=True))
    for _ in range(bench.rng.randint(300, 900)):
        await RisingEdge(dut.clk)
    traffic.cancel()
    await bench.reset(5)
    bench.reports.clear()
    bench.events.clear()
    for _ in range(50):
        await RisingEdge(dut.clk)
    preload = bench.image.copy()
    plans = []
    await layout_traffic(bench, plans, 30)
    await bench.settle()
    check_result(bench, plans, preload)
    finish(bench, "reset_mid_traffic")


@cocotb.test()
async def stream_rate(dut):
    """Payload beats accepted per cycle on one port for full-block pieces, nothing stalled."""
    bench = Bench(dut, "stream_rate", rd_ready=1.0, wr_ready=1.0, issued_ready=1.0,
                  event_ready=1.0, store_rate=1.0)
    await bench.start()
    rng = bench.rng
    alloc = Allocator(rng, first_block=200000, first_node=200000)
    preload = bench.image.copy()
    plans = []
    for n in range(40):
        payload = bytes(rng.getrandbits(8) for _ in range(1024))
        items = []
        leaf = alloc.new_node()
        for k in range(4):
            block = alloc.new_block()
            items.append(Item(KIND_WRITE, leaf=leaf, word=k + 1,
                              entry=leaf_entry(block, 0, 256, 256 * k), offset=0, bytes=256,
                              src=256 * k))
        plan = bench.add_plan(0, payload, items)
        plan.order = len(plans)
        plans.append(plan)
    start = bench.cycle
    await bench.settle()
    cycles = max(p for p in bench.report_cycle.values()) - start
    rate = bench.accepted_beats[0] / cycles
    dut._log.info(f"stream_rate: {bench.accepted_beats[0]} beats in {cycles} cycles, "
                  f"{rate:.3f} beats per cycle")
    check_result(bench, plans, preload)
    finish(bench, "stream_rate")


def new_segment_plan(bench, rng, alloc, port, seq, payload, flow):
    """A new segment as the plan builder writes it: blocks from offset 0 listed in one leaf, then
    the leaf header, the root entry and the root header, which share the root's first line."""
    root = alloc.new_node()
    leaf = alloc.new_node()
    items = []
    written = []
    for k, src in enumerate(range(0, len(payload), BLOCK)):
        size = min(BLOCK, len(payload) - src)
        entry = leaf_entry(alloc.new_block(), 0, size, src)
        items.append(Item(KIND_WRITE, leaf=leaf, word=k + 1, entry=entry, offset=0, bytes=size,
                          src=src))
        written.append((LINK_BASE + BLOCK * leaf + 8 * (k + 1), entry))
    words = [(leaf, 0, leaf_header(len(items))), (root, 1, root_entry(leaf, seq, len(items))),
             (root, 0, 1)]
    for node, word, value in words:
        items.append(Item(KIND_WORD, node=node, word=word, value=value))
        written.append((LINK_BASE + BLOCK * node + 8 * word, value))
    plan = bench.add_plan(port, payload, items, flow_id=flow, direction=flow & 1)
    plan.written = written
    return plan, root


@cocotb.test()
async def overlap_after_new_segment(dut):
    """A segment is stored, a store of another direction follows on the same port, and a packet
    of the first direction then overlaps the segment, with writes accepted on 30% of cycles. A
    plan may be reported only once its last node beat is written, or the walk of the overlap and
    a drain read stale nodes."""
    bench = Bench(dut, "overlap_after_new_segment", rd_ready=0.8, wr_ready=0.3,
                  latency=(8, 40), issued_ready=0.9, event_ready=0.9, store_rate=1.0)
    await bench.start()
    rng = bench.rng
    alloc = Allocator(rng, first_block=300000, first_node=300000)
    preload = bench.image.copy()
    plans = []
    differing = 0
    for n in range(24):
        flow = 2 * n
        port = n % 2
        start = 1000 + 20000 * n
        length = rng.choice([300, 700, 1024, 1400])
        payload = bytes(rng.getrandbits(8) for _ in range(length))

        # a long store ahead fills the write queue
        filler = bytes(rng.getrandbits(8) for _ in range(rng.randint(1460, 2400)))
        ahead, _ = new_segment_plan(bench, rng, alloc, port, 0, filler, flow + 64)
        ahead.order = len(plans)
        plans.append(ahead)

        first, root = new_segment_plan(bench, rng, alloc, port, start, payload, flow)
        first.order = len(plans)
        plans.append(first)

        # a store of another direction on the same port runs at once behind it
        other = bytes(rng.getrandbits(8) for _ in range(rng.choice([200, 1024, 1460])))
        behind, _ = new_segment_plan(bench, rng, alloc, port, 0, other, flow + 1)
        behind.order = len(plans)
        plans.append(behind)

        # the second packet overlaps the tail of the first and brings new bytes behind it
        overlap = min(length, rng.choice([64, 200, 600]))
        kind = KIND_OVERWRITE if n % 4 >= 2 else KIND_COMPARE
        body = bytearray(payload[length - overlap:])
        if n % 3:
            for index in rng.sample(range(overlap), 3):
                body[index] ^= 0x41
            differing += 1
        tail = bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 800)))
        items = [Item(kind, root=root, seq=start + length - overlap, bytes=overlap, src=0)]
        items += write_plan_items(rng, alloc, tail)
        for item in items[1:]:
            if item.kind == KIND_WRITE:
                item.fields["src"] += overlap
        second = bench.add_plan(port if n % 8 else 1 - port, bytes(body) + tail, items,
                                flow_id=flow, direction=flow & 1,
                                policy=int(kind == KIND_OVERWRITE), after=first.seq)
        second.order = len(plans)
        plans.append(second)
        while len(bench.order) > 8:
            await RisingEdge(dut.clk)
    await bench.settle()
    check_result(bench, plans, preload, expect_events=differing)
    finish(bench, "overlap_after_new_segment")


class Chain:
    """A reassembled datagram as cro_frag leaves it: IP payload by offset in blocks, listed in
    one leaf per 31 blocks, the first entry starting after the TCP header."""

    def __init__(self, image, alloc, header, body):
        data = bytes(header) + bytes(body)
        self.blocks = [alloc.new_block() for _ in range(-(-len(data) // BLOCK))]
        self.leaves = [alloc.new_node() for _ in range(-(-len(self.blocks) // 31))]
        for index, block in enumerate(self.blocks):
            piece = data[index * BLOCK:(index + 1) * BLOCK]
            image.write(POOL_BASE + block * BLOCK, piece)
        for number, leaf in enumerate(self.leaves):
            mine = self.blocks[31 * number:31 * (number + 1)]
            more = number + 1 < len(self.leaves)
            words = [leaf_header(len(mine), self.leaves[number + 1] if more else 0, int(more))]
            span = 0
            for slot, block in enumerate(mine):
                index = 31 * number + slot
                first = len(header) if index == 0 else 0
                size = min(BLOCK, len(data) - index * BLOCK) - first
                words.append(leaf_entry(block, first, size, span))
                span += size
            node = b"".join(word.to_bytes(8, "little") for word in words)
            image.write(LINK_BASE + leaf * BLOCK, node)

    def freed(self):
        return sorted([(0, block) for block in self.blocks] + [(1, leaf) for leaf in self.leaves])


@cocotb.test()
async def datagram_chains(dut):
    """Datagrams read from their chains: trims inside and past the first blocks, one and two
    leaves, every realignment, between stream packets of both ports, with backpressure."""
    bench = Bench(dut, "datagram_chains", rd_ready=0.6, wr_ready=0.5, latency=(8, 120))
    await bench.start()
    rng = bench.rng
    alloc = Allocator(rng, first_block=50000, first_node=50000)
    chains = []
    grams = []
    for n in range(36):
        port = rng.randint(0, 1)
        header = bytes(rng.getrandbits(8) for _ in range(rng.choice([20, 32, 40, 60])))
        size = rng.choice([rng.randint(1, 300), rng.randint(300, 2000), rng.randint(7000, 9156)])
        body = bytes(rng.getrandbits(8) for _ in range(size))
        chain = Chain(bench.image, alloc, header, body)
        trim = rng.choice([0, 0, rng.randint(0, size - 1), min(size - 1, rng.randint(200, 600))])
        grams.append((port, chain, body[trim:]))
        chains.append(chain)
    preload = bench.image.copy()
    plans = []
    for port, chain, kept in grams:
        items = write_plan_items(rng, alloc, kept)
        while len(items) > 63:
            items = write_plan_items(rng, alloc, kept, [(0, 256)] * 40)
        after = plans[-1].seq if plans and rng.random() < 0.4 else None
        plan = bench.add_datagram(port, chain, kept, items, flow_id=len(plans), after=after)
        plan.order = len(plans)
        plans.append(plan)
        if rng.random() < 0.5:
            payload = bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 700)))
            stream = bench.add_plan(rng.randint(0, 1), payload,
                                    write_plan_items(rng, alloc, payload), flow_id=len(plans))
            stream.order = len(plans)
            plans.append(stream)
        while len(bench.order) > 10:
            await RisingEdge(dut.clk)
    await bench.settle()
    check_result(bench, plans, preload)
    freed = sorted(bench.frees)
    expected = sorted(sum((chain.freed() for chain in chains), []))
    if freed != expected:
        bench.error(f"{len(freed)} chain frees, expected {len(expected)}; first differences "
                    f"{sorted(set(freed) ^ set(expected))[:6]}")
    finish(bench, "datagram_chains")


def built_segment_plan(bench, alloc, port, seq, payload, flow):
    """A new segment in the builder's item order, up to 31 blocks a leaf: each leaf's entries,
    its header and its root entry, then the root header. The first item that touches each new
    node is marked fresh."""
    root = alloc.new_node()
    items = []
    nodes = [root]
    blocks = [payload[src:src + BLOCK] for src in range(0, len(payload), BLOCK)]
    leaves = [alloc.new_node() for _ in range(-(-len(blocks) // 31))]
    nodes += leaves
    span_start = 0
    for number, leaf in enumerate(leaves):
        mine = blocks[31 * number:31 * (number + 1)]
        span = 0
        for slot, piece in enumerate(mine):
            entry = leaf_entry(alloc.new_block(), 0, len(piece), span)
            items.append(Item(KIND_WRITE, leaf=leaf, word=slot + 1, entry=entry, offset=0,
                              bytes=len(piece), src=span_start + span, fresh=int(slot == 0)))
            span += len(piece)
        more = number + 1 < len(leaves)
        items.append(Item(KIND_WORD, node=leaf, word=0,
                          value=leaf_header(len(mine), leaves[number + 1] if more else 0,
                                            int(more))))
        items.append(Item(KIND_WORD, node=root, word=number + 1,
                          value=root_entry(leaf, seq + span_start, len(mine)),
                          fresh=int(number == 0)))
        span_start += span
    items.append(Item(KIND_WORD, node=root, word=0, value=len(leaves)))
    plan = bench.add_plan(port, payload, items, flow_id=flow, direction=flow & 1)
    plan.fresh = nodes
    return plan


@cocotb.test()
async def fresh_nodes(dut):
    """Nodes popped for a plan hold bytes from before a reset. Every line of each one is written
    before the plan is reported, with zero in the words the plan does not write."""
    bench = Bench(dut, "fresh_nodes", rd_ready=0.8, wr_ready=0.4, latency=(8, 60))
    await bench.start()
    rng = bench.rng
    alloc = Allocator(rng, first_block=400000, first_node=400000)
    for node in range(400001, 401001):
        bench.image.write(LINK_BASE + BLOCK * node, rng.randbytes(BLOCK))
    preload = bench.image.copy()
    plans = []
    for n in range(40):
        length = rng.choice([1, 64, 300, 1024, 2900, rng.randint(7000, 9000)])
        payload = bytes(rng.getrandbits(8) for _ in range(length))
        plan = built_segment_plan(bench, alloc, rng.randint(0, 1), 1000 * n, payload, n)
        plan.order = len(plans)
        plans.append(plan)
        if rng.random() < 0.5:
            other = bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 700)))
            stream = bench.add_plan(rng.randint(0, 1), other,
                                    write_plan_items(rng, alloc, other), flow_id=100 + n)
            stream.order = len(plans)
            plans.append(stream)
        while len(bench.order) > 10:
            await RisingEdge(dut.clk)
    await bench.settle()
    check_result(bench, plans, preload)
    for plan in plans:
        for node in getattr(plan, "fresh", ()):
            for line in range(BLOCK // LINE):
                addr = LINK_BASE + BLOCK * node + LINE * line
                cycles = [w[0] for w in bench.writes if w[2] == addr and w[3] == (1 << LINE) - 1]
                if not cycles or cycles[0] > bench.report_cycle.get(plan.seq, -1):
                    bench.error(f"plan {plan.seq}: line {line} of node {node} not written whole "
                                f"before the report")
    finish(bench, "fresh_nodes")


async def run_datagram_flows(dut, name, first_id, gram_ports, packet_gram):
    """Fifteen flows of datagrams on the ports gram_ports(rng, flow) gives, each followed by one
    or two packets on the port of its datagram packet_gram, every plan rewriting the flow's leaf
    header. The packets reach the stream long before the chains have been read."""
    bench = Bench(dut, name, rd_ready=0.6, wr_ready=0.5, latency=(60, 200))
    await bench.start()
    rng = bench.rng
    alloc = Allocator(rng, first_block=first_id, first_node=first_id)
    shapes = []
    for flow in range(15):
        grams = []
        for port in gram_ports(rng, flow):
            header = bytes(rng.getrandbits(8) for _ in range(rng.choice([20, 32])))
            body = bytes(rng.getrandbits(8) for _ in range(rng.randint(200, 1800)))
            grams.append((port, Chain(bench.image, alloc, header, body), body))
        shapes.append(grams)
    preload = bench.image.copy()
    plans = []

    def items_with_header(payload, leaf, count):
        items = write_plan_items(rng, alloc, payload)
        while len(items) > 62:
            items = write_plan_items(rng, alloc, payload, [(0, 256)] * 40)
        return items + [Item(KIND_WORD, node=leaf, word=0, value=leaf_header(count))]

    def keep(plan):
        plan.order = len(plans)
        plans.append(plan)
        return plan

    for flow, grams in enumerate(shapes):
        leaf = alloc.new_node()
        count = 1
        after = None
        for port, chain, body in grams:
            count += 1
            after = keep(bench.add_datagram(port, chain, body,
                                            items_with_header(body, leaf, count),
                                            flow_id=flow, after=after)).seq
        for _ in range(1 + flow % 2):
            count += 1
            payload = bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 400)))
            after = keep(bench.add_plan(grams[min(packet_gram, len(grams) - 1)][0], payload,
                                        items_with_header(payload, leaf, count),
                                        flow_id=flow, after=after)).seq
        start = bench.cycle
        while len(bench.order) > 8 and bench.cycle - start < 30000:
            await RisingEdge(dut.clk)
        if len(bench.order) > 8:
            bench.error(f"watchdog: flow {flow}, {len(bench.order)} plans not reported")
            break
    await bench.settle(limit=60000)
    check_result(bench, plans, preload)
    finish(bench, name)


@cocotb.test()
async def datagram_order(dut):
    """A packet right behind a datagram on its port, two packets extending a datagram, and a
    packet behind a datagram of the other port that itself follows a datagram of the packet's
    port."""
    def ports(rng, flow):
        first = rng.randint(0, 1)
        return [first, 1 - first] if flow % 3 == 2 else [first]

    await run_datagram_flows(dut, "datagram_order", 70000, ports, packet_gram=0)


@cocotb.test()
async def datagram_queue(dut):
    """A datagram, then a datagram of its direction on the other port, then one or two packets
    on that second port. The packets reach the stream while the first datagram's job is still
    waiting, so the second port must hold them for its own datagram."""
    def ports(rng, flow):
        first = rng.randint(0, 1)
        return [first, 1 - first]

    await run_datagram_flows(dut, "datagram_queue", 80000, ports, packet_gram=1)
