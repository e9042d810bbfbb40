import os
from collections import Counter

import cocotb

from cro_model import layout as L
from cro_model.aging import blocks_needed
from cro_model.streams import ABORT, END_OF_STREAM
from cro_model.tcpst_model import is_expired
from cro_model.top_model import FULL_DESIGN

import top_bench as B
from top_age_tb import AgingBench, learn_flushes
from top_tb import delete_closed, finish_body, model_stream, settle, spans, with_body
from top_traffic import MASK32, Conversation

SEED = int(os.environ.get("CRO_STIMULUS_SEED", os.environ.get("CRO_SEED", "12345")))
FIN = 1081
LOW_WATERMARK = 126
HIGH_WATERMARK = 200


async def setup(dut, seed, name, **options):
    bench = AgingBench(dut, seed=seed, features=FULL_DESIGN, name=name, **options)
    await bench.start()
    return bench


def expect_end(bench, stream, kind, offset):
    if stream is None:
        bench.error(f"the model has no stream, the stimulus asks for {kind} at {offset}")
        return
    if stream.end != kind or stream.end_offset != offset:
        bench.error(f"the model ends the stream with {stream.end} at {stream.end_offset}, the "
                    f"stimulus asks for {kind} at {offset}")


def expect_reason(bench, item, reason):
    if item.outcome.reason != reason:
        bench.error(f"{item.note}: the model gives reason {item.outcome.reason}, the stimulus "
                    f"asks for {reason}")


def expect_runs(bench, stream, runs):
    seen = [(run.offset, run.end, run.gap) for run in stream.runs] if stream else []
    if seen != runs:
        bench.error(f"the model delivers runs {seen}, the stimulus asks for {runs}")


def held_flow(bench, name, port, held, fin_payload):
    """An IPv6 flow on one port: 10 bytes from the responder, 100 in order from the initiator,
    then the held segments of the initiator, the last one ending at the FIN."""
    conversation = with_body(Conversation(bench.rng, name, ipv6=True, client_port=port,
                                          server_port=port), (FIN, 10))
    conversation.clean = False
    first = spans(conversation, 0, [(0, 100)])
    script = conversation.handshake() + [conversation.ack(1)] + spans(conversation, 1, [(0, 10)])
    script += first
    script += spans(conversation, 0, held, "held")
    if fin_payload:
        start = FIN - fin_payload
        script.append(conversation.at(0, start, bytes(conversation.body[0][start:FIN]),
                                      "held fin", flags="FA"))
    else:
        script.append(conversation.at(0, FIN, b"", "held fin", flags="FA"))
    return conversation, first[0], script


async def close_responder(bench, conversation):
    finish_body(conversation, 0)
    finish_body(conversation, 1)
    conversation.next[0] = (conversation.next[0] + 1) & MASK32
    await bench.run([[conversation.fin(1), conversation.ack(0)]])
    await settle(bench)


# held fin reached by in-order bytes

async def reached(dut, seed, name, port, fin_payload, other_port):
    bench = await setup(dut, seed, name)
    await bench.bring_up()
    conversation, first, script = held_flow(bench, name, port, [], fin_payload)
    stop = FIN - fin_payload
    fill = conversation.at(0, 100, bytes(conversation.body[0][100:stop]), "fill",
                           port=port ^ 1 if other_port else port)
    await bench.run([script + [fill]])
    await settle(bench)
    expect_reason(bench, script[-1], L.REASON_NONE)
    expect_reason(bench, fill, L.REASON_OTHER_LANE if other_port else L.REASON_NONE)
    await close_responder(bench, conversation)
    await delete_closed(bench, conversation)
    stream = model_stream(first, 0)
    expect_runs(bench, stream, [(0, FIN, False)])
    expect_end(bench, stream, END_OF_STREAM, FIN)
    await bench.finish()


@cocotb.test()
async def fin_reached_payload_lane(dut):
    await reached(dut, SEED + 200, "reached_payload_lane", 0, 50, False)


