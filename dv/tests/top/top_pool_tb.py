import os
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamFrame

from cro_model import layout as L
from cro_model.aging import check_choice, largest_first, pressure_flush
from cro_model.invariants import observed_runs
from cro_model.top_model import FULL_DESIGN

import top_bench as B
from top_age_tb import AGING, INT_PRESSURE, STAT_PRESSURE_FLUSHES, AgingBench, conversation_at
from top_traffic import MASK32, Conversation

# CRO_STIMULUS_SEED changes the traffic and keeps the initial state of CRO_SEED
SEED = int(os.environ.get("CRO_STIMULUS_SEED", os.environ.get("CRO_SEED", "12345")))
MEASURE = os.environ.get("CRO_MEASURE", "0") == "1"
STATUS_PRESSURE = 8
EMPTY_EVENTS = (L.EVENT_POOL_EMPTY, L.EVENT_SEG_ARRAYS_EMPTY)

B.KNOWN_CAUSES.setdefault("sweep", "sweep_abort")

# every ready and valid output, low in reset and in the two cycles after
HANDSHAKE_OUTPUTS = (
    [f"s{port}_rx_tready" for port in (0, 1)] + [f"m{port}_pt_tvalid" for port in (0, 1)]
    + [f"m{lane}_scan_tvalid" for lane in (0, 1)] + [f"s{lane}_ctx_tready" for lane in (0, 1)]
    + [f"m{port}_axi_{name}" for port in (0, 1)
       for name in ("awvalid", "wvalid", "bready", "arvalid", "rready")]
    + [f"s_csr_{name}" for name in ("awready", "wready", "bvalid", "arready", "rvalid")])


class StaleReads:
    """Lines written before a reset and read after it before being written again."""

    def __init__(self):
        self.written = set()
        self.stale = set()
        self.errors = []
        self.resets = 0

    def reset(self):
        self.stale |= self.written
        self.written = set()
        self.resets += 1

    def write(self, cycle, addr, beats):
        for index, (_, strb, _) in enumerate(beats):
            if strb:
                line = addr + 64 * index
                self.written.add(line)
                self.stale.discard(line)

    def read(self, cycle, addr, length):
        for index in range(length + 1):
            line = addr + 64 * index
            if line in self.stale and len(self.errors) < 20:
                self.errors.append(f"read of {line:#x} at cycle {cycle}, written before reset "
                                   f"{self.resets} and not since")


