import os
from collections import Counter, deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cro_model import layout as L
from cro_model.aging import blocks_needed, check_choice, largest_first, pressure_flush
from cro_model.invariants import ACCEPTED_REASONS, check_delivery, observed_runs
from cro_model.top_model import Features

import top_bench as B
from top_bench import Bench
from top_tb import endpoints_in_buckets
from top_traffic import MASK32, Conversation

SEED = int(os.environ.get("CRO_SEED", "12345"))
MEASURE = os.environ.get("CRO_MEASURE", "0") == "1"
AGING = Features(out_of_order_buffer=True, aging_sweep=True, pressure_flush=True)
SWEEP_INTERVAL = 0x0214
STAT_SWEEP_BUCKETS = 61
STAT_AGE_PROBES = 62
STAT_PRESSURE_FLUSHES = 63
INT_PRESSURE = 4

# streams ended by the sweep are checked on their own, like those ended by a RST or on access
B.KNOWN_CAUSES.setdefault("sweep", "sweep_abort")


class DramActivity:
    """DRAM traffic apart from flow-table reads, which the sweep issues on its own."""

    def __init__(self):
        self.table = (0, 0)
        self.other_reads = 0
        self.table_reads = 0
        self.writes = 0

    def configure(self, base, size):
        self.table = (base, base + size)

    def read(self, cycle, addr, length):
        if self.table[0] <= addr < self.table[1]:
            self.table_reads += 1
        else:
            self.other_reads += 1

    def write(self, cycle, addr, beats):
        self.writes += 1


class AgingBench(Bench):
    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        self.activity = DramActivity()
        for dram in self.drams:
            dram.observers.append(self.activity)
        self.table_log2 = 10
        self.sweep_interval = 0

    async def bring_up(self, table_log2=10, sweep_interval=0, **options):
        self.table_log2 = table_log2
        self.activity.configure(B.REGION_BASE, 256 << table_log2)
        await super().bring_up(table_log2=table_log2, **options)
        if sweep_interval:
            await self.set_sweep(sweep_interval)

    async def set_sweep(self, interval):
        await self.write(SWEEP_INTERVAL, interval)
        self.sweep_interval = interval

    def sweep_cycles(self):
        # one pass at the interval, or at eight reads per DRAM round trip when that is slower
        per_bucket = max(self.sweep_interval, 16)
        return (1 << self.table_log2) * per_bucket

    async def run(self, scripts, depth=4, limit=100000):
        await super().run(scripts, depth=depth, limit=limit)

    def dram_activity(self):
        # the sweep's flow-table reads do not count, so the sweep may run while the bench waits
        return (self.activity.other_reads, self.activity.writes)

    async def quiesce(self, quiet=400, limit=50000):
        return await super().quiesce(quiet, limit)

    async def counter(self, index):
        low = await self.read(B.STATS + 8 * index)
        high = await self.read(B.STATS + 8 * index + 4)
        return (high << 32) | low

    async def wait_ticks(self, ticks):
        await ClockCycles(self.dut.clk, ticks * self.tick_cycles)

    async def wait_until_tick(self, tick):
        while self.now() < tick:
            await RisingEdge(self.dut.clk)


async def setup(dut, seed, name, **options):
    bench = AgingBench(dut, seed=seed, features=AGING, name=name, **options)
    await bench.start()
    return bench


def conversation_at(rng, name, index, **options):
    placement = ((0, 0), (1, 1), (0, 1), (1, 0))[index % 4]
    settings = dict(ipv6=bool(index & 1), client_port=placement[0], server_port=placement[1],
                    wscale=(7, 7), timestamps=False)
    settings.update(options)
    return Conversation(rng, name, **settings)


def talk(rng, conversation, rounds=1):
    script = conversation.handshake()
    for _ in range(rounds):
        script.append(conversation.data(0, rng.randint(40, 1400)))
        script.append(conversation.data(1, rng.randint(40, 1400)))
    return script


async def deadline(bench, last_tick, timeout):
    """Waits out the latest deletion time the sweep allows for a flow last seen at last_tick."""
    await bench.wait_until_tick(last_tick + timeout + 2)
    await ClockCycles(bench.dut.clk, bench.sweep_cycles() + 1000)


async def deleted_by_sweep(bench, expected, label):
    seen = await bench.read_counter("flows_deleted")
    if seen != expected:
        bench.error(f"{label}: {seen} flows deleted by the sweep alone, expected {expected}")


async def check_sweep_counters(bench, probes_at_least):
    buckets = await bench.counter(STAT_SWEEP_BUCKETS)
    probes = await bench.counter(STAT_AGE_PROBES)
    if buckets < 1 << bench.table_log2:
        bench.error(f"STAT_SWEEP_BUCKETS {buckets}, less than one pass of the table")
    if probes < probes_at_least:
        bench.error(f"STAT_AGE_PROBES {probes}, expected at least {probes_at_least}")
    return buckets, probes


async def check_pool_whole(bench, label):
    for name, size in (("free_blocks", "pool_blocks"), ("free_nodes", "node_count"),
                       ("free_seg_arrays", "seg_arrays")):
        seen = await bench.read_counter(name)
        if seen != bench.model.cfg[size]:
            bench.error(f"{label}: gauge {name} {seen}, expected {bench.model.cfg[size]}")


