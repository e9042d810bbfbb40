import random

import cocotb
from cocotb.triggers import ClockCycles

from cro_model import layout as L
from cro_model.invariants import observed_runs
from cro_model.ownership import (ARRAY_BYTES, ARRAY_COUNT, ARRAY_ENTRIES, ARRAY_LIVE,
                                 ARRAY_NEXT_SEQ, ENTRY_BASE, ENTRY_BITS, LINE_BYTES)

import top_bench as B
from top_pool_tb import (HELD_LANE, MEASURE, SEED, SLOT_FLOWS, check_stimulus, flow_of,
                         hold_scanner, lane_conversations, open_on_lane, setup,
                         take_drain_slots, wait_held)
from top_traffic import MASK32, Conversation

JUMBO = 8960
ENTRY_BLOCKS = 1023
# jumbo pieces that one entry at the in-order point takes before the next store closes it
PIECES_PER_ENTRY = ENTRY_BLOCKS * 256 // JUMBO
ENTRIES = 9
OTHER_PORT = HELD_LANE ^ 1


def pieces_of(conversation, lengths, ports, note="piece"):
    """Frames of direction 0 from its next byte with the given lengths and ports, with the
    conversation moved past them."""
    start = conversation.offset(0)
    body = conversation.payload(sum(lengths))
    conversation.sent[0] += body
    conversation.next[0] = (conversation.next[0] + len(body)) & MASK32
    items = []
    low = 0
    for length, port in zip(lengths, ports):
        items.append(conversation.at(0, start + low, body[low:low + length], note, port=port))
        low += length
    return items


def delivered_runs(bench, conversation):
    flow = flow_of(bench, conversation)
    flow_id = bench.binding.get(flow.number)
    seen = bench.lanes[HELD_LANE].streams.get((flow_id, 0))
    return [] if seen is None else observed_runs(seen.runs)


async def close_streams(bench, conversations, closed=()):
    script = []
    for conversation in conversations:
        steps = [] if conversation in closed else [conversation.fin(0)]
        script.append(steps + [conversation.fin(1), conversation.ack(0)])
    await bench.run(script)


# in-order bytes of one direction behind drains that cannot start, up to the ninth entry

@cocotb.test()
async def stall_nine_segments(dut):
    name = "stall_nine_segments"
    bench = await setup(dut, SEED + 90, name)
    await bench.bring_up(pool=16384, nodes=8192)
    conversations = lane_conversations(bench, name, SLOT_FLOWS + 1)
    await open_on_lane(bench, conversations)
    rate = hold_scanner(bench)
    await take_drain_slots(bench, conversations[:SLOT_FLOWS])

    # every PIECES_PER_ENTRY pieces close one entry
    last = conversations[-1]
    count = ENTRIES * PIECES_PER_ENTRY
    filled = pieces_of(last, [JUMBO] * count, [OTHER_PORT] * count)
    await bench.run([filled])
    await wait_held(bench, "the in-order pieces")
    check_stimulus(bench, filled, L.REASON_OTHER_LANE, "held direction")
    held_end = last.offset(0)
    await refuse_ninth(bench, last)

    # about 2.3 MB to drain, longer than the bench's default wait
    bench.lanes[HELD_LANE].ready_rate = rate
    await bench.quiesce(limit=150000)
    runs = delivered_runs(bench, last)
    if len(runs) != 1 or runs[0].offset != 0 or runs[0].end != held_end:
        bench.error(f"{last.name}: delivered {[(run.offset, run.end) for run in runs]}, "
                    f"expected one run from 0 to {held_end} before the gap")

    # one more piece, behind the gap marker
    await bench.run([pieces_of(last, [1460], [OTHER_PORT])])
    await bench.quiesce()
    runs = delivered_runs(bench, last)
    after = held_end + JUMBO
    if len(runs) != 2 or runs[1].offset != after or not runs[1].gap:
        bench.error(f"{last.name}: delivered {[(run.offset, run.end) for run in runs]}, "
                    f"expected a gap marker at {after} after the refused piece")
    for conversation in conversations[:SLOT_FLOWS]:
        delivered = bench.delivered_bytes(conversation, 0)
        if delivered is None or len(delivered) != 100 + 7 * 1460:
            bench.error(f"{conversation.name}: {None if delivered is None else len(delivered)} "
                        f"bytes at the scanner, {100 + 7 * 1460} sent")
    await close_streams(bench, conversations)
    bench.finish_checks()
    await bench.finish(conversations)