class PoolBench(AgingBench):
    """Frames whose outcome depends on a race with a flush are sent without a prediction and
    given to the model once their pass-through frame shows which way the race went."""

    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        self.stale = StaleReads()
        for dram in self.drams:
            dram.observers.append(self.stale)

    def _reset_tracking(self):
        super()._reset_tracking()
        self.deferred = []

    def send_deferred(self, item):
        entry = {"item": item, "now": self.now(), "seen": None}
        item.outcome = None
        item.index = self.sent_per_port[item.port]
        self.sent_per_port[item.port] += 1
        self.deferred.append(entry)
        self.pcap.append(item.data)
        self.sources[item.port].send_nowait(AxiStreamFrame(item.data,
                                                           tuser=int(item.mac_error)))
        return entry

    def _pt_frame(self, port, data, word):
        for entry in self.deferred:
            item = entry["item"]
            if entry["seen"] is None and item.port == port and item.data == data:
                self.pt_frames += 1
                entry["seen"] = L.pt_user_t.unpack(word)
                return
        super()._pt_frame(port, data, word)

    def pending_pt(self):
        return super().pending_pt() + sum(1 for entry in self.deferred if entry["seen"] is None)

    def resolve(self, entry):
        """Hands a deferred frame to the model with the outcome the block chose."""
        item = entry["item"]
        seen = entry["seen"]
        if seen is None:
            self.error(f"{item}: never left on pass-through")
            return None
        self.model.decision = "refuse" if seen["reason"] == L.REASON_NO_BUFFER else "grant"
        try:
            outcome = self.model.receive(item.port, item.data, item.mac_error, entry["now"])
        finally:
            self.model.decision = None
        item.outcome = outcome
        self.items.append(item)
        where = f"pt{item.port} {item}"
        if seen["reason"] != outcome.reason:
            self.error(f"{where}: reason {seen['reason']}, the model gives {outcome.reason} "
                       f"for that order")
        if seen["flow_valid"] != outcome.flow_valid:
            self.error(f"{where}: flow_valid {seen['flow_valid']}, expected "
                       f"{outcome.flow_valid}")
        elif outcome.flow is not None:
            if seen["dir"] != outcome.dir:
                self.error(f"{where}: dir {seen['dir']}, expected {outcome.dir}")
            flow_id = (seen["flow_id"]["gen"] << 22) | seen["flow_id"]["handle"]
            self._bind(outcome.flow, flow_id, where)
        return outcome

    def resolve_all(self):
        # granted stores first, so that refusals meet the resources as the block left them
        entries = sorted(self.deferred, key=lambda entry: (
            entry["seen"] is not None and entry["seen"]["reason"] == L.REASON_NO_BUFFER,
            entry["item"].index))
        refused = []
        for entry in entries:
            outcome = self.resolve(entry)
            if outcome is not None and outcome.reason == L.REASON_NO_BUFFER:
                refused.append(outcome)
        self.deferred = []
        return refused

    # pressure flushes

    def choose(self, events, choice_known=True):
        """Applies the flushes that the events report, each direction once, and holds the
        choice against the largest-first rule."""
        candidates = [(flow, index) for _, flow, index in largest_first(self.model)]
        cocotb.log.info(f"pressure flush events in order: "
                        f"{[event[1:] for event in events if event[0] == L.EVENT_PRESSURE_FLUSH]}")
        chosen = []
        flushed = set()
        for event in events:
            if event[0] != L.EVENT_PRESSURE_FLUSH:
                continue
            if (event[1], event[2]) in flushed:
                self.known_error("double_flush", f"EVENT_PRESSURE_FLUSH again for flow "
                                                 f"{event[1]:#x} dir {event[2]}: {event[3:]}")
                continue
            flushed.add((event[1], event[2]))
            match = [(flow, index) for flow, index in candidates
                     if self.binding.get(flow.number) == event[1] and index == event[2]]
            if not match:
                self.error(f"EVENT_PRESSURE_FLUSH for flow {event[1]:#x} dir {event[2]}, "
                           f"which holds no blocks")
                continue
            chosen.append(match[0])
        for text in check_choice(self.model, chosen, 0):
            if choice_known:
                self.known_error("flush_choice", text)
            else:
                self.error(text)
        for flow, index in chosen:
            pressure_flush(self.model, flow, index)
        return chosen, flushed

    def compare_events(self, seen, tolerate=None, refused=()):
        """Events against the model's. A run-out event is raised once per run-out, and the
        order of racing stores is not known, so each one seen must name a refused store."""
        first = [event for event in seen if event[0] == L.EVENT_PRESSURE_FLUSH]
        repeats = Counter()
        once = set()
        for event in first:
            if (event[1], event[2]) in once:
                repeats[event] += 1
            once.add((event[1], event[2]))
        seen = Counter(seen) - repeats
        expected = Counter()
        for event in self.model.events:
            flow_id = 0 if event.flow is None else self.binding.get(event.flow.number, -1)
            expected[(event.kind, flow_id, event.dir, event.seq, event.detail)] += 1
        self.model.events = []
        if refused:
            names = {(self.binding.get(outcome.flow.number, -1), outcome.dir,
                      outcome.desc["seq"]) for outcome in refused}
            if not any(event[0] in EMPTY_EVENTS for event in seen):
                self.error(f"{len(refused)} stores refused and no run-out event raised")
            for counter in (seen, expected):
                for event in [event for event in counter if event[0] in EMPTY_EVENTS]:
                    if counter is seen and (event[1], event[2], event[3]) not in names:
                        self.error(f"run-out event kind {event[0]} for flow {event[1]:#x} "
                                   f"dir {event[2]} seq {event[3]:#x}, no refused store")
                    del counter[event]
        missing = expected - seen
        extra = seen - expected
        if tolerate:
            for want in list(missing.elements()):
                for got in list(extra.elements()):
                    if tolerate(got, want):
                        missing[want] -= 1
                        extra[got] -= 1
                        break
            missing += Counter()
            extra += Counter()
        for event, count in missing.items():
            self.error(f"event missing: kind {event[0]} flow {event[1]:#x} dir {event[2]} "
                       f"seq {event[3]:#x} detail {event[4]:#x} (x{count})")
        for event, count in extra.items():
            self.error(f"event not expected: kind {event[0]} flow {event[1]:#x} dir {event[2]} "
                       f"seq {event[3]:#x} detail {event[4]:#x} (x{count})")

    async def pressure_clear(self, label):
        status = await self.read(B.STATUS)
        if status & STATUS_PRESSURE:
            free = [await self.read_counter(name)
                    for name in ("free_blocks", "free_nodes", "free_seg_arrays")]
            self.error(f"{label}: STATUS.PRESSURE still set at quiescence, free blocks, nodes "
                       f"and arrays {free}")
        await self.write(B.INT_CLEAR, INT_PRESSURE)

    async def no_pressure_yet(self, what):
        if await self.read(B.INT_STATUS) & INT_PRESSURE:
            free = [await self.read_counter(name)
                    for name in ("free_blocks", "free_nodes", "free_seg_arrays")]
            self.error(f"INT_STATUS.PRESSURE set before {what}, free blocks, nodes and arrays "
                       f"{free}")

    async def flush_requests(self):
        return await self.counter(STAT_PRESSURE_FLUSHES)

    def check_archive(self):
        # a flush or deletion the model did not see may have delivered buffered bytes
        for model, lane_streams, binding in self.archive:
            for flow in model.all_flows:
                flow_id = binding.get(flow.number)
                for index in (0, 1):
                    seen = [streams.get((flow_id, index)) for streams in lane_streams]
                    seen = [stream for stream in seen if stream is not None]
                    if flow_id is None or not seen:
                        continue
                    stream = flow.sides[index].stream
                    held = flow.sides[index].array.byte_map()
                    for run in observed_runs(seen[0].runs):
                        for position in range(run.offset, run.end, 97):
                            expected = stream.byte_at(position) if stream else None
                            if expected is None:
                                expected = held.get(position)
                            if expected != run.data[position - run.offset]:
                                self.error(f"before reset, {flow} dir {index}: byte {position} "
                                           f"is neither delivered nor buffered in the model")
                                break

    def finish_checks(self):
        for text in self.stale.errors:
            self.known_error("stale_read", text)
        self.stale.errors = []


async def setup(dut, seed, name, features=AGING, **options):
    options.setdefault("scan_ready", 0.85)
    options.setdefault("dram_ready", 0.85)
    bench = PoolBench(dut, seed=seed, features=features, name=name, **options)
    await bench.start()
    return bench


def segment_pieces(conversation, body, start, end, size=1024, note="held"):
    return [conversation.at(0, low, body[low:min(low + size, end)], note)
            for low in range(start, end, size)]


async def wait_for_tlast(bench, port, count):
    while len(bench.rx_last[port]) <= count:
        await RisingEdge(bench.dut.clk)
    return bench.rx_last[port][count]


async def watch_irq(bench):
    while not int(bench.dut.irq.value):
        await RisingEdge(bench.dut.clk)
    return bench.cycle