def compare_events(bench, seen):
    """Events popped by the test against the model's, as Bench.check_events does."""
    seen = Counter(seen)
    expected = Counter()
    for event in bench.model.events:
        flow_id = 0 if event.flow is None else bench.binding.get(event.flow.number, -1)
        expected[(event.kind, flow_id, event.dir, event.seq, event.detail)] += 1
    for event, count in (expected - seen).items():
        bench.error(f"event missing: kind {event[0]} flow {event[1]:#x} dir {event[2]} "
                    f"seq {event[3]:#x} detail {event[4]:#x} (x{count})")
    for event, count in (seen - expected).items():
        bench.error(f"event not expected: kind {event[0]} flow {event[1]:#x} dir {event[2]} "
                    f"seq {event[3]:#x} detail {event[4]:#x} (x{count})")


def unknown_after(conversations):
    # a plain ack of a deleted flow finds no record
    return [[conversation.ack(0)] for conversation in conversations]


# idle flows expired by the sweep alone

@cocotb.test()
async def age_sweep_idle(dut):
    bench = await setup(dut, SEED + 50, "age_sweep_idle", known=("sweep_abort",))
    timeout = 100
    await bench.bring_up(tick_cycles=64, handles=64,
                         timeouts={"idle_timeout": timeout, "half_open_timeout": 4000,
                                   "close_timeout": 4000})
    rng = bench.rng
    old = [conversation_at(rng, f"idle{index}", index) for index in range(24)]
    first = bench.now()
    await bench.run([talk(rng, conversation) for conversation in old])
    await bench.quiesce()
    last = bench.now()
    await bench.set_sweep(16)

    # nothing may go before its timeout
    if bench.now() <= first + timeout:
        await bench.wait_until_tick(first + timeout)
        await deleted_by_sweep(bench, 0, "before the idle timeout")
    await deadline(bench, last, timeout)
    await deleted_by_sweep(bench, len(old), "after the deadline")
    bench.model.sweep(bench.now())
    await check_sweep_counters(bench, len(old))

    # records gone and handles back: 64 new flows fit in 64 handles
    await bench.set_sweep(0)
    new = [conversation_at(rng, f"new{index}", index) for index in range(64)]
    await bench.run(unknown_after(old) + [talk(rng, conversation) for conversation in new])
    await bench.finish()


@cocotb.test()
async def age_sweep_idle_abort(dut):
    B.check_known("sweep_abort")


# a half-open flood expires while established flows stay

@cocotb.test()
async def age_syn_flood(dut):
    bench = await setup(dut, SEED + 51, "age_syn_flood", known=("sweep_abort",))
    timeout = 30
    await bench.bring_up(tick_cycles=64,
                         timeouts={"idle_timeout": 100000, "half_open_timeout": timeout,
                                   "close_timeout": 100000})
    rng = bench.rng
    kept = [conversation_at(rng, f"kept{index}", index) for index in range(4)]
    await bench.run([talk(rng, conversation) for conversation in kept])
    await bench.quiesce()

    server = kept[0].endpoints[1]
    flood = [Conversation(rng, f"syn{index}", client_port=index & 1, server_port=index & 1,
                          server=server) for index in range(160)]
    await bench.set_sweep(16)
    await bench.run([[conversation.syn()] for conversation in flood[0::2]]
                    + [[conversation.syn()] for conversation in flood[1::2]])
    await bench.quiesce()
    await deadline(bench, bench.now(), timeout)
    await deleted_by_sweep(bench, len(flood), "half-open flows")
    bench.model.sweep(bench.now())
    await check_sweep_counters(bench, len(flood))

    # the flood's late answers find nothing, the kept flows carry on and close
    await bench.set_sweep(0)
    late = [[conversation.syn_ack()] for conversation in flood[:8]]
    closing = [[conversation.data(0, 300), conversation.data(1, 200), conversation.fin(0),
                conversation.fin(1), conversation.ack(0)] for conversation in kept]
    await bench.run(late + closing)
    await bench.finish()


# the close timeout after FIN and FIN

@cocotb.test()
async def age_close_timeout(dut):
    bench = await setup(dut, SEED + 52, "age_close_timeout")
    timeout = 20
    await bench.bring_up(tick_cycles=64,
                         timeouts={"idle_timeout": 100000, "half_open_timeout": 100000,
                                   "close_timeout": timeout})
    rng = bench.rng
    done = [conversation_at(rng, f"done{index}", index) for index in range(6)]
    still = [conversation_at(rng, f"open{index}", index + 2) for index in range(2)]
    scripts = [talk(rng, conversation) + [conversation.fin(0), conversation.fin(1),
                                          conversation.ack(0)] for conversation in done]
    scripts += [talk(rng, conversation) for conversation in still]
    await bench.run(scripts)
    await bench.quiesce()
    await bench.set_sweep(16)
    await deadline(bench, bench.now(), timeout)
    await deleted_by_sweep(bench, len(done), "closed flows")
    bench.model.sweep(bench.now())
    await check_sweep_counters(bench, len(done))

    # a closed flow still held would answer REASON_FLOW_RESET, a deleted one REASON_NO_FLOW
    await bench.set_sweep(0)
    tail = [[conversation.data(0, 200), conversation.fin(0), conversation.fin(1),
             conversation.ack(0)] for conversation in still]
    await bench.run(unknown_after(done) + tail)
    await bench.finish()


# sweep probes racing packets of the same flow

async def send_at(bench, schedule, depth=4):
    """Sends (cycle, item) pairs no earlier than their cycle, in cycle order."""
    pending = deque(sorted(schedule, key=lambda entry: entry[0]))
    while pending:
        when, item = pending[0]
        if bench.cycle >= when and bench.sources[item.port].queue_occupancy_frames < depth:
            bench.send(item)
            pending.popleft()
            continue
        await RisingEdge(bench.dut.clk)