async def refuse_ninth(bench, conversation):
    """The first piece past the nine entries, which must be refused and skipped."""
    conversation.clean = False
    item = pieces_of(conversation, [JUMBO], [OTHER_PORT], "ninth")[0]
    entry = bench.send_deferred(item)
    await wait_held(bench, "the piece past nine entries")
    bench.deferred = []
    seen = entry["seen"]
    if seen is None:
        bench.error(f"{item}: never left on pass-through")
        return None
    cocotb.log.info(f"{item}: pass-through reason {seen['reason']}")
    if seen["reason"] != L.REASON_NO_BUFFER:
        bench.error(f"{item}: reason {seen['reason']}, a tenth entry must be refused with "
                    f"{L.REASON_NO_BUFFER}")
    item.outcome = skip_in_model(bench.model, item, entry["now"])
    bench.items.append(item)
    return item


def skip_in_model(model, item, now):
    """Gives the model the piece as an in-order store refused with no pool block free, which
    skips its bytes as a tenth entry does. The model has no rule for a direction whose drains
    cannot start, so the pool's run-out event becomes EVENT_NINTH_HOLE, and the gap marker
    stays with the array that holds the nine entries and counts its bytes."""
    pool = model.cfg["pool_blocks"]
    raised = dict(model.empty_raised)
    model.cfg["pool_blocks"] = model.held_blocks()
    model.decision = "refuse"
    try:
        outcome = model.receive(item.port, item.data, item.mac_error, now)
    finally:
        model.cfg["pool_blocks"] = pool
        model.empty_raised = raised
        model.decision = None
    if outcome.reason != L.REASON_NO_BUFFER or len(outcome.events) != 1:
        raise RuntimeError(f"the model gives reason {outcome.reason} and events "
                           f"{outcome.events} for the piece past nine entries")
    event = outcome.events[0]
    ninth = event._replace(kind=L.EVENT_NINTH_HOLE, detail=JUMBO & 0x3FFF)
    model.events[model.events.index(event)] = ninth
    outcome.events[0] = ninth
    side = outcome.flow.sides[outcome.dir]
    side.owed = 0
    outcome.flow.direction(outcome.dir)["seg_ptr"] = 0
    return outcome


# random holds of the scanner over many directions of its lane

class PointWatch:
    """Segment arrays written back with more than one entry at or before the in-order point,
    which only a close leaves, and the largest entry seen there. Arrays that stay in the
    on-chip cache are not seen."""

    def __init__(self, shadow):
        self.shadow = shadow
        self.closed = 0
        self.largest = 0

    def write(self, cycle, addr, beats):
        if not self.shadow.regions:
            return
        name, offset = self.shadow.region_of(addr)
        if name != "seg_array" or offset % ARRAY_BYTES or len(beats) != 4:
            return
        image = b"".join(data.to_bytes(LINE_BYTES, "little") for data, _, _ in beats)
        value = int.from_bytes(image, "little")

        def bits(high, low, base=0):
            return (value >> (base + low)) & ((1 << (high - low + 1)) - 1)

        if not bits(ARRAY_LIVE, ARRAY_LIVE):
            return
        point = bits(*ARRAY_NEXT_SEQ)
        at_point = 0
        for index in range(min(bits(*ARRAY_COUNT), ARRAY_ENTRIES)):
            base = ENTRY_BASE + ENTRY_BITS * index
            if (point - bits(180, 149, base)) & MASK32 < 1 << 31:
                at_point += 1
                self.largest = max(self.largest, bits(190, 181, base))
        self.closed += at_point > 1

    def read(self, cycle, addr, length):
        pass


ROUNDS = 8 if MEASURE else 2
SIZES = (1460, 1460, 1460, JUMBO, None)


def piece_length(rng):
    size = rng.choice(SIZES)
    return rng.randint(1, 1460) if size is None else size


def with_holes(rng, items, holes):
    """items in sending order with up to holes gaps of one or two pieces, each filled after a
    run of the pieces behind it, so the fill makes the in-order bytes reach the run."""
    order = list(items)
    if len(order) < 8:
        return order
    starts = sorted(rng.sample(range(1, len(order) - 3), holes), reverse=True)
    for start in starts:
        width = rng.randint(1, 2)
        fill = order[start:start + width]
        del order[start:start + width]
        behind = min(len(order), start + rng.randint(1, 40))
        order[behind:behind] = fill
    return order