# pool exhaustion while a pressure flush races the flow's own in-order packet

HOLE = 512
FIRST_BLOCKS = 64
SPLIT = 512
# the flush takes the lookup about 40 cycles after the last store's last beat
DELAYS = (0, 0, 24, 24, 32, 32, 38, 38, 44, 44, 120, 120)
MEASURED_DELAYS = tuple(delay for delay in range(0, 64, 2) for _ in (0, 1))


async def race_trial(bench, trial, delay, other_port, orders):
    rng = bench.rng
    lane = (trial // 2) % 2
    conversation = Conversation(rng, f"race{trial}", ipv6=bool(trial & 4), client_port=lane,
                                server_port=lane)
    conversation.clean = False
    await bench.run([conversation.handshake() + [conversation.ack(1)]])
    await bench.quiesce()

    # one direction takes the whole pool in two segments behind a hole at the in-order point
    pool = bench.model.cfg["pool_blocks"]
    first_end = HOLE + 256 * FIRST_BLOCKS
    second = first_end + SPLIT
    body = conversation.payload(second + 256 * (pool - FIRST_BLOCKS))
    pieces = (segment_pieces(conversation, body, HOLE, first_end)
              + segment_pieces(conversation, body, second, len(body)))
    crossing = pieces.pop()
    await bench.run([pieces])
    await bench.quiesce()
    free = await bench.read_counter("free_blocks")
    if free != 4:
        bench.error(f"trial {trial}: {free} free blocks before the last store, expected 4")
    await bench.no_pressure_yet(f"trial {trial}'s last store")

    # the last block taken raises pressure, and the packet that fills the hole follows
    count = len(bench.rx_last[lane])
    irq = cocotb.start_soon(watch_irq(bench))
    bench.send(crossing)
    accepted = await wait_for_tlast(bench, lane, count)
    await ClockCycles(bench.dut.clk, delay)
    port = lane ^ 1 if other_port else lane
    entry = bench.send_deferred(conversation.at(0, 0, body[:HOLE], "race", port=port))
    sent = bench.cycle
    await bench.quiesce()
    if irq.done():
        timing = f"sent {sent - irq.result()} cycles after irq rose"
    else:
        irq.cancel()
        timing = "irq never rose"
        bench.error(f"trial {trial}: irq never rose for INT_STATUS.PRESSURE")

    # the in-order point before the flush tells the order, and so does the packet's reason
    events = await bench.pop_events()
    seen = entry["seen"]
    flush_first = seen is not None and seen["reason"] == L.REASON_OLD_DATA
    if flush_first:
        bench.choose(events)
        outcome = bench.resolve(entry)
    else:
        outcome = bench.resolve(entry)
        bench.choose(events)
    refused = outcome is not None and outcome.reason == L.REASON_NO_BUFFER
    order = "flush first" if flush_first else ("packet refused first" if refused
                                               else "packet first")
    orders[order] += 1
    cocotb.log.info(f"trial {trial}: packet {sent - accepted} cycles after the last store on "
                    f"port {port}, {timing}, {order}")

    def tolerate(got, want):
        # the tracked count lies between the count after the packet and the whole pool
        if got[:4] != want[:4] or want[0] != L.EVENT_PRESSURE_FLUSH:
            return False
        return want[4] <= got[4] <= pool

    bench.compare_events(events, tolerate)
    if not any(event[0] == L.EVENT_PRESSURE_FLUSH for event in events):
        bench.error(f"trial {trial}: no EVENT_PRESSURE_FLUSH after the pool ran out")
    errors = len(bench.errors)
    await bench.check_gauges()
    await bench.pressure_clear(f"trial {trial}")
    bench.check_arrays()
    return len(bench.errors) == errors


@cocotb.test()
async def pool_race(dut):
    bench = await setup(dut, SEED + 60, "pool_race", known=("double_flush", "flush_choice"))
    delays = MEASURED_DELAYS if MEASURE else DELAYS
    await bench.bring_up(pool=256)
    await bench.write(B.LOW_WATERMARK, 1)
    await bench.write(B.HIGH_WATERMARK, 64)
    await bench.set_quota(961)
    await bench.write(B.INT_MASK, 0xF & ~INT_PRESSURE)
    orders = Counter()
    for trial, delay in enumerate(delays):
        # a trial that leaves the pool short would make every later one fail the same way
        if not await race_trial(bench, trial, delay, trial % 2, orders):
            bench.error(f"trial {trial} left blocks, nodes or arrays held, the later trials "
                        f"are not run")
            break
    cocotb.log.info(f"race outcomes: {dict(orders)}")
    if not orders["flush first"]:
        bench.error("the flush never won its race with the in-order packet")
    if not orders["packet first"] + orders["packet refused first"]:
        bench.error("the in-order packet never won its race with the flush")
    bench.finish_checks()
    await bench.finish()


@cocotb.test()
async def pool_race_flush(dut):
    B.check_known("double_flush")
    B.check_known("flush_choice")


# segment arrays and index nodes run out with pressure flushes running

async def exhaust(bench, holders, late, crossing_label):
    """Stores the holders, then the crossing store and the late stores back to back. All of
    the last ones race the flushes that the crossing store starts."""
    await bench.run(holders)
    await bench.quiesce()
    await bench.no_pressure_yet(crossing_label)
    for item in late:
        bench.send_deferred(item)
    await bench.quiesce()
    refused = bench.resolve_all()
    events = await bench.pop_events()
    chosen, _ = bench.choose(events)
    bench.compare_events(events, refused=refused)
    requests = await bench.flush_requests()
    if not chosen:
        bench.error(f"no EVENT_PRESSURE_FLUSH after {crossing_label}")
    if requests < len(chosen):
        bench.error(f"STAT_PRESSURE_FLUSHES {requests}, {len(chosen)} directions flushed")
    if not refused:
        bench.error(f"no store was refused after {crossing_label}, so nothing ran out")
    cocotb.log.info(f"{len(refused)} of {len(late)} racing stores refused, {len(chosen)} "
                    f"directions flushed, {requests} flush requests")
    await bench.check_gauges()
    await bench.pressure_clear(crossing_label)
    return refused


async def fill_holes(bench, conversations):
    await bench.run([[conversation.at(0, 0, conversation.body[0][:100], "fill")]
                     for conversation in conversations])


@cocotb.test()
async def pool_arrays(dut):
    bench = await setup(dut, SEED + 61, "pool_arrays", known=("double_flush", "flush_choice"))
    # 16 arrays: pressure below one free and release above two
    await bench.bring_up(seg_log2=4)
    rng = bench.rng
    conversations = [conversation_at(rng, f"arr{index}", index, client_port=index & 1,
                                     server_port=index & 1) for index in range(22)]
    await bench.run([conversation.handshake() for conversation in conversations])
    await bench.quiesce()
    for conversation in conversations:
        conversation.body = [conversation.payload(300), b""]
    stores = [[conversation.at(0, 100, conversation.body[0][100:], "held")]
              for conversation in conversations]

    # the 16th array taken raises pressure, six more directions need one
    await exhaust(bench, stores[:15], [store[0] for store in stores[15:]],
                  "the last segment array was taken")
    await fill_holes(bench, conversations)
    bench.finish_checks()
    await bench.finish()


@cocotb.test()
async def pool_arrays_flush(dut):
    B.check_known("double_flush")
    B.check_known("flush_choice")


@cocotb.test()
async def pool_nodes(dut):
    bench = await setup(dut, SEED + 62, "pool_nodes", known=("double_flush", "flush_choice"))
    # 64 index nodes: pressure below 4 free and release above 8, two nodes per segment here
    await bench.bring_up(nodes=64)
    rng = bench.rng
    conversations = [conversation_at(rng, f"node{index}", index, client_port=index & 1,
                                     server_port=index & 1) for index in range(9)]
    await bench.run([conversation.handshake() for conversation in conversations])
    await bench.quiesce()
    for conversation in conversations:
        conversation.body = [conversation.payload(8000), b""]
    holders = []
    for index, conversation in enumerate(conversations[:4]):
        count = 8 if index < 3 else 6
        holders.append([conversation.at(0, 1000 * position + 100,
                                        conversation.body[0][1000 * position + 100:
                                                             1000 * position + 300], "held")
                        for position in range(count)])

    # 60 nodes held, the 31st segment raises pressure, four more directions need two each
    late = [conversation.at(0, 100, conversation.body[0][100:300], "late")
            for conversation in conversations[4:]]
    await exhaust(bench, holders, late, "index nodes fell below their low mark")
    await fill_holes(bench, conversations)
    bench.finish_checks()
    await bench.finish()


@cocotb.test()
async def pool_nodes_flush(dut):
    B.check_known("double_flush")
    B.check_known("flush_choice")


# a tracked direction whose flow was deleted and whose key a newer flow now holds

STALE_KNOWN = ("expiry_abort", "double_flush", "flush_choice")


@cocotb.test()
async def pool_stale_key(dut):
    bench = await setup(dut, SEED + 63, "pool_stale_key", known=STALE_KNOWN)
    timeout = 20
    await bench.bring_up(pool=256, tick_cycles=64, timeouts={"idle_timeout": timeout})
    await bench.write(B.LOW_WATERMARK, 54)
    await bench.write(B.HIGH_WATERMARK, 200)
    rng = bench.rng

    # 80 blocks tracked for the old flow, which then expires
    old = Conversation(rng, "old", client_port=0, server_port=0)
    old.clean = False
    body = old.payload(100 + 80 * 256)
    await bench.run([old.handshake() + segment_pieces(old, body, 100, len(body))])
    await bench.quiesce()
    await bench.wait_ticks(timeout + 4)

    # the scanner holds the old flow's flush at its deletion, so its blocks stay reported
    ready = [lane.ready_rate for lane in bench.lanes]
    for lane in bench.lanes:
        lane.ready_rate = 0.0

    # the same key again: its syn deletes the old flow, and the new one holds 4 blocks
    new = Conversation(rng, "new", client=old.endpoints[0], server=old.endpoints[1],
                       client_port=0, server_port=0)
    new.clean = False
    body = new.payload(100 + 1024)
    await bench.run([new.handshake() + segment_pieces(new, body, 100, len(body))])
    await ClockCycles(dut.clk, 600)
    newer = bench.items[-1].outcome.flow

    # three larger directions, the last store of which raises pressure while the old flow's
    # 80 blocks are still held
    others = [conversation_at(rng, f"large{index}", index, client_port=index & 1,
                              server_port=index & 1) for index in range(3)]
    scripts = []
    for conversation in others:
        conversation.clean = False
        body = conversation.payload(100 + 40 * 256)
        scripts.append(conversation.handshake() + segment_pieces(conversation, body, 100,
                                                                 len(body)))
    await bench.run(scripts)
    await ClockCycles(dut.clk, 2000)
    for lane, rate in zip(bench.lanes, ready):
        lane.ready_rate = rate
    await bench.quiesce()

    events = await bench.pop_events()
    flow_id = bench.binding.get(newer.number)
    for event in events:
        if event[0] == L.EVENT_PRESSURE_FLUSH and event[1] == flow_id and event[4] != 4:
            bench.error(f"the newer flow {flow_id:#x} was flushed for a count of {event[4]} "
                        f"blocks, which only the deleted flow held (seq {event[3]:#x})")
    bench.choose(events)
    bench.compare_events(events)
    await bench.check_gauges()
    await bench.pressure_clear("the crossing store")
    bench.finish_checks()
    await bench.finish()


@cocotb.test()
async def pool_stale_key_abort(dut):
    for category in STALE_KNOWN:
        B.check_known(category)


# the saved-context flag of a direction whose first store came to nothing

async def fill_pool(bench, conversation):
    """One direction takes the whole pool behind a hole, with pressure flushing off."""
    pool = bench.model.cfg["pool_blocks"]
    body = conversation.payload(100 + 256 * pool)
    conversation.body = [body, b""]
    await bench.run([conversation.handshake() + [conversation.ack(1)]
                     + segment_pieces(conversation, body, 100, len(body))])
    await bench.quiesce()


def first_burst(bench, flow, index):
    flow_id = bench.binding.get(flow.number)
    for lane in bench.lanes:
        for burst in lane.bursts:
            if burst.key == (flow_id, index):
                return lane, burst
    return None, None


def check_first_fresh(bench, flow, index, label):
    lane, burst = first_burst(bench, flow, index)
    if burst is None:
        bench.known_error("first_fresh", f"{label}: no burst on either lane, so the flag "
                                         f"cannot be seen")
        return
    header = burst.header
    if header is None or header.user["kind"] != L.BEAT_CONTEXT:
        bench.error(f"{label}: first burst has no context beat")
    elif not header.user["fresh"] or header.data:
        bench.known_error("first_fresh", f"{label}: the first burst's context beat has fresh "
                                         f"{header.user['fresh']} and data "
                                         f"{header.data & 0xFFFFFFFF:#x}..., the direction had "
                                         f"no earlier burst")
        # the lane reports the same beat as a context that differs from the one returned
        lane.errors = [text for text in lane.errors if not (
            f"flow {burst.flow_id:#x} dir {index}: context beat differs" in text)]


@cocotb.test()
async def pool_context_refused(dut):
    bench = await setup(dut, SEED + 64, "pool_context_refused", known=("first_fresh",))
    await bench.bring_up(pool=256)
    await bench.write(B.LOW_WATERMARK, 0)
    await bench.write(B.HIGH_WATERMARK, 0)
    await bench.set_quota(961)
    rng = bench.rng
    ballast = Conversation(rng, "ballast", client_port=0, server_port=0)
    ballast.clean = False
    await fill_pool(bench, ballast)

    # the first payload is out of order and binds lane 0, the in-order one comes on port 1
    late = Conversation(rng, "refused", client_port=0, server_port=0)
    late.clean = False
    body = late.payload(1600)
    await bench.run([late.handshake() + [late.at(0, 1000, body[1000:1200], "bind"),
                                         late.at(0, 0, body[:300], "in order", port=1)]])
    await bench.quiesce()
    flow = bench.items[-1].outcome.flow
    if [item.outcome.reason for item in bench.items[-2:]] != [L.REASON_NO_BUFFER] * 2:
        bench.error("the model does not refuse both stores, the stimulus is wrong")

    # the pool drains, and the next payload is the direction's first burst
    await bench.run([[ballast.at(0, 0, ballast.body[0][:100], "fill")]])
    await bench.quiesce()
    await bench.run([[late.at(0, 300, body[300:800], "after"),
                      late.at(0, 800, body[800:1000], "after")]])
    await bench.quiesce()
    check_first_fresh(bench, flow, 0, "refused in-order store")
    bench.finish_checks()
    await bench.finish()


@cocotb.test()
async def pool_context_refused_fresh(dut):
    B.check_known("first_fresh")


@cocotb.test()
async def pool_context_datagram(dut):
    bench = await setup(dut, SEED + 65, "pool_context_datagram", features=FULL_DESIGN,
                        known=("first_fresh",))
    await bench.bring_up()
    rng = bench.rng
    conversations = [Conversation(rng, f"datagram{index}", ipv6=bool(index & 1),
                                  client_port=index & 1, server_port=index & 1)
                     for index in range(4)]
    scripts = []
    for conversation in conversations:
        conversation.clean = False
        scripts.append(conversation.handshake() + conversation.fragments(0, 1200, 400))

    # a datagram and the packets after it are processed in a free order, so they wait for it
    await bench.run(scripts)
    await bench.quiesce()
    await bench.run([[conversation.data(0, 300), conversation.data(0, 200)]
                     for conversation in conversations])
    await bench.quiesce()
    for conversation in conversations:
        flow = next(item.outcome.flow for item in bench.items
                    if item.conversation is conversation and item.outcome.flow is not None)
        check_first_fresh(bench, flow, 0, f"{conversation.name} after its datagram")
    bench.finish_checks()
    await bench.finish()


@cocotb.test()
async def pool_context_datagram_fresh(dut):
    B.check_known("first_fresh")


# reset in mid-traffic with flushes, drains and the sweep running

async def watch_outputs(bench, report):
    """Every ready and valid output is low while rst_n is low and in the two cycles after it
    is first sampled high. Reports the cycle of the first register handshake after that."""
    dut = bench.dut
    outputs = {name: getattr(dut, name) for name in HANDSHAKE_OUTPUTS}
    rise = None
    fell = None
    while True:
        await ReadOnly()
        low = not int(dut.rst_n.value)
        if low:
            rise = None
            fell = bench.cycle if fell is None else fell
        elif rise is None:
            rise = bench.cycle
        quiet = low or bench.cycle - rise < 2
        if quiet:
            high = [name for name, signal in outputs.items() if int(signal.value)]
            if high and low and bench.cycle == fell:
                bench.known_error("reset_gate", f"{', '.join(high)} high in the cycle rst_n "
                                                f"falls (cycle {bench.cycle})")
            elif high:
                where = "in reset" if low else f"{bench.cycle - rise} cycles after reset"
                bench.error(f"{', '.join(high)} high {where}")
        elif int(dut.s_csr_arvalid.value) and int(dut.s_csr_arready.value):
            report["rise"] = rise
            report["accepted"] = bench.cycle
            return
        if not low and report.get("presented") is None and int(dut.s_csr_arvalid.value):
            report["presented"] = bench.cycle
        await RisingEdge(dut.clk)


async def reset_in_traffic(bench, cycles, traffic):
    """Resets the block for the given cycles and reads ID from the first cycle after."""
    traffic.cancel()
    for source in bench.sources:
        source.clear()
    report = {"presented": None}
    monitor = cocotb.start_soon(watch_outputs(bench, report))
    await bench.reset(cycles=cycles)
    bench.stale.reset()
    identity = await bench.read(B.ID)
    await ClockCycles(bench.dut.clk, 2)
    if not monitor.done():
        monitor.cancel()
        bench.error("no register handshake seen after the reset")
        return
    offset = report["accepted"] - report["rise"]
    first = max(report["presented"] - report["rise"], 2)
    cocotb.log.info(f"reset of {cycles} cycles: ID read presented {report['presented'] - report['rise']} "
                    f"and accepted {offset} cycles after rst_n was first sampled high")
    if identity != 0x43520100:
        bench.error(f"ID reads {identity:#x} after the reset")
    if offset != first:
        bench.error(f"register read presented {report['presented'] - report['rise']} cycles "
                    f"after the reset was accepted {offset} cycles after it, expected {first}")


RESET_KNOWN = ("reset_gate", "stale_read", "sweep_abort", "rst_abort", "double_flush",
               "flush_choice")


def busy_scripts(bench, prefix, count, held_blocks):
    """Directions holding segments behind holes, and conversations that end or reset."""
    rng = bench.rng
    scripts = []
    for index in range(count):
        conversation = conversation_at(rng, f"{prefix}{index}", index)
        conversation.clean = False
        body = conversation.payload(100 + held_blocks * 256)
        script = conversation.handshake() + [conversation.data(1, rng.randint(40, 1400))]
        script += segment_pieces(conversation, body, 100, len(body))
        if index % 3 == 1:
            script.append(conversation.rst(1))
        elif index % 3 == 2:
            script += [conversation.fin(1), conversation.ack(0)]
        scripts.append(script)
    return scripts


@cocotb.test()
async def pool_reset(dut):
    bench = await setup(dut, SEED + 66, "pool_reset", known=RESET_KNOWN)
    rng = bench.rng
    timeouts = {"idle_timeout": 30, "half_open_timeout": 30, "close_timeout": 15}

    async def bring_up():
        await bench.bring_up(pool=256, tick_cycles=64, timeouts=timeouts)
        await bench.write(B.LOW_WATERMARK, 100)
        await bench.write(B.HIGH_WATERMARK, 180)
        await bench.write(B.INT_MASK, 0xF & ~INT_PRESSURE)

    # a reset while the clear sweep runs
    await bench.bring_up(pool=256, wait=False)
    await ClockCycles(dut.clk, 100)
    if not await bench.read(B.STATUS) & B.STATUS_CLEARING:
        bench.error("STATUS.CLEARING not set 100 cycles after enable")
    await reset_in_traffic(bench, 3, cocotb.start_soon(ClockCycles(dut.clk, 1)))

    # a one-cycle reset while pressure flushes drain
    await bring_up()
    traffic = cocotb.start_soon(bench.run(busy_scripts(bench, "flush", 8, 24)))
    start = bench.cycle
    while not int(dut.irq.value) and bench.cycle - start < 60000:
        await RisingEdge(dut.clk)
    if not int(dut.irq.value):
        bench.error("INT_STATUS.PRESSURE never rose before the first reset")
    await ClockCycles(dut.clk, rng.randint(0, 120))
    await reset_in_traffic(bench, 1, traffic)

    # an eight-cycle reset while the sweep deletes flows and frames arrive
    await bring_up()
    await bench.set_sweep(16)
    traffic = cocotb.start_soon(bench.run(busy_scripts(bench, "sweep", 12, 6)))
    await ClockCycles(dut.clk, rng.randint(2500, 4000))
    await reset_in_traffic(bench, 8, traffic)

    # after the reset the block works from its first entries again
    await bring_up()
    conversations = [conversation_at(rng, f"after{index}", index) for index in range(8)]
    scripts = []
    for conversation in conversations:
        body = conversation.payload(3000)
        conversation.body = [body, b""]
        script = conversation.handshake() + [conversation.at(0, 1000, body[1000:2000], "held"),
                                             conversation.at(0, 0, body[:1000], "fill"),
                                             conversation.at(0, 2000, body[2000:], "tail")]
        conversation.sent[0] = bytearray(body)
        conversation.next[0] = (conversation.isn[0] + 1 + len(body)) & 0xFFFFFFFF
        script += [conversation.data(1, 500), conversation.fin(0), conversation.fin(1),
                   conversation.ack(0)]
        scripts.append(script)
    await bench.run(scripts)
    bench.finish_checks()
    await bench.finish(conversations)


@cocotb.test()
async def pool_reset_abort(dut):
    for category in RESET_KNOWN[2:]:
        B.check_known(category)


@cocotb.test()
async def pool_reset_gate(dut):
    B.check_known("reset_gate")


@cocotb.test()
async def pool_reset_stale(dut):
    B.check_known("stale_read")


# streams that only a pressure flush delivered, ended by a valid rst or an expiry

FLUSHED_HOLE = 1000
FLUSHED_PIECE = 1000
FLUSHED_STRIDE = 1100


def flow_of(bench, conversation):
    for item in bench.items:
        if item.conversation is conversation and item.outcome.flow is not None:
            return item.outcome.flow
    return None


@cocotb.test()
async def pool_flushed_streams_end(dut):
    bench = await setup(dut, SEED + 67, "pool_flushed_streams_end",
                        known=("double_flush", "flush_choice"))
    timeout = 1000
    await bench.bring_up(pool=256, tick_cycles=64, timeouts={"idle_timeout": timeout})
    await bench.write(B.LOW_WATERMARK, 64)
    await bench.write(B.HIGH_WATERMARK, 128)
    rng = bench.rng
    conversations = [conversation_at(rng, f"flushed{index}", index, client_port=index & 1,
                                     server_port=index & 1) for index in range(8)]
    await bench.run([conversation.handshake() for conversation in conversations])
    await bench.quiesce()

    # six segments of 24 blocks behind a hole, seven for the first direction, so the largest
    # is tracked long before the eighth direction's last store takes the free blocks below the
    # low mark
    holders = []
    for index, conversation in enumerate(conversations):
        conversation.clean = False
        count = 7 if index == 0 else 6
        body = conversation.payload(FLUSHED_HOLE + FLUSHED_STRIDE * count)
        conversation.body = [body, b""]
        starts = [FLUSHED_HOLE + FLUSHED_STRIDE * position for position in range(count)]
        holders.append([conversation.at(0, start, body[start:start + FLUSHED_PIECE], "held")
                        for start in starts])
    await bench.run(holders[:7])
    await bench.quiesce()
    await bench.no_pressure_yet("the eighth direction's stores")
    await bench.run(holders[7:])
    await bench.quiesce()
    events = await bench.pop_events()
    chosen, _ = bench.choose(events)
    bench.compare_events(events)
    if not chosen:
        bench.error("no EVENT_PRESSURE_FLUSH after the eighth direction's stores")
    await bench.check_gauges()
    await bench.pressure_clear("the eighth direction's stores")

    # a valid rst from the other direction of one flushed flow, expiry for the rest
    flushed = {flow.number for flow, _ in chosen}
    reset = next((conversation for conversation in conversations
                  if flow_of(bench, conversation) is not None
                  and flow_of(bench, conversation).number in flushed), None)
    if reset is not None:
        await bench.run([[reset.rst(1)]])
        await bench.quiesce()
    await bench.wait_ticks(timeout + 4)
    await bench.run([[conversation.ack(0)] for conversation in conversations
                     if conversation is not reset])
    bench.finish_checks()
    await bench.finish()


@cocotb.test()
async def pool_flushed_streams_end_flush(dut):
    B.check_known("double_flush")
    B.check_known("flush_choice")


# in-order bytes behind a drain that cannot start, past the range of a segment entry

SEGMENT = 1460
HELD_LANE = 0
SLOT_FLOWS = 21


def lane_conversations(bench, prefix, count):
    return [Conversation(bench.rng, f"{prefix}{index}", ipv6=bool(index & 1),
                         client_port=HELD_LANE, server_port=HELD_LANE) for index in range(count)]


async def open_on_lane(bench, conversations):
    """Handshakes, then 100 bytes of direction 0 cut through, so every direction 0 is bound to
    the held lane."""
    await bench.run([conversation.handshake() + [conversation.ack(1), conversation.data(0, 100)]
                     for conversation in conversations])
    await bench.quiesce()


def hold_scanner(bench):
    lane = bench.lanes[HELD_LANE]
    rate = lane.ready_rate
    lane.ready_rate = 0.0
    return rate


async def wait_held(bench, label, limit=60000):
    # the lanes are not idle while the scanner is held, so quiesce() cannot be used
    if not await bench.wait_verdicts(limit):
        bench.error(f"{label}: {bench.pending_pt()} frames still owed on pass-through after "
                    f"{limit} cycles")
    await ClockCycles(bench.dut.clk, 400)


async def take_drain_slots(bench, conversations):
    """Seven stored segments for each direction, whose drains take the held lane's 16 slots and
    the four drains offered ahead of them, and then wait in its ready list."""
    await bench.run([[conversation.data(0, SEGMENT, port=HELD_LANE ^ 1) for _ in range(7)]
                     for conversation in conversations])
    await wait_held(bench, "the drains that take the slots")


def check_stimulus(bench, items, reason, label):
    wrong = [item for item in items if item.outcome.reason != reason]
    if wrong:
        bench.error(f"{label}: the model gives reason {wrong[0].outcome.reason} for {wrong[0]} "
                    f"and {len(wrong) - 1} more, the stimulus asks for {reason}")


async def release_and_finish(bench, rate, conversations, whole):
    bench.lanes[HELD_LANE].ready_rate = rate
    await bench.quiesce()
    for conversation, length in whole:
        delivered = bench.delivered_bytes(conversation, 0)
        if delivered is None or len(delivered) != length:
            size = None if delivered is None else len(delivered)
            bench.error(f"{conversation.name} dir 0: {size} bytes at the scanner, {length} sent")
    await bench.run([[conversation.fin(0), conversation.fin(1), conversation.ack(0)]
                     for conversation in conversations])
    bench.finish_checks()
    await bench.finish(conversations)


@cocotb.test()
async def pool_queued_extend(dut):
    bench = await setup(dut, SEED + 68, "pool_queued_extend")
    await bench.bring_up(pool=8192)
    conversations = lane_conversations(bench, "queued", SLOT_FLOWS + 1)
    await open_on_lane(bench, conversations)
    rate = hold_scanner(bench)
    await take_drain_slots(bench, conversations[:SLOT_FLOWS])

    # every segment extends the queued one, 1,204 blocks in all
    last = conversations[-1]
    count = 400 if MEASURE else 211
    script = [last.data(0, SEGMENT, port=HELD_LANE ^ 1) for _ in range(count)]
    await bench.run([script])
    await wait_held(bench, "the queued direction's segments")
    check_stimulus(bench, script, L.REASON_OTHER_LANE, "queued direction")
    whole = [(conversation, 100 + 7 * SEGMENT) for conversation in conversations[:SLOT_FLOWS]]
    await release_and_finish(bench, rate, conversations,
                             whole + [(last, 100 + count * SEGMENT)])


def stream_pieces(conversation, count, port):
    """count segments of direction 0 from its next byte, as frames at their offsets, with the
    conversation moved past them."""
    start = conversation.offset(0)
    body = conversation.payload(count * SEGMENT)
    conversation.sent[0] += body
    conversation.next[0] = (conversation.next[0] + len(body)) & MASK32
    return [conversation.at(0, start + low, body[low:low + SEGMENT], "piece", port=port)
            for low in range(0, len(body), SEGMENT)]


def check_model_stream(bench, conversation, runs, end):
    flow = flow_of(bench, conversation)
    stream = flow.sides[0].stream
    if len(stream.runs) != runs or stream.delivered_end != end:
        bench.error(f"{conversation.name}: the model delivers {stream.summary()}, the stimulus "
                    f"asks for {runs} runs to {end}")


@cocotb.test()
async def pool_queued_merge(dut):
    bench = await setup(dut, SEED + 69, "pool_queued_merge")
    await bench.bring_up(pool=8192)
    await bench.set_quota(961)
    conversations = lane_conversations(bench, "merge", SLOT_FLOWS + 1)
    await open_on_lane(bench, conversations)
    rate = hold_scanner(bench)
    await take_drain_slots(bench, conversations[:SLOT_FLOWS])

    # 120 segments queued (685 blocks), three runs of 40 held behind holes of one segment
    last = conversations[-1]
    leading, runs, run_length = 120, 3, 40
    pieces = stream_pieces(last, leading + runs * (run_length + 1), HELD_LANE ^ 1)
    holes = [leading + run * (run_length + 1) for run in range(runs)]
    held = [piece for index, piece in enumerate(pieces[leading:], leading)
            if index not in holes]
    fills = [pieces[index] for index in holes]
    await bench.run([pieces[:leading]])
    await wait_held(bench, "the queued segments")
    await bench.run([held])
    await wait_held(bench, "the held runs")
    if flow_of(bench, last).sides[0].array.blocks < 600:
        bench.error("the model holds less than 600 blocks after the in-order point")

    # the second fill takes the merged segment past 1,023 blocks
    await bench.run([fills])
    await wait_held(bench, "the fills")
    check_stimulus(bench, pieces[:leading] + fills, L.REASON_OTHER_LANE, "merged direction")
    check_model_stream(bench, last, 1, 100 + len(pieces) * SEGMENT)
    whole = [(conversation, 100 + 7 * SEGMENT) for conversation in conversations[:SLOT_FLOWS]]
    await release_and_finish(bench, rate, conversations,
                             whole + [(last, 100 + len(pieces) * SEGMENT)])


@cocotb.test()
async def pool_waiting_extend(dut):
    # DRAM takes a write beat in one cycle of five, so the port's store path is never idle and
    # each plan of the direction is made before the one ahead of it has issued its writes
    bench = await setup(dut, SEED + 70, "pool_waiting_extend", dram_ready=0.2)
    await bench.bring_up(pool=8192)
    ahead, waiting = lane_conversations(bench, "waiting", 2)
    await open_on_lane(bench, [ahead, waiting])
    rate = hold_scanner(bench)

    # the stores of another direction fill the path before the waiting drain's first plan
    count = 400 if MEASURE else 211
    script = [ahead.data(0, SEGMENT, port=HELD_LANE ^ 1) for _ in range(30)]
    script += [waiting.data(0, SEGMENT, port=HELD_LANE ^ 1) for _ in range(count)]
    await bench.run([script])
    await wait_held(bench, "the waiting direction's segments")
    check_stimulus(bench, script, L.REASON_OTHER_LANE, "waiting direction")
    await release_and_finish(bench, rate, [ahead, waiting],
                             [(ahead, 100 + 30 * SEGMENT), (waiting, 100 + count * SEGMENT)])


@cocotb.test()
async def pool_flushed_extend(dut):
    bench = await setup(dut, SEED + 71, "pool_flushed_extend")
    await bench.bring_up(pool=8192)
    await bench.set_quota(64)
    conversation = lane_conversations(bench, "flushed", 1)[0]
    conversation.clean = False
    await open_on_lane(bench, [conversation])
    rate = hold_scanner(bench)

    # 58 blocks behind the first hole and 6 behind the second, then the segment after them
    # crosses the quota and extends the last flushed segment in order
    count = 400 if MEASURE else 210
    pieces = stream_pieces(conversation, count, HELD_LANE ^ 1)
    held = pieces[1:11] + pieces[12:13]
    await bench.run([held])
    await wait_held(bench, "the held segments")
    await bench.run([pieces[13:]])
    await wait_held(bench, "the flushed direction's segments")
    check_stimulus(bench, pieces[13:], L.REASON_OTHER_LANE, "flushed direction")
    check_model_stream(bench, conversation, 3, 100 + count * SEGMENT)
    if not any(event.kind == L.EVENT_QUOTA_FLUSH for event in bench.model.events):
        bench.error("the model raises no EVENT_QUOTA_FLUSH, the stimulus is wrong")
    await release_and_finish(bench, rate, [conversation],
                             [(conversation, 100 + (count - 2) * SEGMENT)])