@cocotb.test()
async def age_probe_race(dut):
    bench = await setup(dut, SEED + 53, "age_probe_race", known=("sweep_abort",
                                                                 "expiry_abort"))
    timeout = 30
    await bench.bring_up(tick_cycles=64,
                         timeouts={"idle_timeout": timeout, "half_open_timeout": timeout,
                                   "close_timeout": timeout})
    rng = bench.rng
    live = [conversation_at(rng, f"live{index}", index) for index in range(8)]
    fading = [conversation_at(rng, f"fade{index}", index) for index in range(4)]
    await bench.run([talk(rng, conversation) for conversation in live + fading])
    await bench.quiesce()
    await bench.set_sweep(1)
    start = bench.cycle
    span = 3 * bench.sweep_cycles() if MEASURE else bench.sweep_cycles() + 8000

    # live flows send well inside their timeout, so their cached records never expire while
    # the copies in DRAM look expired and draw probes
    schedule = []
    for conversation in live:
        when = start + rng.randint(0, 10 * 64)
        while when < start + span:
            side = rng.randint(0, 1)
            schedule.append((when, conversation.data(side, rng.randint(1, 600))))
            when += rng.randint(4, 20) * 64

    # fading flows fall silent and send once more while the sweep may be probing them
    for conversation in fading:
        when = start + rng.randint(timeout + 3, timeout + 3 + bench.sweep_cycles() // 64) * 64
        schedule.append((min(when, start + span), conversation.data(0, 100)))
    await send_at(bench, schedule)
    await bench.quiesce()
    await bench.set_sweep(0)
    await check_sweep_counters(bench, 1)

    closing = [[conversation.fin(0), conversation.fin(1), conversation.ack(0)]
               for conversation in live]
    await bench.run(closing)
    await bench.finish()


@cocotb.test()
async def age_probe_race_abort(dut):
    B.check_known("sweep_abort")
    B.check_known("expiry_abort")


# pressure flush of the largest directions

def held_segment(conversation, side, blocks, hole=100):
    """Out-of-order payload of whole blocks behind a hole at the start of the direction."""
    body = conversation.payload(hole + 1024 * ((blocks + 3) // 4))
    conversation.body[side] = body
    return [conversation.at(side, start, body[start:start + 1024], "held")
            for start in range(hole, len(body), 1024)][:(blocks + 3) // 4]


async def learn_flushes(bench, needed):
    """Reads the flush events, holds the choice against the largest-first rule and applies it
    to the model."""
    candidates = [(flow, index) for _, flow, index in largest_first(bench.model)]
    events = await bench.pop_events()
    flushes = [event for event in events if event[0] == L.EVENT_PRESSURE_FLUSH]
    requests = await bench.counter(STAT_PRESSURE_FLUSHES)
    if len(flushes) > requests:
        bench.error(f"{len(flushes)} EVENT_PRESSURE_FLUSH for {requests} flush requests "
                    f"(STAT_PRESSURE_FLUSHES)")
    cocotb.log.info(f"pressure flush events in order: {[event[1:] for event in flushes]}")

    # an event repeated exactly is one choice, the repeat is reported by the event compare
    chosen = []
    for event in dict.fromkeys(flushes):
        for flow, index in candidates:
            if bench.binding.get(flow.number) == event[1] and index == event[2]:
                chosen.append((flow, index))
    for text in check_choice(bench.model, chosen, needed):
        bench.error(text)
    for flow, index in chosen:
        pressure_flush(bench.model, flow, index)
    compare_events(bench, events)
    bench.model.events = []
    interrupts = await bench.read(B.INT_STATUS)
    if not interrupts & INT_PRESSURE:
        bench.error("INT_STATUS.PRESSURE not set")
    if requests < len(chosen):
        bench.error(f"STAT_PRESSURE_FLUSHES {requests}, {len(chosen)} directions flushed")
    return chosen


async def no_pressure_yet(bench, what):
    interrupts = await bench.read(B.INT_STATUS)
    if interrupts & INT_PRESSURE:
        free = [await bench.read_counter(name)
                for name in ("free_blocks", "free_nodes", "free_seg_arrays")]
        bench.error(f"INT_STATUS.PRESSURE set before {what}, free blocks, nodes and arrays "
                    f"{free}")


async def fill_and_close(bench, conversations):
    await bench.run([[conversation.at(0, 0, conversation.body[0][:100], "hole")]
                     for conversation in conversations])
    await bench.quiesce()
    for conversation in conversations:
        conversation.sent[0] = bytearray(conversation.body[0])
        conversation.next[0] = (conversation.isn[0] + 1 + len(conversation.body[0])) & MASK32
    await bench.run([[conversation.fin(0), conversation.fin(1), conversation.ack(0)]
                     for conversation in conversations])
    await bench.finish()


@cocotb.test()
async def age_pressure_largest(dut):
    bench = await setup(dut, SEED + 54, "age_pressure_largest")
    low, high = 126, 200
    # replay mode, so that the known context-beat fault of drain bursts does not hide the flush
    await bench.bring_up(pool=256, replay=1)
    await bench.write(B.LOW_WATERMARK, low)
    await bench.write(B.HIGH_WATERMARK, high)
    rng = bench.rng
    sizes = (48, 36, 24, 16, 8)
    conversations = [conversation_at(rng, f"big{blocks}", index)
                     for index, blocks in enumerate(sizes)]
    await bench.run([conversation.handshake() for conversation in conversations])
    await bench.quiesce()
    for conversation in conversations:
        conversation.body = [b"", b""]

    # every direction is reported before the store that crosses the low watermark
    stores = [held_segment(conversation, 0, blocks)
              for conversation, blocks in zip(conversations, sizes)]
    crossing = [stores[0].pop()]
    await bench.run(stores)
    await bench.quiesce()
    free = await bench.read_counter("free_blocks")
    if free < low:
        bench.error(f"free blocks {free} below LOW_WATERMARK before the crossing store")
    await no_pressure_yet(bench, "the crossing store")
    await bench.run([crossing])
    await bench.quiesce()
    chosen = await learn_flushes(bench, blocks_needed(bench.model, high))
    if not chosen:
        bench.error("no EVENT_PRESSURE_FLUSH after free blocks fell below LOW_WATERMARK")
    await fill_and_close(bench, conversations)


@cocotb.test()
async def age_pressure_arrays(dut):
    """The last free segment array taken starts a flush, with blocks plentiful."""
    bench = await setup(dut, SEED + 57, "age_pressure_arrays")
    # 16 arrays: low mark 1 and high mark 2
    await bench.bring_up(seg_log2=4, replay=1)
    rng = bench.rng
    conversations = [conversation_at(rng, f"arr{index}", index) for index in range(16)]
    await bench.run([conversation.handshake() for conversation in conversations])
    await bench.quiesce()
    for conversation in conversations:
        conversation.body = [b"", b""]

    # largest first, so that the store taking the last array is the smallest direction's
    stores = [held_segment(conversation, 0, 4 * (16 - index))
              for index, conversation in enumerate(conversations)]
    crossing = stores.pop()
    await bench.run(stores)
    await bench.quiesce()
    await no_pressure_yet(bench, "the last array was taken")
    await bench.run([crossing])
    await bench.quiesce()
    chosen = await learn_flushes(bench, 3)
    if not chosen:
        bench.error("no EVENT_PRESSURE_FLUSH after the last segment array was taken")
    await fill_and_close(bench, conversations)


@cocotb.test()
async def age_flush_stale(dut):
    """A flush chosen for a deleted flow leaves the newer flow of its key alone."""
    bench = await setup(dut, SEED + 59, "age_flush_stale")
    timeout = 150
    low, high = 106, 200
    await bench.bring_up(pool=256, replay=1, tick_cycles=64, timeouts={"idle_timeout": timeout})
    await bench.write(B.LOW_WATERMARK, low)
    await bench.write(B.HIGH_WATERMARK, high)
    rng = bench.rng

    # the old flow is tracked with the most blocks, then expires
    old = conversation_at(rng, "old", 0)
    old.clean = False
    await bench.run([old.handshake()])
    await bench.quiesce()
    old.body = [b"", b""]
    await bench.run([held_segment(old, 0, 60)])
    await bench.quiesce()
    await bench.wait_ticks(timeout + 4)

    # A syn on the same 5-tuple deletes it and creates the newer flow. The lanes take nothing
    # meanwhile, so the old flow's drain and its blocks stay, and so does its tracker entry.
    for lane in bench.lanes:
        lane.ready_rate = 0.0
    new = Conversation(rng, "new", client=old.endpoints[0], server=old.endpoints[1],
                       client_port=0, server_port=0, wscale=(7, 7), timestamps=False)
    new.clean = False
    others = [conversation_at(rng, f"big{blocks}", index + 1)
              for index, blocks in enumerate((48, 36))]
    await bench.run([new.handshake()] + [conversation.handshake() for conversation in others])
    await ClockCycles(dut.clk, 2000)
    for conversation in [new] + others:
        conversation.body = [b"", b""]
    stores = [held_segment(new, 0, 8)] + [held_segment(conversation, 0, blocks)
                                         for conversation, blocks in zip(others, (48, 36))]
    crossing = [stores[1].pop()]
    await bench.run(stores)
    await ClockCycles(dut.clk, 2000)
    await no_pressure_yet(bench, "the crossing store")
    await bench.run([crossing])
    await ClockCycles(dut.clk, 3000)

    # the old flow's request is counted but flushes nothing, the others go largest first
    chosen = await learn_flushes(bench, blocks_needed(bench.model, high))
    requests = await bench.counter(STAT_PRESSURE_FLUSHES)
    if not chosen:
        bench.error("no EVENT_PRESSURE_FLUSH after free blocks fell below LOW_WATERMARK")
    if requests <= len(chosen):
        bench.error(f"{requests} flush requests for {len(chosen)} flushed directions, so the "
                    f"deleted flow's entry was never chosen")
    for lane in bench.lanes:
        lane.ready_rate = 1.0
    await bench.quiesce()
    await fill_and_close(bench, [new] + others)


# pool exhaustion while an eviction races the flow's own in-order packet

class InvariantBench(AgingBench):
    """Predicts no outcome. Pass-through is checked for unchanged bytes, and delivery against
    the invariants alone."""

    def send(self, item, now=None):
        item.outcome = None
        item.index = self.sent_per_port[item.port]
        self.sent_per_port[item.port] += 1
        self.items.append(item)
        self.pending[item.port].append(item)
        from cocotbext.axi import AxiStreamFrame
        self.sources[item.port].send_nowait(AxiStreamFrame(item.data,
                                                           tuser=int(item.mac_error)))

    def _reset_tracking(self):
        super()._reset_tracking()
        self.pending = [[], []]
        self.seen_pt = []
        self.spans = {}

    def spanned(self, item, start, length):
        self.spans[id(item)] = (start, length)
        return item

    def pending_pt(self):
        return len(self.pending[0]) + len(self.pending[1])

    def _pt_frame(self, port, data, word):
        user = L.pt_user_t.unpack(word)
        self.pt_frames += 1
        for position, item in enumerate(self.pending[port]):
            if item.data == data:
                del self.pending[port][position]
                flow_id = (user["flow_id"]["gen"] << 22) | user["flow_id"]["handle"]
                self.seen_pt.append((item, user["reason"], user["flow_valid"], flow_id,
                                     user["dir"]))
                return
        self.error(f"pt{port}: frame of {len(data)} bytes that was not sent")


def accepted_ranges(bench, conversation, side):
    ranges = []
    for item, reason, flow_valid, _, direction in bench.seen_pt:
        span = bench.spans.get(id(item))
        if item.conversation is not conversation or reason not in ACCEPTED_REASONS or not span:
            continue
        offset, length = span
        if direction == side and length:
            ranges.append((offset, length))
    return ranges


def stream_of(bench, conversation, side):
    ids = {flow_id for item, _, flow_valid, flow_id, direction in bench.seen_pt
           if item.conversation is conversation and flow_valid and direction == side
           and id(item) in bench.spans}
    found = [lane.streams[(flow_id, side)] for lane in bench.lanes for flow_id in ids
             if (flow_id, side) in lane.streams]
    return found


@cocotb.test()
async def age_eviction_race(dut):
    bench = InvariantBench(dut, seed=SEED + 55, features=AGING, name="age_eviction_race",
                           scan_ready=0.9, known=("sweep_abort",))
    await bench.start()
    timeout = 300
    await bench.bring_up(pool=256, tick_cycles=128, replay=1,
                         timeouts={"idle_timeout": timeout, "half_open_timeout": timeout,
                                   "close_timeout": timeout})
    await bench.write(B.LOW_WATERMARK, 48)
    await bench.write(B.HIGH_WATERMARK, 96)
    rng = bench.rng
    conversations = [conversation_at(rng, f"race{index}", index) for index in range(8)]
    await bench.run([conversation.handshake() for conversation in conversations])
    await bench.quiesce()

    # each direction buffers behind a hole while its own in-order bytes arrive in between
    scripts = []
    for conversation in conversations:
        body = conversation.payload(12 * 1024)
        conversation.body = [body, b""]
        pieces = [(start, min(start + 1024, len(body))) for start in range(1024, len(body),
                                                                           1024)]
        rng.shuffle(pieces)
        hole = (0, 1024)
        pieces.insert(rng.randint(len(pieces) // 2, len(pieces)), hole)
        script = []
        for start, end in pieces:
            item = conversation.at(0, start, body[start:end], "race")
            script.append(bench.spanned(item, start, end - start))
        scripts.append(script)
    await bench.run(scripts)
    await bench.quiesce()

    # the rest in order, then every flow is left to expire and be swept
    tail = []
    for conversation in conversations:
        body = conversation.body[0]
        tail.append([bench.spanned(conversation.at(0, start, body[start:start + 1400], "all"),
                                   start, len(body[start:start + 1400]))
                     for start in range(0, len(body), 1400)])
    await bench.run(tail)
    await bench.quiesce()
    await bench.set_sweep(16)
    await bench.wait_ticks(timeout + 2)
    await ClockCycles(dut.clk, bench.sweep_cycles() + 1000)
    await bench.quiesce()
    await bench.set_sweep(0)

    # nothing twice or out of order, every gap marked, bytes as sent
    for conversation in conversations:
        accepted = accepted_ranges(bench, conversation, 0)
        streams = stream_of(bench, conversation, 0)
        if len(streams) != 1:
            bench.error(f"{conversation.name}: {len(streams)} streams on the lanes")
            continue
        runs = observed_runs(streams[0].runs)
        for problem in check_delivery(accepted, runs, True, False):
            bench.error(f"{conversation.name}: {problem}")
        body = conversation.body[0]
        for run in runs:
            if bytes(run.data) != body[run.offset:run.end]:
                bench.error(f"{conversation.name}: bytes at {run.offset}..{run.end} differ "
                            f"from those sent")
        if streams[0].closed is None:
            bench.known_error("sweep_abort", f"{conversation.name}: deleted by the sweep, its "
                                             f"stream did not end with abort")
    for problem in (bench.lanes[0].errors + bench.lanes[1].errors + bench.shadow.errors
                    + bench.drams[0].errors + bench.drams[1].errors):
        bench.error(problem)

    # no block leaked
    deleted = await bench.read_counter("flows_deleted")
    created = await bench.read_counter("flows_created")
    if deleted != created or created != len(conversations):
        bench.error(f"{created} flows created, {deleted} deleted, {len(conversations)} sent")
    await check_pool_whole(bench, "after every flow was swept")
    refused = sum(1 for _, reason, _, _, _ in bench.seen_pt if reason == L.REASON_NO_BUFFER)
    requests = await bench.counter(STAT_PRESSURE_FLUSHES)
    flushes = sum(1 for event in await bench.pop_events() if event[0] == L.EVENT_PRESSURE_FLUSH)
    holes = Counter(reason for item, reason, _, _, _ in bench.seen_pt
                    if bench.spans.get(id(item), (None,))[0] == 0 and item.note == "race")
    cocotb.log.info(f"stores refused for want of buffer: {refused}, pressure flush requests "
                    f"{requests} and events {flushes}, reasons of the in-order packets: "
                    f"{dict(holes)}")
    if not flushes:
        bench.error("no EVENT_PRESSURE_FLUSH, so no eviction raced an in-order packet")
    B.KNOWN.update(bench.known)
    if bench.errors:
        raise AssertionError(f"{len(bench.errors)} errors, first: " + "; ".join(bench.errors[:8]))


@cocotb.test()
async def age_eviction_race_abort(dut):
    B.check_known("sweep_abort")


# abort beats after a valid RST and after expiry on access

@cocotb.test()
async def age_abort_beats(dut):
    bench = await setup(dut, SEED + 56, "age_abort_beats", known=("rst_abort", "expiry_abort"))
    timeout = 150
    await bench.bring_up(tick_cycles=64, handles=64, timeouts={"idle_timeout": timeout})
    rng = bench.rng
    reset = [conversation_at(rng, f"rst{index}", index) for index in range(4)]
    idle = [conversation_at(rng, f"stale{index}", index) for index in range(24)]
    scripts = [talk(rng, conversation) + [conversation.rst(index & 1)]
               for index, conversation in enumerate(reset)]
    scripts += [talk(rng, conversation) for conversation in idle]
    await bench.run(scripts)
    await bench.quiesce()
    await bench.wait_ticks(timeout + 4)

    # the next packet of an expired flow deletes it, and then finds nothing
    await bench.run(unknown_after(idle))
    await bench.quiesce()

    # 4 reset flows keep their handles, so 40 new flows fit only with the 24 handles back
    new = [conversation_at(rng, f"after{index}", index) for index in range(40)]
    await bench.run([talk(rng, conversation) for conversation in new])
    await bench.finish()


@cocotb.test()
async def age_abort_beats_abort(dut):
    B.check_known("rst_abort")
    B.check_known("expiry_abort")


# ways of deleted flows

# the close timeout ends reset flows within 200 cycles at 16 cycles a tick, the others stay
DELETION_TIMEOUTS = {"idle_timeout": 300000, "half_open_timeout": 300000, "close_timeout": 4}


async def answered(bench, label, limit=10000):
    if not await bench.wait_verdicts(limit):
        bench.error(f"{label}: no verdict within {limit:,} cycles")
        raise AssertionError("; ".join(bench.errors[:8]))


def check_reasons(bench, items, wanted, label):
    reasons = [item.outcome.reason for item in items]
    if reasons != wanted:
        bench.error(f"{label}: the model gives reasons {reasons}, the case needs {wanted}")


async def delete_by_reset(bench, conversations):
    """A valid RST for each flow, then an ACK once the close timeout has passed."""
    resets = [conversation.rst(0) for conversation in conversations]
    await bench.run([[item] for item in resets])
    await answered(bench, "the RSTs")
    await ClockCycles(bench.dut.clk, 200)
    acks = [conversation.ack(0) for conversation in conversations]
    await bench.run([[item] for item in acks])
    await answered(bench, "the ACKs after the close timeout")
    check_reasons(bench, acks, [L.REASON_NO_FLOW] * len(acks), "ACKs of reset flows")


async def restore_timeouts(bench):
    await bench.write(B.CLOSE_TIMEOUT, 300000)
    bench.model.configure(close_timeout=300000)


def table_records(bench, buckets):
    """Keys of the valid records that the DRAM image holds in the buckets, by bucket and way."""
    records = {}
    for bucket in buckets:
        for way in range(4):
            word = bench.memory.line(B.REGION_BASE + 256 * bucket + 64 * way)
            fields = L.flow_record_t.unpack(word)["fields"]
            if fields["valid"]:
                records[(bucket, way)] = L.flow_key_t.pack(fields["key"])
    return records


async def check_ways(bench, buckets, label, new=()):
    """Every way of the buckets holds a live flow in DRAM, and the stash holds the rest."""
    hasher = bench.model.table.hasher
    live = {L.flow_key_t.pack(flow.fields["key"]) for flow in bench.model.flows.values()}
    placed = set()
    for (bucket, way), key in sorted(table_records(bench, buckets).items()):
        where = f"{label}: bucket {bucket} way {way}"
        if key not in live:
            bench.error(f"{where} holds a valid record of a deleted flow in DRAM")
        elif key in placed:
            bench.error(f"{where} holds a second record of one flow")
        elif bucket not in hasher(key)[:2]:
            bench.error(f"{where} holds a flow of buckets {hasher(key)[:2]}")
        else:
            placed.add(key)
    ways = 4 * len(buckets)
    if len(placed) != ways:
        bench.error(f"{label}: {len(placed)} live flows in the {ways} ways in DRAM")
    created = {L.flow_key_t.pack(item.outcome.desc["key"]) for item in new}
    cocotb.log.info(f"{label}: {len(placed & created)} of the {len(created)} new flows in ways")
    occupancy = await bench.read_counter("stash_occupancy")
    if occupancy != len(live) - len(placed):
        bench.error(f"{label}: STAT_STASH_OCCUPANCY {occupancy} with {len(live)} live flows and "
                    f"{len(placed)} of them in ways")
    return occupancy


@cocotb.test()
async def age_deleted_ways(dut):
    # zero hash keys put every flow in buckets 0 and 1, so flows 9 to 72 go to the stash
    bench = await setup(dut, SEED + 60, "age_deleted_ways")
    await bench.bring_up(handles=128, tick_cycles=16, timeouts=dict(DELETION_TIMEOUTS),
                         hash_keys=(0, 0, 0), table=True)
    bench.dram_quiet = False
    rng = bench.rng
    table = bench.model.table
    old = [Conversation(rng, f"old{number}", client_port=(number >> 3) & 1,
                        server_port=(number >> 3) & 1) for number in range(72)]
    syns = []
    for group in range(9):
        items = [conversation.syn() for conversation in old[8 * group:8 * group + 8]]
        await bench.run([[item] for item in items])
        await answered(bench, f"SYN group {group}")
        syns += items
    check_reasons(bench, syns, [L.REASON_NONE] * 72, "the first 72 SYNs")
    occupancy = await bench.read_counter("stash_occupancy")
    if occupancy != 64 or table.stash_used() != 64:
        bench.error(f"STAT_STASH_OCCUPANCY {occupancy} after 72 flows, the model holds "
                    f"{table.stash_used()} and the case needs 64")

    # four flows of the first group hold ways
    deleted = old[:4]
    homes = [table.home.get(L.flow_key_t.pack(item.outcome.desc["key"])) for item in syns[:4]]
    if any(home == ("stash",) for home in homes):
        bench.error(f"the model places the first four flows in {homes}, the case needs ways")
    await delete_by_reset(bench, deleted)
    seen = await bench.read_counter("flows_deleted")
    if seen != 4:
        bench.error(f"STAT_FLOWS_DELETED {seen} after four reset flows expired")
    await restore_timeouts(bench)
    await ClockCycles(dut.clk, 1000)

    # four new keys find the freed ways, or the stash records the engine moved left room
    new = [Conversation(rng, f"new{number}", client_port=number & 1, server_port=number & 1)
           for number in range(4)]
    items = [conversation.syn() for conversation in new]
    await bench.run([[item] for item in items])
    await answered(bench, "the new SYNs")
    check_reasons(bench, items, [L.REASON_NONE] * 4, "the new SYNs")
    await ClockCycles(dut.clk, 3000)
    occupancy = await check_ways(bench, (0, 1), "after four new flows", items)
    if occupancy != 64:
        bench.error(f"STAT_STASH_OCCUPANCY {occupancy} after four new flows, expected 64")

    # each new flow is found again
    await bench.run([[conversation.syn_ack()] for conversation in new])
    await bench.finish()


@cocotb.test()
async def age_deleted_ways_three_buckets(dut):
    # every key has two of three buckets, so 28 flows fill the 12 ways and 16 stash slots
    bench = await setup(dut, SEED + 61, "age_deleted_ways_three_buckets")
    await bench.bring_up(handles=128, tick_cycles=16, timeouts=dict(DELETION_TIMEOUTS),
                         table=True)
    bench.dram_quiet = False
    rng = bench.rng
    table = bench.model.table
    buckets = rng.sample(range(1024), 3)

    def keyed(name, number):
        pair = (buckets[number % 3], buckets[(number + 1) % 3])
        client, server = endpoints_in_buckets(bench, rng, *pair)
        return Conversation(rng, name, client=client, server=server, client_port=number & 1,
                            server_port=number & 1)

    old = [keyed(f"old{number}", number) for number in range(28)]
    for conversation in old:
        item = conversation.syn()
        await bench.run([[item]])
        await answered(bench, conversation.name)
        check_reasons(bench, [item], [L.REASON_NONE], conversation.name)
    if table.stash_used() != 16:
        bench.error(f"the model holds {table.stash_used()} flows in the stash, the case needs 16")

    # six flows in ways, two of each bucket, and eight in the stash
    await delete_by_reset(bench, old[:6] + old[12:20])
    seen = await bench.read_counter("flows_deleted")
    if seen != 14:
        bench.error(f"STAT_FLOWS_DELETED {seen} after 14 reset flows expired")
    await restore_timeouts(bench)
    await ClockCycles(dut.clk, 1000)

    # 26 live flows leave 14 in the stash once the 12 ways are full again
    new = [keyed(f"new{number}", number) for number in range(12)]
    items = []
    for conversation in new:
        items.append(conversation.syn())
        await bench.run([items[-1:]])
        await answered(bench, conversation.name)
    check_reasons(bench, items, [L.REASON_NONE] * 12, "the new SYNs")
    await ClockCycles(dut.clk, 5000)
    occupancy = await check_ways(bench, buckets, "after 12 new flows", items)
    if occupancy != 14:
        bench.error(f"STAT_STASH_OCCUPANCY {occupancy} after 12 new flows, expected 14")

    await bench.run([[conversation.syn_ack()] for conversation in new])
    await bench.finish()


# packets refused beyond a held fin

HELD_FIN = 400
BEYOND = 420


async def beyond_held_fin(bench, conversation, port, extra=()):
    """A FIN without payload held at 400, then 30 bytes at 420 every 640 cycles for 7,680
    cycles, the first 320 cycles after the FIN so that no packet falls on a timeout boundary."""
    rng = bench.rng
    start = bench.cycle
    fin = conversation.at(0, HELD_FIN, b"", "held fin", flags="FA")
    beyond = [conversation.at(0, BEYOND, rng.randbytes(30), "beyond the fin", port=port)
              for _ in range(12)]
    schedule = [(start, fin)] + [(start + 320 + 640 * number, item)
                                 for number, item in enumerate(beyond)]
    schedule += [(start + delay, item) for delay, item in extra]
    await send_at(bench, schedule)
    await bench.quiesce()
    return fin, beyond


@cocotb.test()
async def age_refused_after_fin(dut):
    bench = await setup(dut, SEED + 62, "age_refused_after_fin")
    timeout = 40
    await bench.bring_up(tick_cycles=64,
                         timeouts={"idle_timeout": timeout, "half_open_timeout": timeout,
                                   "close_timeout": timeout})
    conversation = Conversation(bench.rng, "held_fin", client_port=0, server_port=0)
    conversation.clean = False
    await bench.run([conversation.handshake() + [conversation.data(0, 100)]])
    await bench.quiesce()

    # the fifth packet comes 45 ticks after the fin, the last packet that was not refused
    fin, beyond = await beyond_held_fin(bench, conversation, 0)
    check_reasons(bench, [fin], [L.REASON_NONE], "the held FIN")
    check_reasons(bench, beyond, [L.REASON_OUT_OF_WINDOW] * 4 + [L.REASON_NO_FLOW] * 8,
                  "the packets beyond the FIN")
    await bench.finish()


@cocotb.test()
async def age_refused_after_fin_lane(dut):
    bench = await setup(dut, SEED + 63, "age_refused_after_fin_lane")
    timeout = 40
    await bench.bring_up(tick_cycles=64,
                         timeouts={"idle_timeout": timeout, "half_open_timeout": timeout,
                                   "close_timeout": timeout})
    conversation = Conversation(bench.rng, "held_fin_lane", client_port=0, server_port=0)
    conversation.clean = False
    await bench.run([conversation.handshake()])
    await bench.quiesce()

    # Direction 0 carries no payload before the refused packets, which arrive on port 1. The
    # 100 bytes in order on port 0 at 20 ticks then bind lane 0 and are cut through, and the
    # seventh refused packet comes 45 ticks after them.
    first = conversation.at(0, 0, conversation.payload(100), "first payload")
    fin, beyond = await beyond_held_fin(bench, conversation, 1, [(1280, first)])
    check_reasons(bench, [fin, first], [L.REASON_NONE] * 2, "the held FIN and the first payload")
    check_reasons(bench, beyond, [L.REASON_OUT_OF_WINDOW] * 6 + [L.REASON_NO_FLOW] * 6,
                  "the packets beyond the FIN")
    stream = bench.model.all_flows[0].sides[0].stream
    if stream is None or stream.lane != 0:
        bench.error(f"the model delivers direction 0 on {stream and stream.lane}, the case "
                    f"needs lane 0")
    await bench.finish()


# stores that cro_seg answers as old or refuses for a held fin

QUIET_TIMEOUTS = {"idle_timeout": 40, "half_open_timeout": 40, "close_timeout": 40}


async def refused_then_ack(bench, conversation, accepted, refused):
    """The accepted packets at once, the refused one 20 ticks later and an ACK of direction 0
    50 ticks after the accepted ones, so both sit 10 ticks from a timeout boundary."""
    start = bench.cycle
    ack = conversation.ack(0)
    schedule = [(start, item) for item in accepted]
    schedule += [(start + 20 * bench.tick_cycles, refused), (start + 50 * bench.tick_cycles, ack)]
    await send_at(bench, schedule)
    await bench.quiesce()
    return ack


@cocotb.test()
async def age_old_after_quota_flush(dut):
    bench = await setup(dut, SEED + 64, "age_old_after_quota_flush")
    await bench.bring_up(tick_cycles=64, timeouts=dict(QUIET_TIMEOUTS))
    await bench.set_quota(8)
    conversation = Conversation(bench.rng, "old_after_flush", client_port=0, server_port=0)
    conversation.clean = False
    body = conversation.payload(4024)
    await bench.run([conversation.handshake()])
    await bench.quiesce()

    # Two segments of four blocks fill the quota. The packet in the hole between them needs a
    # fifth block, so its flush moves the in-order point to 4,024 and leaves it old.
    segments = [conversation.at(0, start, body[start:start + 1024], "segment")
                for start in (1000, 3000)]
    old = conversation.at(0, 2200, body[2200:2300], "in the hole")
    ack = await refused_then_ack(bench, conversation, segments, old)
    check_reasons(bench, segments + [old, ack],
                  [L.REASON_NONE] * 2 + [L.REASON_OLD_DATA, L.REASON_NO_FLOW],
                  "the segments, the old packet and the ACK")
    flushes = [event for event in bench.model.events if event.kind == L.EVENT_QUOTA_FLUSH]
    if len(flushes) != 1:
        bench.error(f"the model raises {len(flushes)} quota flushes, the case needs one")
    await bench.finish()


@cocotb.test()
async def age_fin_below_held_fin(dut):
    bench = await setup(dut, SEED + 65, "age_fin_below_held_fin")
    await bench.bring_up(tick_cycles=64, timeouts=dict(QUIET_TIMEOUTS))
    conversation = Conversation(bench.rng, "fin_below", client_port=0, server_port=0)
    conversation.clean = False
    await bench.run([conversation.handshake() + [conversation.data(0, 100)]])
    await bench.quiesce()

    # a FIN at 230 would end the stream before the one held at 400
    fin = conversation.at(0, HELD_FIN, b"", "held fin", flags="FA")
    below = conversation.at(0, 200, conversation.payload(30), "fin below", flags="FPA")
    ack = await refused_then_ack(bench, conversation, [fin], below)
    check_reasons(bench, [fin, below, ack],
                  [L.REASON_NONE, L.REASON_OUT_OF_WINDOW, L.REASON_NO_FLOW],
                  "the held FIN, the FIN below it and the ACK")
    await bench.finish()