def direction_script(rng, conversation, budget, other_share):
    lengths = []
    while sum(lengths) < budget:
        lengths.append(piece_length(rng))
    own = conversation.ports[0]
    ports = [own ^ 1 if rng.random() < other_share else own for _ in lengths]
    items = pieces_of(conversation, lengths, ports)
    return with_holes(rng, items, rng.randint(0, 2))


async def toggle_scanner(bench, rng, rate):
    lane = bench.lanes[HELD_LANE]
    while True:
        lane.ready_rate = 0.0
        await ClockCycles(bench.dut.clk, rng.randint(6000, 30000))
        lane.ready_rate = rng.choice((rate, 1.0, 0.3))
        await ClockCycles(bench.dut.clk, rng.randint(200, 3000))


async def stall_random(dut, seed, name):
    # the slow DRAM of some seeds keeps drains waiting for the plans ahead of them
    bench = await setup(dut, seed, name, dram_ready=random.Random(seed).choice((0.85, 0.4)),
                        known=("queued_blocks",))
    rng = bench.rng
    held = random.Random(seed * 31 + 7)
    watch = PointWatch(bench.shadow)
    for dram in bench.drams:
        dram.observers.append(watch)
    await bench.bring_up(pool=16384, nodes=8192)
    quota = rng.choice((512, 961, 128))
    await bench.set_quota(quota)
    # more directions than the 32 lines of the array cache, so arrays are written back and the
    # bench checks their entries and walks their blocks
    lane_held = lane_conversations(bench, f"{name}_held", rng.randint(34, 40))
    lane_free = [Conversation(rng, f"{name}_free{index}", client_port=OTHER_PORT,
                              server_port=OTHER_PORT) for index in range(3)]
    for conversation in lane_held + lane_free:
        conversation.clean = False
    await open_on_lane(bench, lane_held + lane_free)
    rate = bench.lanes[HELD_LANE].ready_rate
    closed = set()
    cocotb.log.info(f"{name}: {len(lane_held)} directions on lane {HELD_LANE}, quota {quota}")

    for round_index in range(ROUNDS):
        last = round_index == ROUNDS - 1
        toggler = cocotb.start_soon(toggle_scanner(bench, held, rate))

        # a random set of directions takes the drain slots before the heavy ones start
        takers = rng.sample(lane_held, rng.randint(8, 24))
        await bench.run([pieces_of(conversation, [piece_length(rng)], [OTHER_PORT])
                         for conversation in takers])

        heavy = rng.sample(lane_held, rng.randint(1, 2))
        scripts = []
        for conversation in lane_held:
            if conversation in heavy:
                budget = rng.randint(270000, 420000)
                script = direction_script(rng, conversation, budget, rng.choice((0.6, 0.9, 1.0)))
            elif rng.random() < 0.7:
                budget = rng.randint(1, 8) * 1460
                script = direction_script(rng, conversation, budget, rng.random())
            else:
                script = []
            if last and rng.random() < 0.5:
                script.append(conversation.fin(0))
                closed.add(conversation)
            scripts.append(script)
        for conversation in lane_free:
            scripts.append(direction_script(rng, conversation, rng.randint(1, 20) * 1460, 0.0))
        await bench.run(scripts)
        if not await bench.wait_verdicts(400000):
            bench.error(f"round {round_index}: {bench.pending_pt()} frames owed on pass-through")
        toggler.cancel()
        bench.lanes[HELD_LANE].ready_rate = rate
        await bench.settle()
        cocotb.log.info(f"{name}: round {round_index} done at cycle {bench.cycle}, heavy "
                        f"{[conversation.name for conversation in heavy]}")

    cocotb.log.info(f"{name}: {watch.closed} arrays written back with a closed entry, largest "
                    f"entry at the in-order point {watch.largest} blocks")
    await close_streams(bench, lane_held + lane_free, closed)
    bench.finish_checks()
    await bench.finish(lane_held + lane_free)


@cocotb.test()
async def stall_random_1(dut):
    await stall_random(dut, SEED + 92, "stall_random_1")


@cocotb.test()
async def stall_random_1_queued(dut):
    B.check_known("queued_blocks")


@cocotb.test()
async def stall_random_2(dut):
    await stall_random(dut, SEED + 93, "stall_random_2")


@cocotb.test()
async def stall_random_2_queued(dut):
    B.check_known("queued_blocks")