@cocotb.test()
async def fin_reached_payload_other(dut):
    await reached(dut, SEED + 201, "reached_payload_other", 1, 50, True)


@cocotb.test()
async def fin_reached_bare_other(dut):
    await reached(dut, SEED + 202, "reached_bare_other", 0, 0, True)


# valid rst on a direction with a held fin

async def rst_flush(dut, seed, name, port, held, fin_payload, side, runs, kind, end):
    bench = await setup(dut, seed, name)
    await bench.bring_up()
    conversation, first, script = held_flow(bench, name, port, held, fin_payload)
    await bench.run([script])
    await settle(bench)
    conversation.next[0] = (conversation.isn[0] + 1 + 100) & MASK32
    conversation.next[1] = (conversation.isn[1] + 1 + 10) & MASK32
    rst = conversation.rst(side)
    await bench.run([[rst, conversation.data(0, 40)]])
    await settle(bench)
    valid = [event for event in rst.outcome.events if event.kind == L.EVENT_RST_VALID]
    if not valid:
        bench.error("the model does not take the RST as valid")
    stream = model_stream(first, 0)
    expect_runs(bench, stream, runs)
    expect_end(bench, stream, kind, end)
    expect_end(bench, first.outcome.flow.sides[1].stream, ABORT, 10)
    await delete_closed(bench, conversation)
    await bench.finish()


@cocotb.test()
async def fin_rst_end(dut):
    await rst_flush(dut, SEED + 210, "rst_end", 0, [(500, 800)], 181, 0,
                    [(0, 100, False), (500, 800, True), (900, FIN, True)], END_OF_STREAM, FIN)


@cocotb.test()
async def fin_rst_bare(dut):
    await rst_flush(dut, SEED + 211, "rst_bare", 1, [(500, 800), (900, FIN)], 0, 1,
                    [(0, 100, False), (500, 800, True), (900, FIN, True)], END_OF_STREAM, FIN)


@cocotb.test()
async def fin_rst_hole(dut):
    await rst_flush(dut, SEED + 212, "rst_hole", 0, [(500, 800)], 0, 1,
                    [(0, 100, False), (500, 800, True)], ABORT, 800)


# deletion of an expired flow with a held fin

async def expire(bench, flows, ticks, sweep):
    """After `ticks` ticks of 64 cycles, deletes the expired flows, given as (conversation,
    first packet) pairs, by one pass of the sweep or by an ACK of the initiator at byte 100
    that must get REASON_NO_FLOW."""
    await bench.wait_ticks(ticks)
    if sweep:
        # at 20 cycles a bucket the sweep keeps up with the DRAM, so one pass reaches the flow
        await bench.set_sweep(20)
        await bench.wait_ticks(2 + (bench.sweep_cycles() + 1000) // 64)
        await bench.set_sweep(0)
        deleted = bench.model.sweep(bench.now())
        for conversation, first in flows:
            if first.outcome.flow not in deleted:
                bench.error(f"{conversation.name}: the model's sweep does not delete the "
                            f"expired flow")
    else:
        touches = []
        for conversation, _ in flows:
            conversation.next[0] = (conversation.isn[0] + 1 + 100) & MASK32
            touches.append(conversation.ack(0))
        await bench.run([[touch] for touch in touches])
        for touch in touches:
            expect_reason(bench, touch, L.REASON_NO_FLOW)
    await settle(bench)


async def expiry(dut, seed, name, port, held, fin_payload, sweep, runs, kind, end):
    bench = await setup(dut, seed, name)
    timeout = 20
    await bench.bring_up(tick_cycles=64, timeouts={"idle_timeout": timeout})
    conversation, first, script = held_flow(bench, name, port, held, fin_payload)
    await bench.run([script])
    await settle(bench)
    await expire(bench, [(conversation, first)], timeout + 6, sweep)
    stream = model_stream(first, 0)
    expect_runs(bench, stream, runs)
    expect_end(bench, stream, kind, end)
    expect_end(bench, first.outcome.flow.sides[1].stream, ABORT, 10)
    await bench.finish()


@cocotb.test()
async def fin_expiry_lazy_end(dut):
    await expiry(dut, SEED + 220, "expiry_lazy_end", 0, [(500, 800)], 181, False,
                 [(0, 100, False), (500, 800, True), (900, FIN, True)], END_OF_STREAM, FIN)


@cocotb.test()
async def fin_expiry_lazy_hole(dut):
    await expiry(dut, SEED + 221, "expiry_lazy_hole", 1, [(500, 800)], 0, False,
                 [(0, 100, False), (500, 800, True)], ABORT, 800)


@cocotb.test()
async def fin_expiry_sweep_end(dut):
    await expiry(dut, SEED + 222, "expiry_sweep_end", 1, [(500, 800), (900, FIN)], 0, True,
                 [(0, 100, False), (500, 800, True), (900, FIN, True)], END_OF_STREAM, FIN)


@cocotb.test()
async def fin_expiry_sweep_hole(dut):
    await expiry(dut, SEED + 223, "expiry_sweep_hole", 0, [(500, 800)], 0, True,
                 [(0, 100, False), (500, 800, True)], ABORT, 800)


# pressure flush of the largest direction, which holds a fin

async def pressure(dut, seed, name, hole):
    bench = await setup(dut, seed, name)
    await bench.bring_up(pool=256, replay=1)
    await bench.write(B.LOW_WATERMARK, LOW_WATERMARK)
    await bench.write(B.HIGH_WATERMARK, HIGH_WATERMARK)
    rng = bench.rng

    # 64 blocks behind a hole at 0 in the fin direction and 48 and 16 in two others, then a
    # fourth direction whose first store crosses the low mark, so that no flush can come
    # before a store of its own direction
    held_end = 100 + 1024 * 16
    fin = held_end + hole
    holder = with_body(Conversation(rng, name, ipv6=True, client_port=0, server_port=0),
                       (fin, 10))
    holder.clean = False
    held = [(start, start + 1024) for start in range(100, held_end, 1024)]
    script = holder.handshake() + [holder.ack(1)] + spans(holder, 1, [(0, 10)])
    script += spans(holder, 0, held[:-1], "held")
    if hole:
        script += spans(holder, 0, held[-1:], "held")
        script.append(holder.at(0, fin, b"", "held fin", flags="FA"))
    else:
        script.append(holder.at(0, held[-1][0], bytes(holder.body[0][held[-1][0]:fin]),
                                "held fin", flags="FA"))
    stores = [script]
    fillers = []
    for index, blocks in enumerate((48, 16, 4)):
        filler = with_body(Conversation(rng, f"{name}_fill{index}", client_port=1,
                                        server_port=1), (100 + 256 * blocks, 0))
        filler.clean = False
        fillers.append(filler)
        stores.append(filler.handshake() + spans(filler, 0, [
            (start, start + 1024) for start in range(100, 100 + 256 * blocks, 1024)], "held"))
    crossing = stores.pop()
    await bench.run(stores)
    await settle(bench)
    await bench.run([crossing])
    await settle(bench)
    chosen = await learn_flushes(bench, blocks_needed(bench.model, HIGH_WATERMARK))
    flow = script[0].outcome.flow
    if (flow, 0) not in chosen:
        bench.error("the largest direction was not flushed")
    stream = flow.sides[0].stream
    runs = [(100, held_end, True)]
    if hole:
        # the flush stops at the hole, and the fin is reached by the bytes that fill it
        expect_end(bench, stream, None, None)
        await bench.run([spans(holder, 0, [(held_end, fin)], "hole before the fin")])
        await settle(bench)
        runs = [(100, fin, True)]
    expect_runs(bench, stream, runs)
    expect_end(bench, stream, END_OF_STREAM, fin)

    finish_body(holder, 0)
    finish_body(holder, 1)
    holder.next[0] = (holder.next[0] + 1) & MASK32
    scripts = [[holder.fin(1), holder.ack(0)]]
    for filler in fillers:
        fill = spans(filler, 0, [(0, 100)], "fill")
        finish_body(filler, 0)
        scripts.append(fill + [filler.fin(0), filler.fin(1), filler.ack(0)])
    await bench.run(scripts)
    await settle(bench)
    await delete_closed(bench, holder)
    await bench.finish()


@cocotb.test()
async def fin_pressure_end(dut):
    await pressure(dut, SEED + 230, "pressure_end", 0)


@cocotb.test()
async def fin_pressure_hole(dut):
    await pressure(dut, SEED + 231, "pressure_hole", 700)


# refusal events carry the packet as received

async def event_fields(dut, seed, name):
    bench = await setup(dut, seed, name)
    await bench.bring_up()
    rng = bench.rng
    scripts = []
    expected = []

    def flow(label, index, lengths):
        conversation = with_body(Conversation(rng, f"{name}_{label}", ipv6=bool(index & 1),
                                              client_port=index & 1,
                                              server_port=(index >> 1) & 1), lengths)
        conversation.clean = False
        script = conversation.handshake() + [conversation.ack(1)]
        script += spans(conversation, 0, [(0, 100)])
        scripts.append(script)
        return conversation, script

    # a ninth segment
    holes, script = flow("ninth", 0, (20000, 0))
    script += spans(holes, 0, [(1000 + 2000 * index, 1100 + 2000 * index) for index in range(8)])
    script += spans(holes, 0, [(18000, 18077)], "ninth")
    expected.append((script[-1], L.EVENT_NINTH_HOLE, 18000, 77))

    # fins before buffered bytes
    below, script = flow("below", 1, (450, 0))
    script += spans(below, 0, [(420, 450)], "held")
    script.append(below.at(0, 350, bytes(below.body[0][350:400]), "fin below", flags="FA"))
    expected.append((script[-1], L.EVENT_OUT_OF_WINDOW, 350, 50))
    script.append(below.at(0, 400, b"", "bare fin below", flags="FA"))
    expected.append((script[-1], L.EVENT_OUT_OF_WINDOW, 400, 0))

    # payload beyond a held fin and beyond a reached one
    beyond, script = flow("beyond_held", 2, (450, 0))
    script.append(beyond.at(0, 400, b"", "held fin", flags="FA"))
    script += spans(beyond, 0, [(420, 450)], "beyond the held fin")
    expected.append((script[-1], L.EVENT_OUT_OF_WINDOW, 420, 30))
    reached_fin, script = flow("beyond_reached", 3, (130, 0))
    script += spans(reached_fin, 0, [(100, 120)])
    script.append(reached_fin.at(0, 120, b"", "fin", flags="FA"))
    script += spans(reached_fin, 0, [(120, 130)], "beyond the reached fin")
    expected.append((script[-1], L.EVENT_OUT_OF_WINDOW, 120, 10))

    await bench.run(scripts)
    await settle(bench)
    popped = await bench.pop_events()
    for item, kind, offset, length in expected:
        conversation = item.conversation
        seq = (conversation.isn[0] + 1 + offset) & MASK32
        flow_id = bench.binding.get(item.outcome.flow.number) if item.outcome.flow else None
        wanted = (kind, flow_id, 0, seq, length)
        if wanted not in popped:
            found = [event for event in popped if event[0] == kind and event[1] == flow_id]
            bench.error(f"{item.note}: event kind {kind} seq {seq:#x} detail {length} not "
                        f"popped, events of that kind and flow {found}")
        model = [(event.seq, event.detail) for event in item.outcome.events
                 if event.kind == kind]
        if model != [(seq, length)]:
            bench.error(f"{item.note}: the model raises {model} for kind {kind}, the packet "
                        f"gives {[(seq, length)]}")
    await bench.check_events(popped)
    await bench.finish(events=False)


@cocotb.test()
async def fin_event_fields(dut):
    await event_fields(dut, SEED + 240, "event_fields")


# a direction without payload that holds a fin out of order

BARE_FIN = 300
QUIET_TIMEOUTS = {"idle_timeout": 40, "half_open_timeout": 40, "close_timeout": 40}
# initiator port P and address family of the four flows of each case
PLACES = ((0, True), (1, False), (0, False), (1, True))


def bare_flows(bench, name):
    """Four flows, one for each port P and address family: SYN on P, SYN+ACK on the other
    port, both ACKs, 100 bytes in order from the initiator on P, then the responder's FIN
    without payload held at 300."""
    flows = []
    for index, (port, ipv6) in enumerate(PLACES):
        conversation = with_body(Conversation(bench.rng, f"{name}{index}", ipv6=ipv6,
                                              client_port=port, server_port=port ^ 1),
                                 (100, BARE_FIN))
        conversation.clean = False
        first = spans(conversation, 0, [(0, 100)])
        held = conversation.at(1, BARE_FIN, b"", "held fin", flags="FA")
        script = conversation.handshake() + [conversation.ack(1)] + first + [held]
        flows.append((conversation, first[0], held, script))
    return flows


def expect_no_stream(bench, item):
    stream = model_stream(item, 1)
    if stream is not None:
        bench.error(f"{item.conversation.name}: the model gives direction 1 a stream "
                    f"({stream.summary()}), the stimulus asks for none")


def expect_aborted(bench, item):
    stream = model_stream(item, 0)
    expect_runs(bench, stream, [(0, 100, False)])
    expect_end(bench, stream, ABORT, 100)
    if stream is not None and stream.lane != item.conversation.ports[0]:
        bench.error(f"{item.conversation.name}: the model delivers direction 0 on lane "
                    f"{stream.lane}, the stimulus asks for {item.conversation.ports[0]}")


async def bare_setup(dut, seed, name):
    bench = await setup(dut, seed, name)
    await bench.bring_up(tick_cycles=64, timeouts=dict(QUIET_TIMEOUTS))
    return bench, bare_flows(bench, name)


async def run_bare(bench, flows):
    await bench.run([script for _, _, _, script in flows])
    await settle(bench)
    for _, _, held, _ in flows:
        expect_reason(bench, held, L.REASON_NONE)


async def bare_expiry(bench, flows, sweep):
    await expire(bench, [(conversation, first) for conversation, first, _, _ in flows],
                 QUIET_TIMEOUTS["idle_timeout"] + 5, sweep)


def expect_bare_ends(bench, flows):
    for _, first, _, _ in flows:
        expect_aborted(bench, first)
        expect_no_stream(bench, first)


async def bare_expiry_case(dut, seed, name, sweep):
    bench, flows = await bare_setup(dut, seed, name)
    await run_bare(bench, flows)
    await bare_expiry(bench, flows, sweep)
    expect_bare_ends(bench, flows)
    await bench.finish()


@cocotb.test()
async def fin_bare_expiry_lazy(dut):
    await bare_expiry_case(dut, SEED + 260, "bare_expiry_lazy", False)


@cocotb.test()
async def fin_bare_expiry_sweep(dut):
    await bare_expiry_case(dut, SEED + 261, "bare_expiry_sweep", True)


async def bare_rst(dut, seed, name, side):
    bench, flows = await bare_setup(dut, seed, name)
    await run_bare(bench, flows)
    resets = []
    for conversation, _, _, _ in flows:
        conversation.next[0] = (conversation.isn[0] + 1 + 100) & MASK32
        resets.append(conversation.rst(side))
    await bench.run([[rst] for rst in resets])
    await settle(bench)
    for rst in resets:
        if not any(event.kind == L.EVENT_RST_VALID for event in rst.outcome.events):
            bench.error(f"{rst.conversation.name}: the model does not take the RST as valid")
    expect_bare_ends(bench, flows)
    for conversation, _, _, _ in flows:
        await delete_closed(bench, conversation)
    await bench.finish()


@cocotb.test()
async def fin_bare_rst_initiator(dut):
    await bare_rst(dut, SEED + 262, "bare_rst_initiator", 0)


@cocotb.test()
async def fin_bare_rst_responder(dut):
    await bare_rst(dut, SEED + 263, "bare_rst_responder", 1)


async def bare_refused(dut, seed, name, beyond):
    bench, flows = await bare_setup(dut, seed, name)
    refused = []
    for conversation, _, _, script in flows:
        # on the initiator's port, which a refused packet must not bind as the responder's lane
        port = conversation.ports[0]
        if beyond:
            item = conversation.at(1, 320, conversation.payload(30), "beyond the held fin",
                                   port=port)
        else:
            item = conversation.at(1, 200, conversation.payload(50), "fin below the held fin",
                                   port=port, flags="FPA")
        script.append(item)
        refused.append(item)
    await run_bare(bench, flows)
    for item in refused:
        expect_reason(bench, item, L.REASON_OUT_OF_WINDOW)
    await bare_expiry(bench, flows, False)
    expect_bare_ends(bench, flows)
    await bench.finish()


@cocotb.test()
async def fin_bare_refused_below(dut):
    await bare_refused(dut, SEED + 264, "bare_refused_below", False)


@cocotb.test()
async def fin_bare_refused_beyond(dut):
    await bare_refused(dut, SEED + 265, "bare_refused_beyond", True)


def bare_fills(flows, length):
    """The responder's bytes 0 to length - 1 in one packet, in order, on the responder's own
    port in the first two flows and on the initiator's port in the other two."""
    fills = []
    for index, (conversation, _, _, script) in enumerate(flows):
        port = conversation.ports[1] ^ (index >> 1)
        fill = conversation.at(1, 0, bytes(conversation.body[1][:length]), "fill", port=port)
        script.append(fill)
        fills.append(fill)
    return fills


def expect_filled(bench, fill, first, length, kind):
    expect_reason(bench, fill, L.REASON_NONE)
    stream = model_stream(first, 1)
    expect_runs(bench, stream, [(0, length, False)])
    expect_end(bench, stream, kind, length)
    if stream is not None and stream.lane != fill.port:
        bench.error(f"{fill.conversation.name}: the model delivers direction 1 on lane "
                    f"{stream.lane}, the stimulus asks for {fill.port}")


@cocotb.test()
async def fin_bare_reached(dut):
    bench, flows = await bare_setup(dut, SEED + 266, "bare_reached")
    fills = bare_fills(flows, BARE_FIN)
    await run_bare(bench, flows)
    closes = []
    for conversation, _, _, _ in flows:
        finish_body(conversation, 0)
        finish_body(conversation, 1)
        conversation.next[1] = (conversation.next[1] + 1) & MASK32
        closes.append([conversation.fin(0), conversation.ack(1)])
    await bench.run(closes)
    await settle(bench)
    for fill, (conversation, first, _, _) in zip(fills, flows):
        expect_filled(bench, fill, first, BARE_FIN, END_OF_STREAM)
        expect_end(bench, model_stream(first, 0), END_OF_STREAM, 100)
        await delete_closed(bench, conversation)
    await bench.finish()


async def bare_partial(dut, seed, name, ending):
    bench, flows = await bare_setup(dut, seed, name)
    fills = bare_fills(flows, 200)
    await run_bare(bench, flows)
    if ending.startswith("rst"):
        resets = []
        for conversation, _, _, _ in flows:
            conversation.next[0] = (conversation.isn[0] + 1 + 100) & MASK32
            conversation.next[1] = (conversation.isn[1] + 1 + 200) & MASK32
            resets.append(conversation.rst(int(ending == "rst_responder")))
        await bench.run([[rst] for rst in resets])
        await settle(bench)
    else:
        await bare_expiry(bench, flows, ending == "sweep")
    for fill, (_, first, _, _) in zip(fills, flows):
        expect_filled(bench, fill, first, 200, ABORT)
        expect_aborted(bench, first)
    await bench.finish()


@cocotb.test()
async def fin_bare_partial_lazy(dut):
    await bare_partial(dut, SEED + 267, "bare_partial_lazy", "lazy")


@cocotb.test()
async def fin_bare_partial_sweep(dut):
    await bare_partial(dut, SEED + 268, "bare_partial_sweep", "sweep")


@cocotb.test()
async def fin_bare_partial_rst_initiator(dut):
    await bare_partial(dut, SEED + 269, "bare_partial_rst_initiator", "rst_initiator")


@cocotb.test()
async def fin_bare_partial_rst_responder(dut):
    await bare_partial(dut, SEED + 270, "bare_partial_rst_responder", "rst_responder")


# random fins, holes, resets and expiries

def piece_sizes(rng, length):
    bounds = []
    position = 0
    while position < length:
        size = rng.choice((rng.randint(1, 64), rng.randint(64, 600), rng.randint(600, 1460)))
        bounds.append((position, min(position + size, length)))
        position += size
    return bounds


def in_order_point(frames):
    point = 0
    for start, end in sorted(frames):
        if start > point:
            break
        point = max(point, end)
    return point


def direction_frames(rng, conversation, side, ending):
    """One direction's frames in a random arrival order with duplicates and overlaps, its FIN
    at a random place, and a valid RST or a cut for expiry when asked. A FIN without payload
    may come ahead of every piece, and a cut then often falls right behind it, so that the
    direction ends holding the FIN without having carried payload."""
    body = conversation.body[side]
    length = len(body)
    own = conversation.ports[side]

    def frame(start, end, note, flags="PA"):
        port = own ^ 1 if rng.random() < 0.1 else own
        return conversation.at(side, start, bytes(body[start:end]), note, port=port,
                               flags=flags), (start, end)

    pieces = piece_sizes(rng, length)
    fin_payload = ending != "open" and rng.random() < 0.5
    fin_first = ending != "open" and not fin_payload and rng.random() < 0.25
    entries = [frame(start, end, "piece") for start, end in pieces]
    fin_entry = None
    if fin_payload:
        start = pieces[-1][0]
        fin_entry = entries[-1] = frame(start, length, "fin piece", "FA")
    elif ending != "open":
        fin_entry = (conversation.at(side, length, b"", "bare fin", flags="FA"),
                     (length, length))
        entries.append(fin_entry)

    # the first piece binds the lane in order, the rest move by up to a few places
    spread = rng.choice((0, 2, 4, 8))
    head, rest = entries[:1], entries[1:]
    keyed = [(position + rng.uniform(0, spread), entry) for position, entry in enumerate(rest)]
    order = head + [entry for _, entry in sorted(keyed, key=lambda pair: pair[0])]
    if fin_entry is not None and len(order) > 1:
        order.remove(fin_entry)
        order.insert(0 if fin_first else rng.randint(1, len(order)), fin_entry)

    # resends of a piece and ranges across pieces, with the same bytes
    for _ in range(rng.choice((0, 0, 1, 2, 4))):
        start = rng.randrange(length)
        end = min(length, start + rng.randint(1, 1460))
        order.insert(rng.randint(1, len(order)), frame(start, end, "overlap"))
    if fin_entry is not None and rng.random() < 0.2:
        order.insert(rng.randint(order.index(fin_entry) + 1, len(order)),
                     (conversation.at(side, fin_entry[1][0], bytes(body[fin_entry[1][0]:
                                      fin_entry[1][1]]), "fin again", flags="FA"),
                      fin_entry[1]))

    def cut_point():
        if fin_first and rng.random() < 0.5:
            return 1
        return rng.randint(1, len(order))

    if ending == "expiry":
        order = order[:cut_point()]
    items = [item for item, _ in order]
    if ending == "rst":
        cut = cut_point()
        point = in_order_point([bounds for _, bounds in order[:cut]])
        conversation.next[side] = (conversation.isn[side] + 1 + point) & MASK32
        items = items[:cut] + [conversation.rst(side)] + items[cut:]
    return items


def interleave(rng, first, second):
    merged = []
    first, second = list(first), list(second)
    while first or second:
        source = first if second == [] or (first and rng.random() < 0.5) else second
        merged.append(source.pop(0))
    return merged


def sweep_flow(rng, name, ending):
    placement = ((0, 0), (1, 1), (0, 1), (1, 0))[rng.randrange(4)]
    conversation = Conversation(rng, name, ipv6=rng.random() < 0.4, client_port=placement[0],
                                server_port=placement[1], wscale=(7, 7), timestamps=False)
    with_body(conversation, (rng.randint(1, 4000), rng.randint(1, 2500)))
    conversation.clean = False
    endings = [ending, ending]
    if ending == "rst":
        endings = [rng.choice(("fin", "open")), rng.choice(("fin", "open"))]
        endings[rng.randrange(2)] = "rst"
    frames = [direction_frames(rng, conversation, side, endings[side]) for side in (0, 1)]
    script = conversation.handshake() + [conversation.ack(1)]
    script += interleave(rng, frames[0], frames[1])
    if endings == ["fin", "fin"]:
        finish_body(conversation, 0)
        conversation.next[0] = (conversation.next[0] + 1) & MASK32
        script.append(conversation.ack(0))
    return conversation, script


async def fin_sweep_run(dut, seed, name, flows):
    bench = await setup(dut, seed, name, scan_ready=0.8, pt_ready=0.9, ctx_latency=30,
                        scan_pauses=(1 / 1500, 50, 400))
    timeout = 8
    long_timeouts = {"idle_timeout": 100000, "half_open_timeout": 100000,
                     "close_timeout": 100000}
    await bench.bring_up(tick_cycles=256, timeouts=long_timeouts)
    rng = bench.rng
    expiring = []
    scripts = []
    for index in range(flows):
        ending = rng.choice(("fin", "fin", "fin", "rst", "expiry", "open"))
        conversation, script = sweep_flow(rng, f"{name}{index}", ending)
        if ending == "expiry":
            expiring.append((conversation, script))
        else:
            scripts.append(script)

    # flows that expire go first and stay silent while the others run
    await bench.run([script for _, script in expiring])
    await bench.run(scripts)
    await bench.quiesce()
    cocotb.log.info(f"scanner paused {[lane.paused_cycles for lane in bench.lanes]} cycles")
    touched = [(conversation, script[0].outcome.flow) for conversation, script in expiring]
    touched = [(conversation, flow) for conversation, flow in touched
               if flow is not None and flow.alive]
    if touched:
        # Old data and repeated FINs leave the last-seen time alone, so a flow of the main
        # run can be silent for most of it. The idle timeout is shortened only after the run,
        # and only the expiring flows are touched after that.
        await bench.write(B.IDLE_TIMEOUT, timeout)
        bench.model.configure(idle_timeout=timeout)
        last = max(flow.fields["last_seen"] for _, flow in touched)
        await bench.wait_until_tick(last + timeout + 3)
        now = bench.now() & 0xFFFFFF
        touched = [(conversation, flow) for conversation, flow in touched
                   if is_expired(flow.fields, now, bench.model.cfg)]
        touches = [conversation.ack(0) for conversation, _ in touched]
        await bench.run([[touch] for touch in touches])
        for touch in touches:
            expect_reason(bench, touch, L.REASON_NO_FLOW)
    counts = Counter(stream.end for _, _, stream in bench.model.streams())
    bare = sum(1 for flow in bench.model.all_flows for side in flow.sides
               if side.fin_offset is not None and side.stream is None)
    cocotb.log.info(f"stream ends in the model: {dict(counts)}, flows {flows}, "
                    f"expired {len(touched)}, FINs held without payload {bare}")
    await bench.finish()


@cocotb.test()
async def fin_sweep(dut):
    await fin_sweep_run(dut, SEED + 250, "sweep", int(os.environ.get("CRO_FIN_FLOWS", "128")))
