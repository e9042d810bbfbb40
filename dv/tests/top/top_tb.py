import ipaddress
import os
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cro_model import layout as L
from cro_model.lookup_model import Hasher
from cro_model.streams import END_OF_STREAM
from cro_model.toeplitz import toeplitz
from cro_model.top_model import FULL_DESIGN, Features

import top_bench as B
import top_probe
from top_bench import Bench, results_file
from top_traffic import Conversation, bypass_frames, reordered

# CRO_STIMULUS_SEED changes the traffic and keeps the initial state of CRO_SEED
SEED = int(os.environ.get("CRO_STIMULUS_SEED", os.environ.get("CRO_SEED", "12345")))

# the blocks built so far: out-of-order buffering and fragments, without sweep or pressure flush
BUILT = Features(out_of_order_buffer=True, fragment_reassembly=True)
SCALE = float(os.environ.get("CRO_TOP_SCALE", "1"))


def scaled(count):
    return max(1, int(count * SCALE))


def placement(rng):
    return rng.choice(((0, 0), (1, 1), (0, 1), (1, 0)))


def random_conversation(rng, name, **overrides):
    client_port, server_port = placement(rng)
    settings = dict(ipv6=rng.random() < 0.4, tags=rng.choice(((), ("q",), ("ad", "q"))),
                    client_port=client_port, server_port=server_port,
                    wscale=rng.choice(((7, 7), (None, None), (2, 9), (14, 3))),
                    timestamps=rng.random() < 0.3)
    settings.update(overrides)
    return Conversation(rng, name, **settings)


def exchange(rng, conversation, rounds, ending):
    """A connection that carries payload both ways and ends as asked."""
    script = conversation.handshake()
    for _ in range(rounds):
        for side in (0, 1):
            for _ in range(rng.randint(1, 3)):
                script.append(conversation.data(side, rng.randint(1, 1400)))
            if rng.random() < 0.5:
                script.append(conversation.ack(side ^ 1))
    if ending == "fin":
        first = rng.randint(0, 1)
        script.append(conversation.fin(first, rng.choice((0, 0, 40))))
        script.append(conversation.data(first ^ 1, rng.randint(1, 600)))
        script.append(conversation.fin(first ^ 1))
        script.append(conversation.ack(first))
    elif ending == "rst":
        script.append(conversation.rst(rng.randint(0, 1)))
    return script


async def setup(dut, seed, features=BUILT, name="top", **options):
    bench = Bench(dut, seed=seed, features=features, name=name, **options)
    await bench.start()
    return bench


@cocotb.test()
async def registers_and_bring_up(dut):
    bench = await setup(dut, SEED, name="registers")

    # a frame waiting from the first cycle after reset
    early = Conversation(bench.rng, "early", client_port=1, server_port=1)
    bench.send(early.syn())

    if await bench.read(B.ID) != 0x43520100:
        bench.error("ID reads wrong")
    resets = {B.CTRL: 0, B.STATUS: 0, B.SCAN: 0x4000, B.INT_STATUS: 0, B.INT_MASK: 0xF,
              B.TABLE_SIZE: 10, B.SEG_ARRAYS: 10, B.POOL_BLOCKS: 0x1000, B.HANDLE_COUNT: 0x1000,
              B.NODE_COUNT: 0x1000, B.TICK_CYCLES: 384000, B.EMIT_QUANTUM: 1024}
    for address, value in resets.items():
        seen = await bench.read(address)
        if seen != value:
            bench.error(f"register {address:#06x} resets to {seen:#x}, expected {value:#x}")
    if await bench.read(0x0FF0, expect_error=True) != 0:
        bench.error("unmapped read returns nonzero data")
    await bench.write(B.ID, 1, expect_error=True)
    await bench.write(B.TABLE_SIZE, 9, expect_error=True)
    await bench.write(B.TABLE_SIZE, 21, expect_error=True)
    await bench.write(B.SCAN, 0, expect_error=True)
    await bench.write(B.EMIT_QUANTUM, 63, expect_error=True)
    if int(dut.s0_rx_tready.value) or int(dut.s1_rx_tready.value):
        bench.error("ingress ready before enable")

    await bench.bring_up()
    status = await bench.read(B.STATUS)
    if status & (B.STATUS_READY | B.STATUS_LOCKED) != B.STATUS_READY | B.STATUS_LOCKED:
        bench.error(f"STATUS {status:#x} after bring-up")
    await bench.write(B.TABLE_SIZE, 11, expect_error=True)
    if await bench.read(B.TABLE_SIZE) != 10:
        bench.error("locked TABLE_SIZE changed")
    cocotb.log.info(f"clear sweep of 2^10 buckets: READY after {bench.ready_cycles} cycles")

    # interrupts
    if not await bench.read(B.INT_STATUS) & B.INT_READY:
        bench.error("INT_STATUS.READY not set after the sweep")
    if int(dut.irq.value):
        bench.error("irq high with every source masked")
    await bench.write(B.INT_MASK, 0xF & ~B.INT_READY)
    await ClockCycles(dut.clk, 3)
    if not int(dut.irq.value):
        bench.error("irq low with READY unmasked")
    await bench.write(B.INT_CLEAR, B.INT_READY)
    await ClockCycles(dut.clk, 3)
    if int(dut.irq.value) or await bench.read(B.INT_STATUS) & B.INT_READY:
        bench.error("INT_CLEAR did not clear READY")

    # event threshold and irq
    await bench.write(B.EVENT_THRESHOLD, 1)
    await bench.write(B.INT_MASK, 0xF & ~B.INT_EVENT)
    conversation = Conversation(bench.rng, "events", client_port=0, server_port=0)
    script = conversation.handshake() + [conversation.data(0, 100), conversation.rst(0, 7),
                                         conversation.rst(1, 9)]
    await bench.run([script])
    await bench.quiesce()
    if await bench.read(B.EVENT_COUNT) != 2:
        bench.error("EVENT_COUNT is not 2 after two inexact resets")
    if not int(dut.irq.value):
        bench.error("irq low with EVENT_COUNT above EVENT_THRESHOLD")
    await bench.finish(conversations=[early])
    if int(dut.irq.value):
        bench.error("irq high after the events were popped")
    if bench.errors:
        raise AssertionError("; ".join(bench.errors[:8]))


@cocotb.test()
async def bypass_reasons(dut):
    bench = await setup(dut, SEED + 1, name="bypass", scan_ready=0.8, pt_ready=0.8,
                        known=("rst_abort",))
    await bench.bring_up(handles=64)
    rng = bench.rng

    def conversation(name, **options):
        options.setdefault("client_port", 0)
        options.setdefault("server_port", 0)
        return Conversation(rng, name, **options)

    scripts = [[item for item, _ in bypass_frames(0)], [item for item, _ in bypass_frames(1)]]
    unknown = conversation("unknown")
    scripts.append([unknown.data(0, 100)])

    stateless = conversation("stateless", server_port=1)
    scripts.append([stateless.syn(), stateless.raw(1, payload=b"s" * 40, note="before syn-ack")])

    reset = conversation("reset")
    scripts.append(reset.handshake() + [reset.data(0, 300), reset.data(1, 200), reset.rst(1),
                                        reset.data(0, 50)])

    old = conversation("old", ipv6=True)
    script = old.handshake() + [old.data(0, 100)]
    script.append(old.raw(0, seq_delta=-100, payload=b"o" * 100, note="old"))
    script.append(old.raw(0, seq_delta=-60, payload=b"p" * 100, note="partly old"))
    scripts.append(script)

    window = conversation("window", tags=("q",))
    script = window.handshake() + [window.data(0, 100)]
    script.append(window.raw(0, seq_delta=200_000_000, payload=b"w" * 50, note="outside"))
    script.append(window.raw(0, seq_delta=5000, flags="S", note="syn on open flow"))
    script.append(window.rst(0, seq_delta=300_000_000))
    scripts.append(script)

    paws = conversation("paws", timestamps=True)
    script = paws.handshake() + [paws.data(0, 100)]
    script.append(paws.raw(0, payload=b"t" * 80, ts=(paws.ts[0] - 1000) & 0xFFFFFFFF,
                           note="old timestamp"))
    script.append(paws.data(0, 60))
    scripts.append(script)

    inexact = conversation("inexact")
    scripts.append(inexact.handshake() + [inexact.data(0, 10), inexact.rst(0, seq_delta=10),
                                          inexact.data(0, 10)])

    future = conversation("future")
    script = future.handshake() + [future.data(1, 10)]
    script.append(future.raw(1, seq_delta=1000, payload=b"f" * 100, note="future"))
    scripts.append(script)

    # the ninth segment of a direction is refused
    holes = conversation("holes")
    script = holes.handshake() + [holes.data(0, 10)]
    script += [holes.raw(0, seq_delta=200 * (index + 1), payload=b"h" * 50, note="hole")
               for index in range(9)]
    scripts.append(script)

    lane = conversation("lane", server_port=1)
    scripts.append(lane.handshake() + [lane.data(0, 200), lane.data(0, 200, port=1),
                                       lane.data(0, 100)])
    for conv in (unknown, stateless, old, window, paws, inexact, future, lane, reset, holes):
        conv.clean = False

    await bench.run(scripts)
    await bench.quiesce()

    # fill the handle space, then ask for two more once it is full, because the order in
    # which new flows of the two ports take the last handles is free
    fillers = []
    alive = len(bench.model.flows)
    for index in range(64 - alive + 2):
        # one port, because the order of different flows on two ports is free and decides
        # which syn finds the handles gone
        filler = conversation(f"filler{index}")
        fillers.append([filler.syn()])
    await bench.run(fillers[:-2])
    await bench.quiesce()
    # The two syns that find the handles gone are sent one after the other, because two
    # lookups of new flows that both miss may complete in either order, and only the first
    # raises EVENT_HANDLES_EMPTY.
    await bench.run(fillers[-2:-1])
    await bench.quiesce()
    await bench.run(fillers[-1:])
    await bench.finish()

    seen = {outcome.reason for outcome in (item.outcome for item in bench.items)}
    for reason in range(18):
        if reason not in seen:
            bench.error(f"reason {reason} never produced by the model's stimulus")
    if bench.errors:
        raise AssertionError("; ".join(bench.errors[:8]))


@cocotb.test()
async def bypass_reasons_rst_abort(dut):
    B.check_known("rst_abort")


@cocotb.test()
async def flows_context_mode(dut):
    bench = await setup(dut, SEED + 2, name="context", scan_ready=0.7, pt_ready=0.85,
                        ctx_latency=30, known=("rst_abort",))
    await bench.bring_up()
    rng = bench.rng
    conversations = []
    scripts = []
    for index in range(scaled(64)):
        conversation = random_conversation(rng, f"c{index}")
        conversations.append(conversation)
        scripts.append(exchange(rng, conversation, rng.randint(1, 3),
                                rng.choice(("fin", "fin", "rst", "open"))))
    await bench.run(scripts)
    await bench.finish(conversations)


@cocotb.test()
async def flows_context_mode_rst_abort(dut):
    B.check_known("rst_abort")


@cocotb.test()
async def replay_mode_and_mode_change(dut):
    bench = await setup(dut, SEED + 3, name="replay", scan_ready=0.75, ctx_latency=12)
    await bench.bring_up(replay=1, replay_length=20)
    rng = bench.rng
    conversations = [random_conversation(rng, f"r{index}") for index in range(scaled(40))]
    scripts = [exchange(rng, conversation, 4, rng.choice(("fin", "open")))
               for conversation in conversations]
    parts = []
    for script in scripts:
        cut = len(script) // 3
        parts.append((script[:cut], script[cut:2 * cut], script[2 * cut:]))
    await bench.run([first for first, _, _ in parts])
    await bench.set_scan(0)
    await bench.run([second for _, second, _ in parts])
    await bench.set_scan(1, 64)
    await bench.run([third for _, _, third in parts])
    await bench.finish(conversations)


@cocotb.test()
async def midstream_pickup(dut):
    bench = await setup(dut, SEED + 4, name="midstream", scan_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    picked = [Conversation(rng, "m0", client_port=0, server_port=1),
              Conversation(rng, "m1", ipv6=True, timestamps=True, client_port=1, server_port=1,
                           tags=("ad",))]
    for conversation in picked:
        conversation.clean = False
    await bench.run([[conversation.data(0, 300)] for conversation in picked])
    await bench.set_midstream(True)
    scripts = []
    for conversation in picked:
        script = [conversation.data(0, 500), conversation.data(1, 700), conversation.data(0, 40),
                  conversation.ack(1), conversation.data(1, 1400), conversation.data(0, 1000)]
        scripts.append(script)
    await bench.run(scripts)
    await bench.set_midstream(False)
    late = Conversation(rng, "late", client_port=0, server_port=0)
    late.clean = False
    scripts = [[late.data(0, 100)],
               [picked[0].data(0, 200), picked[0].fin(0), picked[0].data(1, 64),
                picked[0].fin(1)]]
    await bench.run(scripts)
    await bench.finish()


@cocotb.test()
async def lanes_and_other_port(dut):
    bench = await setup(dut, SEED + 5, name="lanes", scan_ready=0.8, pt_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    conversations = []
    scripts = []
    for index in range(scaled(24)):
        client_port, server_port = ((0, 1), (1, 0))[index & 1]
        conversation = random_conversation(rng, f"x{index}", client_port=client_port,
                                           server_port=server_port)
        conversations.append(conversation)
        scripts.append(exchange(rng, conversation, 2, "fin"))

    # first payload on the other port from the syn binds lane 1
    moved = Conversation(rng, "moved", client_port=0, server_port=0)
    conversations.append(moved)
    scripts.append(moved.handshake() + [moved.data(0, 500, port=1), moved.data(0, 700, port=1),
                                        moved.data(1, 300)])

    # a direction whose packet arrives on the other lane's port
    stray = Conversation(rng, "stray", client_port=0, server_port=1)
    stray.clean = False
    scripts.append(stray.handshake() + [stray.data(0, 300), stray.data(0, 200, port=1),
                                        stray.data(0, 100), stray.data(1, 400)])
    await bench.run(scripts)
    await bench.finish(conversations)


@cocotb.test()
async def reset_in_traffic(dut):
    bench = await setup(dut, SEED + 6, name="reset", scan_ready=0.8)
    await bench.bring_up()
    rng = bench.rng
    scripts = [exchange(rng, random_conversation(rng, f"a{index}"), 3, "open")
               for index in range(scaled(24))]
    task = cocotb.start_soon(bench.run(scripts))
    await ClockCycles(dut.clk, rng.randint(1500, 3000))
    task.cancel()
    for source in bench.sources:
        source.clear()
    bench.dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    await bench.reset(cycles=1)

    # a register access and a frame from the first cycle after reset
    started = bench.cycle
    first = Conversation(rng, "first", client_port=0, server_port=0)
    bench.send(first.syn())
    identity = await bench.read(B.ID)
    took = bench.cycle - started
    if identity != 0x43520100 or took > 12:
        bench.error(f"first access after reset: ID {identity:#x} after {took} cycles")
    cocotb.log.info(f"first register read after reset completed in {took} cycles")

    await bench.bring_up()
    conversations = [random_conversation(rng, f"b{index}") for index in range(scaled(16))]
    scripts = [exchange(rng, conversation, 2, "fin") for conversation in conversations]
    scripts.append([first.syn_ack(), first.ack(0), first.data(0, 64), first.data(1, 64)])
    await bench.run(scripts)
    await bench.finish(conversations)


@cocotb.test()
async def lazy_expiry(dut):
    bench = await setup(dut, SEED + 7, name="expiry")
    timeouts = {"idle_timeout": 40, "half_open_timeout": 10, "close_timeout": 10}
    await bench.bring_up(tick_cycles=64, timeouts=timeouts)
    rng = bench.rng
    half = Conversation(rng, "half", client_port=0, server_port=1)
    closed = Conversation(rng, "closed", client_port=1, server_port=1)
    idle = Conversation(rng, "idle", client_port=0, server_port=0)
    closed_script = closed.handshake() + [closed.data(0, 100), closed.data(1, 100),
                                          closed.fin(0), closed.fin(1), closed.ack(0)]
    await bench.run([[half.syn()], closed_script, idle.handshake()])
    await bench.quiesce()
    await ClockCycles(dut.clk, 64 * 60)

    again = Conversation(rng, "again", client=closed.endpoints[0], server=closed.endpoints[1],
                         client_port=1, server_port=1)
    await bench.run([[half.syn_ack()], [idle.data(0, 50)],
                     again.handshake() + [again.data(0, 80), again.data(1, 90)]])
    await bench.finish()


@cocotb.test()
async def expiry_aborts_open_streams(dut):
    bench = await setup(dut, SEED + 8, name="expiry_abort", known=("expiry_abort",))
    await bench.bring_up(tick_cycles=64, timeouts={"idle_timeout": 20})
    rng = bench.rng
    first = Conversation(rng, "open", client_port=0, server_port=1)
    await bench.run([first.handshake() + [first.data(0, 300), first.data(1, 200)]])
    await bench.quiesce()
    await ClockCycles(dut.clk, 64 * 40)
    second = Conversation(rng, "reopen", client=first.endpoints[0], server=first.endpoints[1],
                          client_port=0, server_port=1)
    await bench.run([second.handshake() + [second.data(0, 100)]])
    await bench.finish()


@cocotb.test()
async def expiry_aborts_open_streams_abort(dut):
    B.check_known("expiry_abort")


@cocotb.test()
async def fin_without_payload(dut):
    bench = await setup(dut, SEED + 9, name="fin_only")
    await bench.bring_up()
    rng = bench.rng
    conversation = Conversation(rng, "silent", client_port=0, server_port=1)
    script = conversation.handshake() + [conversation.data(0, 400), conversation.ack(1),
                                         conversation.fin(1), conversation.fin(0),
                                         conversation.ack(1)]
    await bench.run([script])
    await bench.finish([conversation])


def wire_rate_pauses(lengths, clock_hz=384e6, line_bps=100e9):
    # a frame of L bytes holds the wire for L + 20 byte times (preamble, start and gap)
    cycles_per_bit = clock_hz / line_bps
    owed = 0.0
    for length in lengths:
        beats = -(-length // 64)
        owed += (length + 20) * 8 * cycles_per_bit
        for _ in range(beats):
            yield False
        owed -= beats
        while owed >= 1.0:
            yield True
            owed -= 1.0
    while True:
        yield False


async def line_rate_run(bench, rate, per_port, results, test, target_missed):
    """Frames of 1,024 flows at 100 Gb/s on both ports, a share of them sent late."""
    rng = bench.rng
    flows = 1024
    conversations = []
    for index in range(flows):
        port = index & 1
        conversations.append(Conversation(rng, f"l{index}", client_port=port, server_port=port))
    await bench.run([conversation.handshake() for conversation in conversations], depth=32)
    await bench.quiesce()

    data = [[], []]
    sent_late = 0
    for port in (0, 1):
        group = [conversation for conversation in conversations if conversation.ports[0] == port]
        picks = []
        for _ in range(per_port):
            conversation = rng.choice(group)
            picks.append((conversation.name, conversation.data(0, rng.randint(65, 1518) - 54)))
        order = [item for _, item in picks]
        if rate:
            # a late frame goes behind one to three later frames of its own flow, so only
            # frames that have a successor in their flow can be chosen
            following = {}
            flow_of = {}
            for name, item in picks:
                following.setdefault(name, []).append(item)
                flow_of[id(item)] = name
            eligible = [item for items in following.values() for item in items[:-1]]
            chosen = rng.sample(eligible, min(len(eligible), round(rate * per_port)))
            for item in sorted(chosen, key=order.index):
                items = following[flow_of[id(item)]]
                later = items[items.index(item) + 1:]
                target = later[min(len(later), rng.randint(1, 3)) - 1]
                order.remove(item)
                order.insert(order.index(target) + 1, item)
            sent_late += len(chosen)
        data[port] = order
    bench.backpressure = [0, 0]
    bench.offered = [0, 0]
    before = [await bench.read_counter(f"backpressure{port}") for port in (0, 1)]
    beats = list(bench.accepted_beats)
    start = bench.cycle
    probe = None
    if top_probe.ENABLED:
        probe = top_probe.Probe(bench.dut)
        cocotb.start_soon(probe.run(bench))
    bench.measuring = True

    # frames arrive at 100 Gb/s wire rate, preamble and inter-frame gap included
    for port in (0, 1):
        lengths = [len(item.data) for item in data[port]]
        bench.sources[port].set_pause_generator(wire_rate_pauses(lengths))
    await bench.run([data[0], data[1]], depth=64)
    while any(source.queue_occupancy_frames or source.active for source in bench.sources):
        await RisingEdge(bench.dut.clk)
    for source in bench.sources:
        source.clear_pause_generator()
        source.pause = False
    bench.measuring = False
    cycles = bench.cycle - start
    after = [await bench.read_counter(f"backpressure{port}") for port in (0, 1)]
    counted = [after[port] - before[port] for port in (0, 1)]
    rates = [(bench.accepted_beats[port] - beats[port]) / cycles for port in (0, 1)]
    frames = per_port * 2
    out_of_order = sum(1 for item in bench.items[-frames:]
                       if item.outcome.pkt_class == L.CLASS_FUTURE)
    lines = [
        f"line rate at {round(rate * 100)}% out of order",
        f"flows {flows}, frames per port {per_port}, frame sizes 65 to 1518 bytes, "
        f"dram latency 120 cycles, scanner always ready",
        f"cycles {cycles}, accepted beats per cycle port0 {rates[0]:.3f} port1 {rates[1]:.3f}",
        f"ingress backpressure cycles (testbench) port0 {bench.backpressure[0]} "
        f"port1 {bench.backpressure[1]}",
        f"STAT_BACKPRESSURE0 {counted[0]}, STAT_BACKPRESSURE1 {counted[1]}",
        f"frames sent {frames}, frames sent late {sent_late} (each behind one to three later "
        f"frames of its flow), "
        f"frames classed out of order by the model {out_of_order}",
        "target: zero backpressure cycles, "
        + ("met" if not any(bench.backpressure) else "MISSED"),
        B.rerun_command(test),
    ]
    if probe:
        probe.stop()
        lines += probe.report()
        probe.write_series(results_file(results.replace(".txt", "_series.tsv")))
        probe.write_trace(results_file(results.replace(".txt", "_trace.tsv")))
    results_file(results).write_text("\n".join(lines) + "\n")
    for line in lines:
        cocotb.log.info(line)
    if counted != bench.backpressure:
        bench.error(f"STAT_BACKPRESSURE {counted} differs from the testbench count "
                    f"{bench.backpressure}")
    if any(bench.backpressure):
        target_missed(f"line rate missed: {bench.backpressure} backpressure cycles")
    await bench.finish(conversations[:40])


@cocotb.test()
async def line_rate(dut):
    bench = await setup(dut, SEED + 10, name="line_rate", known=("line_rate",))
    await bench.bring_up()
    await line_rate_run(bench, 0.0, scaled(1200), "line_rate.txt", "test_line_rate",
                        lambda text: bench.known_error("line_rate", text))


@cocotb.test()
async def line_rate_target(dut):
    B.check_known("line_rate")


async def measure(bench, conversation, length):
    item = conversation.data(0, length)
    offset = conversation.offset(0) - length
    await bench.run([[item]])
    await bench.quiesce(quiet=200)
    flow = item.outcome.flow
    flow_id = bench.binding.get(flow.number)
    lane = flow.sides[0].stream.lane
    arrived = bench.rx_last[item.port][item.index]
    delivered = bench.first_data.get((lane, (flow_id, 0), offset))
    if delivered is None:
        bench.error(f"latency packet at offset {offset} never reached lane {lane}")
        return None
    return delivered - arrived


def latency_lengths():
    """Payload lengths from one byte to a full frame, with those around every beat boundary.

    A data frame has 54 header bytes, so a payload of 64k - 54 bytes ends exactly at the end
    of ingress beat k, and one of 64k bytes fills scanner data beat k."""
    lengths = {1, 5, 53, 64, 168, 300, 500, 982, 1460}
    for beat in range(1, 24):
        lengths |= {64 * beat - 55, 64 * beat - 54, 64 * beat - 53}
        lengths |= {64 * beat - 1, 64 * beat, 64 * beat + 1}
    return sorted(length for length in lengths if 1 <= length <= 1460)


@cocotb.test()
async def latency(dut):
    bench = await setup(dut, SEED + 11, name="latency", ctx_latency=8)
    await bench.bring_up()
    rng = bench.rng
    target = Conversation(rng, "target", client_port=0, server_port=0)
    await bench.run([target.handshake() + [target.data(0, 200)]])
    await bench.quiesce()

    # every length on the cached flow, each packet after the block went quiet
    samples = 5 if MEASURE else 3
    lengths = latency_lengths()
    worst = {}
    hits_before = await bench.read_counter("fcache_hits")
    for _ in range(samples):
        for length in lengths:
            value = await measure(bench, target, length)
            if value is not None:
                worst[length] = max(worst.get(length, value), value)
    hits = await bench.read_counter("fcache_hits") - hits_before
    measured = samples * len(lengths)
    if hits != measured:
        bench.error(f"record cache hits {hits} of {measured} packets, the flow was not cached")

    others = [Conversation(rng, f"o{index}", client_port=0, server_port=0) for index in range(320)]
    await bench.run([conversation.handshake() + [conversation.data(0, 100)]
                     for conversation in others], depth=16)
    await bench.quiesce()
    hits_before = await bench.read_counter("fcache_hits")
    missing = [await measure(bench, target, 500)]
    hits_missing = await bench.read_counter("fcache_hits") - hits_before

    missed = {length: value for length, value in worst.items() if value > 48}
    figures = ", ".join(f"{length} {value}" for length, value in sorted(worst.items()))
    lines = [
        "latency, last beat at s0_rx to first data byte at m0_scan, context mode, scanner "
        "ready, context returned 8 cycles after each burst",
        f"record and context slot cached, worst of {samples} per payload length "
        f"(bytes cycles): {figures}",
        f"worst over {len(lengths)} lengths from 1 to 1,460 bytes: "
        f"{max(worst.values()) if worst else None} cycles "
        f"(record cache hits {hits} of {measured})",
        f"context slot missing (320 other directions in between), 500 bytes: {missing} cycles "
        f"(record cache hits {hits_missing} of 1)",
        "target: 48 cycles cached at every length, "
        + ("met" if worst and len(worst) == len(lengths) and not missed else
           "MISSED at " + ", ".join(f"{length} bytes ({value})"
                                    for length, value in sorted(missed.items()))),
        B.rerun_command("test_latency"),
    ]
    results_file("latency.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        cocotb.log.info(line)
    if missed:
        bench.error(f"latency target of 48 cycles missed with record and context cached: "
                    + ", ".join(f"{length} bytes {value}" for length, value in
                                sorted(missed.items())))
    await bench.finish([target])


# tests of features that are not built yet


@cocotb.test()
async def out_of_order_delivery(dut):
    bench = await setup(dut, SEED + 12, features=FULL_DESIGN, name="reorder", scan_ready=0.8)
    await bench.bring_up()
    rng = bench.rng
    conversations = []
    scripts = []
    for index in range(scaled(16)):
        conversation = random_conversation(rng, f"o{index}", client_port=0, server_port=0)
        conversations.append(conversation)
        script = conversation.handshake()
        body = [conversation.data(0, rng.randint(100, 1200)) for _ in range(6)]
        order = list(range(len(body)))
        rng.shuffle(order)
        script += [body[position] for position in order]
        script.append(conversation.data(1, 100))
        script.append(conversation.fin(0))
        script.append(conversation.fin(1))
        scripts.append(script)
    await bench.run(scripts)
    await bench.finish(conversations)


@cocotb.test()
async def other_port_delivery(dut):
    bench = await setup(dut, SEED + 13, features=FULL_DESIGN, name="other_port")
    await bench.bring_up()
    rng = bench.rng
    stray = Conversation(rng, "stray", client_port=0, server_port=1)
    await bench.run([stray.handshake() + [stray.data(0, 300), stray.data(0, 200, port=1),
                                          stray.data(0, 100), stray.data(1, 400), stray.fin(0),
                                          stray.fin(1)]])
    await bench.finish([stray])


@cocotb.test()
async def free_gauges(dut):
    bench = await setup(dut, SEED + 14, name="gauges")
    await bench.bring_up(pool=4096, nodes=2048, seg_log2=9)
    conversation = Conversation(bench.rng, "g", client_port=0, server_port=0)
    await bench.run([conversation.handshake() + [conversation.data(0, 100)]])
    await bench.quiesce()
    expected = {"free_blocks": 4096, "free_nodes": 2048, "free_seg_arrays": 512}
    for name, value in expected.items():
        seen = await bench.read_counter(name)
        if seen != value:
            bench.error(f"gauge {name}: {seen}, expected {value} with nothing buffered")
    await bench.finish()


@cocotb.test()
async def fragment_delivery(dut):
    bench = await setup(dut, SEED + 15, features=FULL_DESIGN, name="fragments")
    await bench.bring_up()
    rng = bench.rng
    scripts = []
    for index, ipv6 in enumerate((False, True)):
        conversation = Conversation(rng, f"f{index}", ipv6=ipv6, client_port=index,
                                    server_port=index)
        scripts.append(conversation.handshake() + [conversation.data(0, 100)]
                       + conversation.fragments(0, 1400, 400) + [conversation.data(0, 100)])
    await bench.run(scripts)
    await bench.finish()


@cocotb.test()
async def aging_sweep(dut):
    bench = await setup(dut, SEED + 16, features=FULL_DESIGN, name="sweep",
                        known=("sweep_abort",))
    await bench.bring_up(tick_cycles=64, timeouts={"idle_timeout": 20})
    rng = bench.rng
    conversations = [Conversation(rng, f"s{index}", client_port=index & 1,
                                  server_port=index & 1) for index in range(4)]
    await bench.run([conversation.handshake() + [conversation.data(0, 100)]
                     for conversation in conversations])
    await bench.quiesce()

    # The sweep runs only between the quiescence waits, which would count its reads. At 20
    # cycles a bucket it keeps up with a 120-cycle DRAM, so the deadline of one table pass holds.
    interval = 20
    await bench.write(B.SWEEP_INTERVAL, interval)
    await ClockCycles(dut.clk, 64 * 22 + 64 + 1024 * interval + 1000 + 200)
    await bench.write(B.SWEEP_INTERVAL, 0)
    bench.model.sweep(bench.now())
    await bench.finish()


@cocotb.test()
async def aging_sweep_abort(dut):
    B.check_known("sweep_abort")


@cocotb.test()
async def pressure_flush(dut):
    bench = await setup(dut, SEED + 17, features=FULL_DESIGN, name="pressure")
    await bench.bring_up(pool=256)
    await bench.write(0x0220, 100)
    await bench.write(0x0224, 150)
    rng = bench.rng
    scripts = []
    for index in range(8):
        conversation = Conversation(rng, f"p{index}", client_port=0, server_port=0)
        script = conversation.handshake() + [conversation.data(0, 100)]
        for hole in range(4):
            script.append(conversation.raw(0, seq_delta=3000 * (hole + 1),
                                           payload=rng.randbytes(1400)))
        scripts.append(script)
    await bench.run(scripts)
    await bench.quiesce()
    status = await bench.read(B.STATUS)
    interrupts = await bench.read(B.INT_STATUS)
    if not interrupts & 4:
        bench.error(f"INT_STATUS.PRESSURE not set (STATUS {status:#x})")
    events = await bench.pop_events()
    if not any(event[0] == L.EVENT_PRESSURE_FLUSH for event in events):
        bench.error("no EVENT_PRESSURE_FLUSH")
    if bench.errors:
        raise AssertionError("; ".join(bench.errors[:8]))


# out-of-order path


def settle(bench):
    return bench.settle()


async def reorder_traffic(dut, seed, name, rate):
    # the scanner also pauses for up to 400 cycles, so drains and cut-through queue up behind it
    bench = await setup(dut, seed, features=FULL_DESIGN, name=name, scan_ready=0.8,
                        pt_ready=0.9, ctx_latency=30, scan_pauses=(1 / 1500, 50, 400))
    await bench.bring_up()
    rng = bench.rng
    conversations = []
    scripts = []
    for index in range(scaled(24)):
        conversation = random_conversation(rng, f"{name}{index}", timestamps=False)
        conversations.append(conversation)
        script = conversation.handshake()
        for side, count in ((0, rng.randint(10, 40)), (1, rng.randint(4, 16))):
            script += reordered(rng, conversation, side, count, rate, resend=0.05,
                                other_port=0.05)
        ending = rng.choice(("fin", "fin", "fin", "rst", "open"))
        if ending == "fin":
            script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
        elif ending == "rst":
            # a reset may find data still buffered, which is then flushed with gaps
            script.append(conversation.rst(rng.randint(0, 1)))
            conversation.clean = False
        scripts.append(script)
    await bench.run(scripts)
    await bench.quiesce()
    cocotb.log.info(f"scanner paused {[lane.paused_cycles for lane in bench.lanes]} cycles")
    await bench.finish(conversations)


@cocotb.test()
async def reorder_5(dut):
    await reorder_traffic(dut, SEED + 20, "reorder5", 0.05)


@cocotb.test()
async def reorder_10(dut):
    await reorder_traffic(dut, SEED + 21, "reorder10", 0.10)


def spans(conversation, side, ranges, note="range"):
    return [conversation.at(side, start, bytes(conversation.body[side][start:end]), note)
            for start, end in ranges]


def with_body(conversation, lengths):
    """Gives a conversation the payload of each side up front, so frames can be cut from it."""
    conversation.body = [conversation.payload(length) for length in lengths]
    return conversation


def finish_body(conversation, side):
    # the script's next sequence number moves to the end of the body
    length = len(conversation.body[side])
    conversation.sent[side] = bytearray(conversation.body[side])
    conversation.next[side] = (conversation.isn[side] + 1 + length) & 0xFFFFFFFF


@cocotb.test()
async def fill_cases(dut):
    bench = await setup(dut, SEED + 22, features=FULL_DESIGN, name="fill_cases", scan_ready=0.8)
    await bench.bring_up()
    rng = bench.rng
    cases = {
        "narrow": [(0, 500), (2000, 2500), (500, 1200), (1200, 2000)],
        "fill": [(0, 500), (2000, 2500), (500, 2000)],
        "prepend": [(0, 500), (2000, 2500), (1500, 2000), (500, 1500), (2500, 3300)],
        "append": [(0, 500), (2000, 2500), (2500, 3300), (500, 2000)],
        "merge": [(0, 500), (2000, 2500), (3000, 3500), (2500, 3000), (500, 2000)],
        "new": [(0, 500), (2000, 2500), (4000, 4500), (3000, 3300), (500, 2000),
                (2500, 3000), (3300, 4000)],
    }
    conversations = []
    scripts = []
    for index, (name, ranges) in enumerate(cases.items()):
        conversation = with_body(Conversation(rng, name, client_port=index & 1,
                                              server_port=index & 1), (max(end for _, end in
                                                                           ranges), 0))
        script = conversation.handshake() + spans(conversation, 0, ranges, name)
        finish_body(conversation, 0)
        script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
        conversations.append(conversation)
        scripts.append(script)
    await bench.run(scripts)
    for case in ("narrow", "append", "prepend", "fill", "merge"):
        if not bench.model.segment_cases[case]:
            bench.error(f"the stimulus never reaches the {case} case in the model")
    await bench.finish(conversations)


@cocotb.test()
async def merge_racing_drain(dut):
    bench = await setup(dut, SEED + 23, features=FULL_DESIGN, name="merge_race")
    await bench.bring_up()
    rng = bench.rng
    conversations = []
    head = 1000
    body_end = head + 20 * 1400
    for delay in (0, 20, 60, 120, 180, 260, 400, 700):
        conversation = with_body(Conversation(rng, f"race{delay}", client_port=0,
                                              server_port=0), (body_end + 2400, 0))
        conversations.append(conversation)
        await bench.run([conversation.handshake()
                         + spans(conversation, 0, [(0, 100)])
                         + spans(conversation, 0, [(start, start + 1400) for start in
                                                   range(head, body_end, 1400)])
                         + spans(conversation, 0, [(body_end + 1000, body_end + 2400)])])
        await settle(bench)

        # the fill makes the head segment deliverable, the merge lands while it drains
        bench.send(spans(conversation, 0, [(100, head)], "fill")[0])
        await ClockCycles(dut.clk, delay)
        bench.send(spans(conversation, 0, [(body_end, body_end + 1000)], "merge")[0])
        await settle(bench)
        finish_body(conversation, 0)
        await bench.run([[conversation.fin(0), conversation.fin(1), conversation.ack(0)]])
    await bench.finish(conversations)


def flipped(data, positions):
    out = bytearray(data)
    for position in positions:
        out[position] ^= 0xA5
    return bytes(out)


@cocotb.test()
async def retransmission_differs(dut):
    bench = await setup(dut, SEED + 24, features=FULL_DESIGN, name="differ", scan_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    first = Conversation(rng, "first_wins", client_port=0, server_port=0)
    last = Conversation(rng, "last_wins", client_port=1, server_port=1)
    await bench.set_policy(3, last.endpoints[1][0], 32, last_wins=True)
    await bench.set_policy(5, "10.0.0.0", 8, last_wins=False)
    start = 1000
    stop = start + 15 * 1400
    scripts = []
    for conversation in (first, last):
        with_body(conversation, (stop + 1000, 0))
        conversation.clean = False
        script = conversation.handshake()
        script += spans(conversation, 0, [(start + 1400 * index, start + 1400 * (index + 1))
                                          for index in range(15)])
        body = conversation.body[0]

        # start, middle, end and more than 70 blocks into the segment, then past its end
        for low, high in ((start, start + 100), (start + 9000, start + 9200),
                          (stop - 100, stop), (start + 72 * 256 + 40, start + 72 * 256 + 240)):
            changed = flipped(body[low:high], range(3, high - low, 17))
            script.append(conversation.at(0, low, changed, "differ"))
        script.append(conversation.at(0, stop - 50, flipped(body[stop - 50:stop + 300], [10]),
                                      "differ past the end"))
        script.append(conversation.at(0, start + 500, body[start + 500:start + 900], "equal"))
        script += spans(conversation, 0, [(stop + 300, stop + 1000), (0, start)])
        finish_body(conversation, 0)
        script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
        scripts.append(script)
    await bench.run(scripts)
    differ = [event for event in bench.model.events if event.kind == L.EVENT_RETRANS_DIFFER]
    if len(differ) != 10:
        bench.error(f"the model raises {len(differ)} EVENT_RETRANS_DIFFER, the stimulus "
                    f"asks for 10")
    await bench.finish()


@cocotb.test()
async def retransmission_differs_deep(dut):
    bench = await setup(dut, SEED + 34, features=FULL_DESIGN, name="differ_deep",
                        scan_ready=0.9)
    await bench.bring_up()
    await bench.set_quota(961)
    rng = bench.rng
    conversation = Conversation(rng, "deep", client_port=0, server_port=0)
    await bench.set_policy(2, conversation.endpoints[1][0], 32, last_wins=True)
    start = 1000
    blocks = 900
    stop = start + 256 * blocks
    with_body(conversation, (stop + 1000, 0))
    conversation.clean = False
    body = conversation.body[0]
    script = conversation.handshake() + [conversation.ack(1)] + spans(conversation, 0, [(0, 100)])
    script += spans(conversation, 0, [(low, min(low + 1400, stop))
                                      for low in range(start, stop, 1400)])
    await bench.run([script])
    await settle(bench)

    # a leaf holds 31 blocks: block 72 in the third leaf, across leaves 3 and 4, across 20 and
    # 21, and the last leaf
    script = []
    for low, high in ((start + 72 * 256 + 40, start + 72 * 256 + 240),
                      (start + 93 * 256 - 100, start + 93 * 256 + 100),
                      (start + 620 * 256 - 700, start + 620 * 256 + 700),
                      (start + 897 * 256, start + 898 * 256)):
        script.append(conversation.at(0, low, flipped(body[low:high], range(1, high - low, 29)),
                                      "deep differ"))
    script.append(conversation.at(0, start + 80 * 256, body[start + 80 * 256:start + 81 * 256],
                                  "deep equal"))
    script.append(conversation.at(0, stop - 50, flipped(body[stop - 50:stop + 300], [20]),
                                  "differ past the end"))
    await bench.run([script])
    await settle(bench)
    script = spans(conversation, 0, [(stop + 300, stop + 1000), (100, start)])
    finish_body(conversation, 0)
    script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
    await bench.run([script])
    differ = [event for event in bench.model.events if event.kind == L.EVENT_RETRANS_DIFFER]
    if len(differ) != 5:
        bench.error(f"the model raises {len(differ)} EVENT_RETRANS_DIFFER, the stimulus asks for 5")
    await bench.finish()


@cocotb.test()
async def rst_with_eight_segments(dut):
    bench = await setup(dut, SEED + 25, features=FULL_DESIGN, name="rst_eight", scan_ready=0.8)
    await bench.bring_up()
    rng = bench.rng
    conversation = with_body(Conversation(rng, "rst8", client_port=0, server_port=1),
                             (20000, 6000))
    conversation.clean = False
    script = conversation.handshake() + spans(conversation, 0, [(0, 300)])
    script += spans(conversation, 1, [(0, 200)])
    script += spans(conversation, 0, [(1000 + 2000 * index, 1000 + 2000 * index
                                       + rng.randint(1, 1400)) for index in range(8)])
    script += spans(conversation, 1, [(1000, 1500), (3000, 3100), (4000, 5000)])
    ninth = spans(conversation, 0, [(18000, 18100)], "ninth")
    await bench.run([script + ninth])
    await settle(bench)
    conversation.next[1] = (conversation.isn[1] + 1 + 200) & 0xFFFFFFFF
    reconnect = Conversation(rng, "after_rst", client=conversation.endpoints[0],
                             server=conversation.endpoints[1], client_port=0, server_port=1)
    # tshark numbers both connections of the 5-tuple as one stream, so it cannot follow this one
    reconnect.clean = False
    await bench.run([[conversation.rst(1)] + reconnect.handshake()
                     + [reconnect.data(0, 700), reconnect.data(1, 300)]])
    await bench.finish([reconnect])


@cocotb.test()
async def wrap_hole_scale_14(dut):
    bench = await setup(dut, SEED + 26, features=FULL_DESIGN, name="wrap14", scan_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    conversation = Conversation(rng, "wrap", client_port=0, server_port=1, wscale=(14, 14),
                                client_isn=(1 << 32) - 3000, server_isn=(1 << 32) - 700)
    with_body(conversation, (9000, 3000))
    script = conversation.handshake()
    script += spans(conversation, 0, [(0, 1000), (5000, 6400), (1500, 2500)])
    script += spans(conversation, 1, [(0, 300), (1200, 2600)])
    await bench.run([script])
    await settle(bench)
    script = spans(conversation, 0, [(2500, 3900), (1000, 1500), (3900, 5000), (6400, 9000)])
    script += spans(conversation, 1, [(300, 1200), (2600, 3000)])
    finish_body(conversation, 0)
    finish_body(conversation, 1)
    script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
    await bench.run([script])
    await bench.finish([conversation])


@cocotb.test()
async def fill_steps_aside(dut):
    bench = await setup(dut, SEED + 27, features=FULL_DESIGN, name="step_aside",
                        ctx_latency=100)
    await bench.bring_up()
    rng = bench.rng
    conversations = []
    for round_index in range(6):
        scripts = []
        for index in range(4):
            conversation = with_body(Conversation(rng, f"aside{round_index}_{index}",
                                                  client_port=0, server_port=0), (6000, 0))
            conversations.append(conversation)
            await bench.run([conversation.handshake()])
            # the fill follows a cut-through burst whose context is still owed, so it waits in
            # the side queue while the segment it completes becomes a drain
            scripts.append(spans(conversation, 0, [(0, 600), (2000, 3400), (3400, 4800),
                                                   (600, 2000), (4800, 6000)]))
        await bench.run(scripts, depth=8)
        await settle(bench)
    for conversation in conversations:
        finish_body(conversation, 0)
    await bench.run([[conversation.fin(0), conversation.fin(1), conversation.ack(0)]
                     for conversation in conversations])
    await bench.finish(conversations)


@cocotb.test()
async def overlap_waits_for_store(dut):
    bench = await setup(dut, SEED + 28, features=FULL_DESIGN, name="overlap_wait",
                        dram_ready=0.3, scan_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    first = Conversation(rng, "wait_first", client_port=0, server_port=0)
    last = Conversation(rng, "wait_last", client_port=1, server_port=1)
    await bench.set_policy(0, last.endpoints[1][0], 32, last_wins=True)
    scripts = []
    for conversation in (first, last):
        with_body(conversation, (12000, 0))
        conversation.clean = False
        body = conversation.body[0]
        script = conversation.handshake() + spans(conversation, 0, [(0, 200)])
        for low in (1000, 4000, 7000):
            # the second frame overlaps bytes the first one may not have written yet
            script += spans(conversation, 0, [(low, low + 1400)])
            script.append(conversation.at(0, low + 800,
                                          flipped(body[low + 800:low + 2200], [5, 300, 590]),
                                          "overlap"))
        script += spans(conversation, 0, [(200, 1000), (2200, 4000), (4800, 7000),
                                          (7800, 12000)])
        finish_body(conversation, 0)
        script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
        scripts.append(script)
    await bench.run(scripts)
    await bench.finish()


@cocotb.test()
async def scattered_pool_single_connection(dut):
    bench = await setup(dut, SEED + 29, features=FULL_DESIGN, name="scattered")
    await bench.bring_up(pool=2048)
    rng = bench.rng

    # churn: segments stored and drained in random order leave the free list shuffled
    churn = []
    for index in range(16):
        conversation = Conversation(rng, f"churn{index}", client_port=index & 1,
                                    server_port=index & 1, timestamps=False)
        script = conversation.handshake()
        script += reordered(rng, conversation, 0, 24, 0.3, sizes=(200, 1460), delay=(2, 12))
        script += [conversation.fin(0), conversation.fin(1)]
        churn.append(script)
    await bench.run(churn)
    await settle(bench)

    # one connection paced at 10 Gb/s, a tenth of its frames late
    single = Conversation(rng, "single", client_port=0, server_port=0, timestamps=False)
    await bench.run([single.handshake() + [single.ack(1)]])
    frames = reordered(rng, single, 0, scaled(300), 0.10, sizes=(1400, 1460), delay=(1, 8))
    bench.sources[0].set_pause_generator(
        wire_rate_pauses([len(item.data) for item in frames], line_bps=10e9))
    await bench.run([frames], depth=64)
    while bench.sources[0].queue_occupancy_frames or bench.sources[0].active:
        await RisingEdge(dut.clk)
    # the generator can be cut off in a pause, which would hold the source paused
    bench.sources[0].clear_pause_generator()
    bench.sources[0].pause = False
    await settle(bench)

    # a long drain of blocks scattered over the pool
    start = single.offset(0)
    single.body = [bytes(single.sent[0]) + single.payload(300 * 256 + 100), b""]
    long_frames = spans(single, 0, [(low, min(low + 1400, len(single.body[0])))
                                    for low in range(start + 100, len(single.body[0]), 1400)])
    await bench.run([long_frames], depth=16)
    await settle(bench)
    fill = spans(single, 0, [(start, start + 100)], "fill")[0]
    lane = bench.lanes[0]
    beats_before = lane.data_beats
    probe = None
    if top_probe.ENABLED:
        probe = top_probe.DrainProbe(dut, lane=0)
        cocotb.start_soon(probe.run())
    sent_at = bench.cycle
    bench.send(fill)
    await settle(bench)
    if probe is not None:
        probe.stop()
        probe.write(results_file("drain_probe.tsv"), 0, len(probe.rows))
        results_file("drain_probe.txt").write_text("\n".join(probe.report()) + "\n")
    flow = fill.outcome.flow
    flow_id = bench.binding.get(flow.number)
    cycles = [cycle for (lane_index, key, _), cycle in bench.first_data.items()
              if lane_index == 0 and key == (flow_id, 0) and cycle >= sent_at]
    drained = lane.data_beats - beats_before
    lines = ["drain of one direction over a scattered pool (2,048 blocks after churn)",
             f"segment of {len(single.body[0]) - start - 100} bytes behind a 100-byte hole, "
             f"dram latency 120 cycles, scanner always ready"]
    if cycles and drained:
        span = max(cycles) - min(cycles) + 1
        lines.append(f"data beats {drained} in {span} cycles from the first to the last, "
                     f"{drained / span:.3f} beats per cycle (lane rate 1)")
    else:
        lines.append("drain not seen at the scanner")
    lines.append(B.rerun_command("test_scattered_pool_single_connection"))
    results_file("drain_rate.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        cocotb.log.info(line)
    finish_body(single, 0)
    await bench.run([[single.fin(0), single.fin(1), single.ack(0)]])
    await bench.finish([single])


@cocotb.test()
async def latency_during_drains(dut):
    bench = await setup(dut, SEED + 35, features=FULL_DESIGN, name="latency_during_drains")
    await bench.bring_up(pool=8192, nodes=4096)
    await bench.set_quota(961)
    rng = bench.rng

    # five directions of lane 0 buffer 210,000 bytes each behind a 100-byte hole
    length = 210000
    long = [with_body(Conversation(rng, f"long{index}", client_port=0, server_port=0,
                                   timestamps=False), (length + 200, 0)) for index in range(5)]
    others = [Conversation(rng, f"short{index}", client_port=0, server_port=0, timestamps=False)
              for index in range(32)]
    scripts = []
    for conversation in long:
        script = conversation.handshake() + [conversation.ack(1)]
        script += spans(conversation, 0, [(0, 100)])
        script += spans(conversation, 0, [(low, min(low + 1400, length + 200))
                                          for low in range(200, length + 200, 1400)])
        scripts.append(script)
    scripts += [conversation.handshake() + [conversation.data(0, 200)] for conversation in others]
    await bench.run(scripts, depth=16)
    await settle(bench)

    # the fills release the drains, in-order packets of the other flows follow every 120 cycles
    released = bench.cycle
    fills = [spans(conversation, 0, [(100, 200)], "fill")[0] for conversation in long]
    for fill in fills:
        bench.send(fill)
    probes = []
    for _ in range(scaled(140)):
        conversation = rng.choice(others)
        offset = conversation.offset(0)
        item = conversation.data(0, rng.randint(65, 1518) - 54)
        probes.append((item, offset))
        bench.send(item)
        await ClockCycles(dut.clk, 120)
    await settle(bench)

    drained = []
    for fill in fills:
        flow_id = bench.binding.get(fill.outcome.flow.number)
        drained += [cycle for (lane, key, offset), cycle in bench.first_data.items()
                    if lane == 0 and key == (flow_id, 0) and offset >= 100]
    window = (min(drained), max(drained)) if drained else (released, released)
    during = []
    after = []
    for item, offset in probes:
        flow_id = bench.binding.get(item.outcome.flow.number)
        delivered = bench.first_data.get((0, (flow_id, 0), offset))
        if delivered is None:
            bench.error(f"{item}: payload at offset {offset} never reached lane 0")
            continue
        arrived = bench.rx_last[0][item.index]
        (during if window[0] <= arrived <= window[1] else after).append(delivered - arrived)
    drain_bytes = len(long) * (length + 100)
    lines = [
        "in-order latency of other flows while drains of about 1 MiB run on their lane",
        f"drains {len(long)} x {length + 100} bytes = {drain_bytes} bytes on lane 0, "
        f"first to last drained beat {window[1] - window[0]} cycles",
        f"probes {len(probes)} in-order packets of 32 other directions, one every 120 cycles, "
        f"frames of 65 to 1518 bytes, dram latency 120 cycles, scanner always ready",
        f"last beat at s0_rx to first data byte at m0_scan during the drains: "
        + (f"worst {max(during)}, median {sorted(during)[len(during) // 2]} cycles over "
           f"{len(during)} packets" if during else "no packet arrived during the drains"),
        "after the drains: " + (f"worst {max(after)} cycles over {len(after)} packets"
                                if after else "none"),
        "target: reported only",
        B.rerun_command("test_latency_during_drains"),
    ]
    results_file("latency_during_drains.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        cocotb.log.info(line)
    if not during:
        bench.error("no probe arrived while the drains ran, the latency was not measured")

    for conversation in long:
        finish_body(conversation, 0)
    await bench.run([[conversation.fin(0), conversation.fin(1), conversation.ack(0)]
                     for conversation in long + others])
    await bench.finish(long + others)


# measured targets of the out-of-order path, full length under CRO_MEASURE=1
MEASURE = os.environ.get("CRO_MEASURE", "0") == "1"


async def line_rate_out_of_order(dut, seed, rate):
    percent = round(rate * 100)
    bench = await setup(dut, seed, features=FULL_DESIGN, name=f"line_rate_ooo{percent}")
    await bench.bring_up()
    per_port = scaled(1200) if MEASURE else scaled(300)
    await line_rate_run(bench, rate, per_port, f"line_rate_ooo{percent}.txt",
                        f"test_line_rate_out_of_order[{percent}]", bench.error)


@cocotb.test()
async def line_rate_ooo5(dut):
    await line_rate_out_of_order(dut, SEED + 30, 0.05)


@cocotb.test()
async def line_rate_ooo10(dut):
    await line_rate_out_of_order(dut, SEED + 31, 0.10)


@cocotb.test()
async def block_fill(dut):
    await run_block_fill(dut, SEED, "block_fill", "test_block_fill")


@cocotb.test()
async def block_fill_2024(dut):
    # the stimulus of CRO_SEED 2024, whose drains stop behind filled holes
    await run_block_fill(dut, 2024, "block_fill_2024", "test_block_fill_seed_2024")


async def run_block_fill(dut, seed, name, test):
    bench = await setup(dut, seed + 32, features=FULL_DESIGN, name=name, scan_ready=0.9)
    pool = 8192
    nodes = 16384
    seg_log2 = 10
    await bench.bring_up(pool=pool, nodes=nodes, seg_log2=seg_log2)
    rng = bench.rng
    flows = scaled(256) if MEASURE else scaled(48)
    conversations = []
    scripts = []
    later = []
    for index in range(flows):
        conversation = Conversation(rng, f"b{index}", client_port=index & 1,
                                    server_port=index & 1, timestamps=False)
        holes = rng.randint(1, 8)
        lengths = [rng.randint(64, 1460) for _ in range(holes)]
        gaps = [rng.randint(1, 1460) for _ in range(holes)]
        with_body(conversation, (sum(lengths) + sum(gaps) + 100, 0))
        ranges = []
        position = 100
        for length, gap in zip(lengths, gaps):
            ranges.append((position + gap, position + gap + length))
            position += gap + length
        ends = [100] + [end for _, end in ranges[:-1]]
        fills = [(end, start) for end, (start, _) in zip(ends, ranges)]
        script = conversation.handshake() + spans(conversation, 0, [(0, 100)])
        script += spans(conversation, 0, ranges, "segment")
        conversations.append(conversation)
        scripts.append(script)
        later.append(spans(conversation, 0, fills, "fill"))
    await bench.run(scripts)
    await settle(bench)

    model = bench.model
    segments = [segment for flow in model.flows.values() for side in flow.sides
                for segment in side.array.segments]
    payload = sum(len(segment.data) for segment in segments)
    free_blocks = await bench.read_counter("free_blocks")
    free_nodes = await bench.read_counter("free_nodes")
    free_arrays = await bench.read_counter("free_seg_arrays")
    allocated = 256 * (pool - free_blocks)
    ratio = payload / allocated if allocated else 0.0
    lines = [
        "block fill, segments uniform from 64 to 1460 bytes, 1 to 8 holes per flow",
        f"flows {flows}, segments {len(segments)}, payload bytes buffered {payload}",
        f"allocated block bytes 256 x (POOL_BLOCKS {pool} - STAT_FREE_BLOCKS {free_blocks}) = "
        f"{allocated}, blocks by the placement rules {model.held_blocks()}",
        f"payload over allocated block bytes {100 * ratio:.1f}%",
        f"index-node bytes 256 x (NODE_COUNT {nodes} - STAT_FREE_NODES {free_nodes}) = "
        f"{256 * (nodes - free_nodes)}",
        f"segment-array bytes 256 x (2^SEG_ARRAYS {1 << seg_log2} - STAT_FREE_SEG_ARRAYS "
        f"{free_arrays}) = {256 * ((1 << seg_log2) - free_arrays)}",
        "target: at least 80%, " + ("met" if ratio >= 0.80 else "MISSED"),
        B.rerun_command(test),
    ]
    results_file(f"{name}.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        cocotb.log.info(line)
    if ratio < 0.80:
        bench.error(f"block fill {100 * ratio:.1f}% is below the 80% target")
    await bench.check_gauges()

    await bench.run(later)
    for conversation in conversations:
        finish_body(conversation, 0)
    await bench.run([[conversation.fin(0), conversation.fin(1), conversation.ack(0)]
                     for conversation in conversations])
    await bench.finish(conversations)


@cocotb.test()
async def quota_and_pool(dut):
    bench = await setup(dut, SEED + 33, features=FULL_DESIGN, name="quota_pool", scan_ready=0.9)
    await bench.bring_up(pool=256)

    # the reset watermarks would start pressure flushes at the first allocation of this pool
    await bench.write(B.LOW_WATERMARK, 0)
    await bench.write(B.HIGH_WATERMARK, 0)
    rng = bench.rng

    # quota: two segments of four blocks, then a third store crosses DIR_QUOTA
    await bench.set_quota(8)
    quota = with_body(Conversation(rng, "quota", client_port=1, server_port=1), (8000, 0))
    quota.clean = False
    await bench.run([quota.handshake() + spans(quota, 0, [(0, 100), (1000, 2024), (4000, 5024)])])
    await settle(bench)
    await bench.run([spans(quota, 0, [(7000, 7100), (5024, 7000), (7100, 8000)])])
    finish_body(quota, 0)
    await bench.run([[quota.fin(0), quota.fin(1), quota.ack(0)]])
    await settle(bench)
    await bench.check_gauges()

    # pool: eight segments of 32 full blocks take all 256, then appends find it empty
    await bench.set_quota(961)
    pool = with_body(Conversation(rng, "pool", client_port=0, server_port=0), (90000, 0))
    pool.clean = False
    script = pool.handshake() + [pool.ack(1)] + spans(pool, 0, [(0, 100)])
    for index in range(8):
        low = 10000 * (index + 1)
        script += spans(pool, 0, [(start, min(start + 1400, low + 8192))
                                  for start in range(low, low + 8192, 1400)])
    await bench.run([script])
    await settle(bench)
    await bench.run([spans(pool, 0, [(18192, 18292), (28192, 28242), (10000, 10100)], "empty")])
    await settle(bench)
    await bench.check_gauges()
    pool.next[0] = (pool.isn[0] + 1 + 100) & 0xFFFFFFFF
    await bench.run([[pool.rst(0)]])
    refused = [event for event in bench.model.events if event.kind == L.EVENT_POOL_EMPTY]
    flushed = [event for event in bench.model.events if event.kind == L.EVENT_QUOTA_FLUSH]
    if len(refused) != 1 or len(flushed) != 1:
        bench.error(f"the model raises {len(flushed)} quota flushes and {len(refused)} "
                    f"EVENT_POOL_EMPTY, the stimulus asks for one each")
    await bench.finish()


@cocotb.test()
async def owed_gap(dut):
    bench = await setup(dut, SEED + 42, features=FULL_DESIGN, name="owed_gap", scan_ready=0.9)
    await bench.bring_up(pool=256)
    await bench.write(B.LOW_WATERMARK, 0)
    await bench.write(B.HIGH_WATERMARK, 0)
    await bench.set_quota(961)
    rng = bench.rng

    # eight segments of 32 full blocks take the whole pool
    pool = with_body(Conversation(rng, "pool", client_port=0, server_port=0), (90000, 0))
    pool.clean = False
    script = pool.handshake() + [pool.ack(1)] + spans(pool, 0, [(0, 100)])
    for index in range(8):
        low = 10000 * (index + 1)
        script += spans(pool, 0, [(start, min(start + 1400, low + 8192))
                                  for start in range(low, low + 8192, 1400)])
    await bench.run([script])
    await settle(bench)

    # in-order bytes from the other port find no block: skipped under a marker the record
    # keeps, which the next cut-through carries; a refused fin ends its stream
    cut = with_body(Conversation(rng, "owed_cut", client_port=0, server_port=0), (900, 600))
    cut.clean = False
    stored = with_body(Conversation(rng, "owed_store", client_port=1, server_port=1), (900, 0))
    stored.clean = False
    script = cut.handshake() + spans(cut, 0, [(0, 100)]) + spans(cut, 1, [(0, 100)])
    script += [cut.at(0, 100, bytes(cut.body[0][100:600]), "refused", port=1),
               cut.at(1, 100, bytes(cut.body[1][100:600]), "refused fin", port=1,
                      flags="FPA")]
    script += stored.handshake() + spans(stored, 0, [(0, 100)])
    script += [stored.at(0, 100, bytes(stored.body[0][100:500]), "refused", port=0)]
    await bench.run([script])
    await settle(bench)
    await bench.run([spans(cut, 0, [(600, 700)], "marked cut")])
    await settle(bench)

    # once the pool is free again, the marker goes into a new array with the next store
    pool.next[0] = (pool.isn[0] + 1 + 100) & 0xFFFFFFFF
    await bench.run([[pool.rst(0)]])
    await settle(bench)
    await bench.run([[stored.at(0, 500, bytes(stored.body[0][500:600]), "marked store", port=0)]])
    await settle(bench)
    await bench.check_gauges()
    streams = [side.stream for flow in bench.model.flows.values() for side in flow.sides
               if side.stream is not None]
    marked = [stream for stream in streams if len(stream.runs) == 2 and stream.runs[1].gap
              and stream.runs[0].end == 100 and stream.runs[1].offset in (500, 600)]
    ended = [stream for stream in streams if stream.end == "end_of_stream"
             and stream.end_offset == 100]
    refused = [event for event in bench.model.events if event.kind == L.EVENT_POOL_EMPTY]
    if len(marked) != 2 or len(ended) != 1 or len(refused) != 1:
        bench.error(f"the model has {len(marked)} marked streams, {len(ended)} refused fins and "
                    f"{len(refused)} EVENT_POOL_EMPTY, the stimulus asks for 2, 1 and 1")
    await bench.finish()


@cocotb.test()
async def recreate_with_buffered_data(dut):
    # an expired flow with segments behind holes in both directions, recreated by a syn
    bench = await setup(dut, SEED + 41, features=FULL_DESIGN, name="recreate_buffered",
                        scan_ready=0.9)
    await bench.bring_up(tick_cycles=64, timeouts={"idle_timeout": 20})
    rng = bench.rng
    old = with_body(Conversation(rng, "expired", client_port=0, server_port=1), (4000, 3000))
    old.clean = False
    script = old.handshake() + spans(old, 0, [(0, 300), (1000, 1600), (2500, 2700)])
    script += spans(old, 1, [(0, 200), (1200, 1500)])
    await bench.run([script])
    await settle(bench)
    await ClockCycles(dut.clk, 64 * 40)
    reconnect = Conversation(rng, "recreated", client=old.endpoints[0], server=old.endpoints[1],
                             client_port=0, server_port=1)
    # tshark numbers both connections of the 5-tuple as one stream
    reconnect.clean = False
    await bench.run([reconnect.handshake() + [reconnect.data(0, 500), reconnect.data(1, 300)]])
    await settle(bench)
    await bench.check_gauges()
    await bench.finish()


# stream ends and connection rules

async def fin_after_drain(dut, seed, name, ending):
    bench = await setup(dut, seed, features=FULL_DESIGN, name=name)
    await bench.bring_up(tick_cycles=64, timeouts={"idle_timeout": 40})
    rng = bench.rng
    conversation = with_body(Conversation(rng, name, client_port=0, server_port=0), (700, 100))
    script = conversation.handshake() + spans(conversation, 1, [(0, 100)])
    script += spans(conversation, 0, [(400, 700), (0, 400)])
    await bench.run([script])
    await settle(bench)

    # the array that the drain returned is gone, and the fin must still close the direction
    finish_body(conversation, 0)
    finish_body(conversation, 1)
    await bench.run([[conversation.fin(0, 40)]])
    await settle(bench)
    if ending == "fin":
        await bench.run([[conversation.fin(1), conversation.ack(0)]])
        await bench.finish([conversation])
        return
    conversation.clean = False
    await ClockCycles(dut.clk, 64 * 60)
    await bench.run([[conversation.data(1, 50)]])
    await bench.finish()


# flow table, stash and pool limits

def key_hasher(bench, table_log2=10):
    key1, key2, index = bench.hash_keys
    return Hasher({"hash_key1": key1, "hash_key2": key2, "hash_key_index": index,
                   "bucket_log2": table_log2})


def key_of(item):
    # the key the model parsed from the frame when it was sent
    return L.flow_key_t.pack(item.outcome.desc["key"])


def bucket_bits(bench, value, table_log2=10):
    mask = (1 << table_log2) - 1
    first, second = (toeplitz(key, L.HASH_KEY_W, value, L.flow_key_t.width, 32) & mask
                     for key in bench.hash_keys[:2])
    return first | (second << table_log2)


def endpoints_in_buckets(bench, rng, bucket1, bucket2, table_log2=10):
    """IPv4 endpoints whose flow key has the two buckets given, solved over the port bits.

    The Toeplitz hash is linear in its input, so the ports that give the wanted bucket bits are
    found by elimination over GF(2) with the addresses held fixed."""
    wanted = bucket1 | (bucket2 << table_log2)
    rows = [[bucket_bits(bench, 1 << bit, table_log2), 1 << bit] for bit in range(32)]
    pivots = {}
    for position in range(2 * table_log2):
        found = next((index for index, row in enumerate(rows)
                      if index not in pivots.values() and row[0] >> position & 1), None)
        if found is None:
            continue
        pivots[position] = found
        for index, row in enumerate(rows):
            if index != found and row[0] >> position & 1:
                row[0] ^= rows[found][0]
                row[1] ^= rows[found][1]
    spare = [row[1] for row in rows if not row[0]]
    while True:
        low, high = sorted(rng.sample(range(1, 1 << 24), 2))
        base = (((10 << 24) | low) << 64) | (((10 << 24) | high) << 32)
        target = wanted ^ bucket_bits(bench, base, table_log2)
        solution = 0
        for position, index in pivots.items():
            if target >> position & 1:
                target ^= rows[index][0]
                solution ^= rows[index][1]
        if target:
            continue
        for combination in spare:
            if rng.random() < 0.5:
                solution ^= combination
        client_port, server_port = solution >> 16, solution & 0xFFFF
        if client_port and server_port:
            client = str(ipaddress.IPv4Address((10 << 24) | low))
            server = str(ipaddress.IPv4Address((10 << 24) | high))
            return (client, client_port), (server, server_port)


@cocotb.test()
async def new_flow_beside_full_buckets(dut):
    # three buckets A, B and C hold twelve flows, and every key has two of them as its buckets
    bench = await setup(dut, SEED + 43, name="full_buckets")
    await bench.bring_up(table=True)
    bench.dram_quiet = False
    rng = bench.rng
    hasher = key_hasher(bench)
    first, second, third = rng.sample(range(1024), 3)
    pairs = ([(first, second)] * 4 + [(second, third)] * 4 + [(third, first)] * 4
             + [(first, second), (first, third)])
    table = bench.model.table
    for number, (bucket1, bucket2) in enumerate(pairs):
        client, server = endpoints_in_buckets(bench, rng, bucket1, bucket2)
        conversation = Conversation(rng, f"k{number}", client=client, server=server)
        item = conversation.syn()
        await bench.run([[item]])
        value = key_of(item)
        if hasher(value)[:2] != (bucket1, bucket2):
            bench.error(f"flow {number}: key hashes to buckets {hasher(value)[:2]}, "
                        f"{(bucket1, bucket2)} asked for")
        home = table.home.get(value)
        wanted = ("stash",) if number >= 12 else ("bucket", bucket1)
        if home != wanted:
            bench.error(f"flow {number}: the model places it in {home}, the case needs {wanted}")
        if not await bench.wait_verdicts(10000):
            occupancy = await bench.read_counter("stash_occupancy")
            bench.error(f"SYN {number + 1} (buckets {bucket1} and {bucket2}) has no verdict "
                        f"10,000 cycles after it was sent, STAT_STASH_OCCUPANCY {occupancy}")
            raise AssertionError("; ".join(bench.errors[:8]))
    await bench.finish()


@cocotb.test()
async def fin_after_drain_closes(dut):
    await fin_after_drain(dut, SEED + 80, "fin_drained", "fin")


@cocotb.test()
async def fin_after_drain_expires(dut):
    await fin_after_drain(dut, SEED + 81, "fin_drained_expiry", "expiry")


@cocotb.test()
async def payload_beyond_reached_fin(dut):
    bench = await setup(dut, SEED + 82, features=FULL_DESIGN, name="beyond_reached_fin")
    await bench.bring_up()
    rng = bench.rng
    conversation = Conversation(rng, "beyond_reached", client_port=1, server_port=1)
    conversation.clean = False
    script = conversation.handshake() + [conversation.data(0, 100), conversation.fin(0)]
    script.append(conversation.raw(0, payload=rng.randbytes(30), note="beyond the fin"))
    script += [conversation.data(1, 60), conversation.fin(1), conversation.ack(0)]
    await bench.run([script])
    beyond = [event for event in bench.model.events if event.kind == L.EVENT_OUT_OF_WINDOW]
    if len(beyond) != 1:
        bench.error(f"the model raises {len(beyond)} EVENT_OUT_OF_WINDOW, the stimulus asks "
                    f"for 1")
    await bench.finish()


@cocotb.test()
async def payload_beyond_held_fin(dut):
    bench = await setup(dut, SEED + 83, features=FULL_DESIGN, name="beyond_held_fin")
    await bench.bring_up()
    rng = bench.rng
    conversation = with_body(Conversation(rng, "beyond_held", client_port=0, server_port=0),
                             (400, 0))
    conversation.clean = False
    script = conversation.handshake() + spans(conversation, 0, [(0, 100)])
    script.append(conversation.at(0, 400, b"", "held fin", flags="FA"))
    script += spans(conversation, 0, [(300, 400)])
    script.append(conversation.at(0, 420, rng.randbytes(30), "beyond the held fin"))
    script += spans(conversation, 0, [(100, 300)], "fill")
    await bench.run([script])
    await settle(bench)

    # both fins close the flow, and a syn on its 5-tuple deletes it
    finish_body(conversation, 0)
    conversation.next[0] = (conversation.next[0] + 1) & 0xFFFFFFFF
    await bench.run([[conversation.data(1, 50), conversation.fin(1)]])
    await settle(bench)
    reconnect = Conversation(rng, "after_held", client=conversation.endpoints[0],
                             server=conversation.endpoints[1], client_port=0, server_port=0)
    reconnect.clean = False
    await bench.run([reconnect.handshake() + [reconnect.data(0, 200)]])
    beyond = [event for event in bench.model.events if event.kind == L.EVENT_OUT_OF_WINDOW]
    if len(beyond) != 1:
        bench.error(f"the model raises {len(beyond)} EVENT_OUT_OF_WINDOW, the stimulus asks "
                    f"for 1")
    await bench.finish()


def model_stream(item, side):
    return item.outcome.flow.sides[side].stream


def check_end(bench, stream, offset, refusals, kind=L.EVENT_OUT_OF_WINDOW):
    """Checks that the model ends the stream at offset and raises the refusals asked for."""
    raised = sum(1 for event in bench.model.events if event.kind == kind)
    if stream.end != END_OF_STREAM or stream.end_offset != offset or raised != refusals:
        bench.error(f"the model ends the stream with {stream.end} at {stream.end_offset} and "
                    f"raises {raised} events {kind}, the stimulus asks for end_of_stream at "
                    f"{offset} and {refusals}")


async def delete_closed(bench, conversation):
    # a syn on the 5-tuple of the closed flow deletes it
    reconnect = Conversation(bench.rng, f"{conversation.name}_again",
                             client=conversation.endpoints[0], server=conversation.endpoints[1],
                             ipv6=conversation.ipv6, client_port=conversation.ports[0],
                             server_port=conversation.ports[1])
    reconnect.clean = False
    await bench.run([reconnect.handshake() + [reconnect.data(0, 200)]])


async def fin_below_held(dut, seed, name, port, held, refused, fills, length, held_fin=None):
    bench = await setup(dut, seed, features=FULL_DESIGN, name=name)
    await bench.bring_up()
    conversation = with_body(Conversation(bench.rng, name, ipv6=True, client_port=port,
                                          server_port=port), (length, 60))
    conversation.clean = False
    first = spans(conversation, 0, [(0, 100)])
    script = conversation.handshake() + [conversation.ack(1)] + first
    script += spans(conversation, 0, held, "held")
    if held_fin is not None:
        script.append(conversation.at(0, held_fin, b"", "held fin", flags="FA"))
    script += [conversation.at(0, start, bytes(conversation.body[0][start:end]),
                               "fin below held", flags="FA") for start, end in refused]
    if held_fin is not None:
        script.append(conversation.at(0, held_fin, b"", "held fin again", flags="FA"))
    script += spans(conversation, 0, fills, "fill")
    await bench.run([script])
    await settle(bench)

    finish_body(conversation, 0)
    ending = spans(conversation, 1, [(0, 60)])
    finish_body(conversation, 1)
    if held_fin is None:
        ending.append(conversation.fin(0))
    else:
        conversation.next[0] = (conversation.next[0] + 1) & 0xFFFFFFFF
    ending += [conversation.fin(1), conversation.ack(0)]
    await bench.run([ending])
    await settle(bench)
    await delete_closed(bench, conversation)
    check_end(bench, model_stream(first[0], 0), length, len(refused))
    await bench.finish()


@cocotb.test()
async def fin_below_held_payload(dut):
    await fin_below_held(dut, SEED + 90, "fin_below_payload", 0, [(420, 450)], [(350, 400)],
                         [(100, 350), (350, 420)], 450)


@cocotb.test()
async def fin_below_held_fin_only(dut):
    await fin_below_held(dut, SEED + 91, "fin_below_fin_only", 1, [(420, 450)], [(400, 400)],
                         [(100, 420)], 450)


@cocotb.test()
async def fin_below_held_across(dut):
    await fin_below_held(dut, SEED + 92, "fin_below_across", 0, [(400, 430)], [(400, 400)],
                         [(100, 400)], 430)


@cocotb.test()
async def fin_below_held_cut(dut):
    await fin_below_held(dut, SEED + 93, "fin_below_cut", 1, [(420, 450)], [(100, 200)],
                         [(100, 420)], 450)


@cocotb.test()
async def fin_below_held_inside(dut):
    await fin_below_held(dut, SEED + 94, "fin_below_inside", 0, [(400, 450)],
                         [(380, 420), (420, 420)], [(100, 400)], 450)


@cocotb.test()
async def fin_below_held_between(dut):
    await fin_below_held(dut, SEED + 101, "fin_below_between", 1, [(300, 350), (420, 450)],
                         [(300, 350), (350, 350)], [(100, 300), (350, 420)], 450)


@cocotb.test()
async def fin_below_held_fin(dut):
    await fin_below_held(dut, SEED + 95, "fin_below_fin", 1, [], [(400, 400)], [(100, 500)],
                         500, held_fin=500)


async def held_fin_reached(dut, seed, name, port, way):
    bench = await setup(dut, seed, features=FULL_DESIGN, name=name)
    rng = bench.rng
    fin, end, refusals, kind = 1081, 1081, 0, L.EVENT_OUT_OF_WINDOW
    if way == "refused":
        fin, end, refusals, kind = 600, 100, 1, L.EVENT_POOL_EMPTY
    elif way == "quota":
        fin, end, refusals, kind = 4024, 4024, 1, L.EVENT_QUOTA_FLUSH

    # eight segments of 32 full blocks take the whole pool
    pool = None
    if way == "refused":
        await bench.bring_up(pool=256)
        await bench.write(B.LOW_WATERMARK, 0)
        await bench.write(B.HIGH_WATERMARK, 0)
        await bench.set_quota(961)
        pool = with_body(Conversation(rng, "pool", client_port=port ^ 1,
                                      server_port=port ^ 1), (90000, 0))
        pool.clean = False
        script = pool.handshake() + [pool.ack(1)] + spans(pool, 0, [(0, 100)])
        for index in range(8):
            low = 10000 * (index + 1)
            script += spans(pool, 0, [(start, min(start + 1400, low + 8192))
                                      for start in range(low, low + 8192, 1400)])
        await bench.run([script])
        await settle(bench)
    else:
        await bench.bring_up()
    if way == "quota":
        await bench.set_quota(8)

    conversation = with_body(Conversation(rng, name, ipv6=True, client_port=port,
                                          server_port=port), (fin, 10))
    conversation.clean = False
    first = spans(conversation, 0, [(0, 100)])
    script = conversation.handshake() + [conversation.ack(1)] + spans(conversation, 1, [(0, 10)])
    script += first
    if way == "quota":
        script += spans(conversation, 0, [(1000, 2024), (3000, 4024)], "held")
    script.append(conversation.at(0, fin, b"", "held fin", flags="FA"))
    if way in ("cut", "other_lane", "refused"):
        lane = port ^ 1 if way in ("other_lane", "refused") else port
        script.append(conversation.at(0, 100, bytes(conversation.body[0][100:fin]), way,
                                      port=lane))
    elif way == "datagram":
        conversation.next[0] = (conversation.isn[0] + 1 + 100) & 0xFFFFFFFF
        script += conversation.fragments(0, fin - 100, 400)
    else:
        script += spans(conversation, 0, [(2100, 2400)], "over the quota")
    await bench.run([script])
    await settle(bench)

    finish_body(conversation, 0)
    finish_body(conversation, 1)
    conversation.next[0] = (conversation.next[0] + 1) & 0xFFFFFFFF
    await bench.run([[conversation.fin(1), conversation.ack(0)]])
    await settle(bench)
    if pool is not None:
        pool.next[0] = (pool.isn[0] + 1 + 100) & 0xFFFFFFFF
        await bench.run([[pool.rst(0)]])
        await settle(bench)
    await delete_closed(bench, conversation)
    check_end(bench, model_stream(first[0], 0), end, refusals, kind)
    await bench.finish()


@cocotb.test()
async def held_fin_reached_cut(dut):
    await held_fin_reached(dut, SEED + 96, "held_fin_cut", 0, "cut")


@cocotb.test()
async def held_fin_reached_other_lane(dut):
    await held_fin_reached(dut, SEED + 97, "held_fin_other_lane", 1, "other_lane")


@cocotb.test()
async def held_fin_reached_refused(dut):
    await held_fin_reached(dut, SEED + 98, "held_fin_refused", 0, "refused")


@cocotb.test()
async def held_fin_reached_quota(dut):
    await held_fin_reached(dut, SEED + 99, "held_fin_quota", 1, "quota")


@cocotb.test()
async def held_fin_reached_datagram(dut):
    await held_fin_reached(dut, SEED + 100, "held_fin_datagram", 0, "datagram")

@cocotb.test()
async def syn_window_unscaled(dut):
    bench = await setup(dut, SEED + 84, features=FULL_DESIGN, name="syn_window")
    await bench.bring_up()
    rng = bench.rng
    conversation = with_body(Conversation(rng, "syn_window", client_port=0, server_port=1,
                                          wscale=(7, 7)), (3300, 0))
    conversation.clean = False
    script = [conversation.syn(), conversation.syn_ack(window=1000), conversation.ack(0)]
    script += spans(conversation, 0, [(0, 100), (3100, 3200)])

    # the responder's first ack after its syn-ack scales its window
    script.append(conversation.item(1, conversation.frame(1, "A", window=1000), "ack"))
    script += spans(conversation, 0, [(3100, 3200)], "scaled")
    script += spans(conversation, 0, [(start, min(start + 1400, 3100))
                                      for start in range(100, 3100, 1400)] + [(3200, 3300)])
    finish_body(conversation, 0)
    script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
    await bench.run([script])
    outside = [event for event in bench.model.events if event.kind == L.EVENT_OUT_OF_WINDOW]
    if len(outside) != 1:
        bench.error(f"the model raises {len(outside)} EVENT_OUT_OF_WINDOW, the stimulus asks "
                    f"for 1")
    await bench.finish()


@cocotb.test()
async def simultaneous_open_options(dut):
    bench = await setup(dut, SEED + 85, features=FULL_DESIGN, name="simultaneous_open")
    await bench.bring_up()
    rng = bench.rng
    conversation = Conversation(rng, "simultaneous", client_port=0, server_port=0,
                                wscale=(7, None), window=1000)
    conversation.clean = False
    stamp = conversation.ts[0]

    def frame(side, flags, note, options=(), **fields):
        return conversation.item(side, conversation.frame(side, flags, options=list(options),
                                                          **fields), note)

    # only the first syn carries the scale and timestamp options
    isn0, isn1 = conversation.isn
    script = [frame(0, "S", "syn", [("WScale", 7), ("Timestamp", (stamp, 0))], seq=isn0, ack=0),
              frame(1, "S", "syn", seq=isn1, ack=0)]
    conversation.next = [(isn0 + 1) & 0xFFFFFFFF, (isn1 + 1) & 0xFFFFFFFF]
    script += [frame(0, "SA", "syn-ack", [("WScale", 7), ("Timestamp", (stamp + 1, 0))],
                     seq=isn0),
               frame(1, "SA", "syn-ack", seq=isn1),
               frame(0, "A", "ack", [("Timestamp", (stamp + 2, 0))]),
               frame(1, "A", "ack")]
    script.append(conversation.raw(1, seq_delta=4900, payload=rng.randbytes(100),
                                   note="beyond an unscaled window", options=[]))

    # timestamps were not agreed, so an older TSval is no PAWS failure
    for value in (stamp + 3000, stamp + 2000):
        payload = rng.randbytes(100)
        script.append(frame(0, "PA", "data", [("Timestamp", (value, 0))], payload=payload))
        conversation.sent[0] += payload
        conversation.next[0] = (conversation.next[0] + len(payload)) & 0xFFFFFFFF
    script += [frame(0, "FA", "fin", [("Timestamp", (stamp + 3001, 0))]),
               frame(1, "FA", "fin", ack=conversation.next[0] + 1)]
    await bench.run([script])
    kinds = Counter(event.kind for event in bench.model.events)
    if kinds[L.EVENT_OUT_OF_WINDOW] != 1 or kinds[L.EVENT_PAWS]:
        bench.error(f"the model raises {kinds[L.EVENT_OUT_OF_WINDOW]} EVENT_OUT_OF_WINDOW and "
                    f"{kinds[L.EVENT_PAWS]} EVENT_PAWS, the stimulus asks for 1 and 0")
    await bench.finish()


@cocotb.test()
async def syn_data_established(dut):
    bench = await setup(dut, SEED + 86, features=FULL_DESIGN, name="syn_data")
    await bench.bring_up(tick_cycles=16,
                         timeouts={"idle_timeout": 300000, "half_open_timeout": 30})
    rng = bench.rng
    conversation = Conversation(rng, "syn_data", client_port=0, server_port=1)
    script = [conversation.syn(length=100), conversation.syn_ack(length=60),
              conversation.ack(0), conversation.data(0, 200), conversation.data(1, 300)]
    await bench.run([script])
    await bench.quiesce()

    # past the half-open timeout, well inside the idle one
    await ClockCycles(dut.clk, 16 * 75)
    await bench.run([[conversation.data(0, 100), conversation.fin(0), conversation.fin(1),
                      conversation.ack(0)]])
    states = [bench.model.flows[key].direction(index)["state"]
              for key in bench.model.flows for index in (0, 1)]
    if len(bench.model.all_flows) != 1 or bench.model.counters["flows_deleted"]:
        bench.error(f"the model deletes the flow (directions {states}), the stimulus asks for "
                    f"both directions established")
    await bench.finish([conversation])


@cocotb.test()
async def backpressure_while_paused(dut):
    bench = await setup(dut, SEED + 44, name="paused")
    await bench.bring_up()
    await bench.write(B.CTRL, 0)
    if await bench.read(B.STATUS) & B.STATUS_READY:
        bench.error("STATUS.READY reads 1 with CTRL.ENABLE 0")

    # a frame held at s0_rx for 200 cycles of the pause
    conversation = Conversation(bench.rng, "paused", client_port=0, server_port=0)
    accepted = bench.accepted_beats[0]
    bench.send(conversation.syn())
    await ClockCycles(dut.clk, 200)
    if bench.accepted_beats[0] != accepted:
        bench.error("s0_rx took a beat while CTRL.ENABLE was 0")

    # the bench counts only from the end of the write, so up to two cycles in which the write
    # was performed but not yet answered may count as well
    await bench.write(B.CTRL, 1)
    bench.measuring = True
    await bench.run([[conversation.syn_ack(1), conversation.ack(0)]])
    await bench.quiesce()
    bench.measuring = False
    for port in (0, 1):
        seen = await bench.read_counter(f"backpressure{port}")
        if seen > bench.backpressure[port] + 2:
            bench.error(f"STAT_BACKPRESSURE{port}: {seen}, the bench saw "
                        f"{bench.backpressure[port]} cycles of s{port}_rx_tvalid high and "
                        f"tready low while STATUS.READY was 1")
    await bench.finish([conversation])


@cocotb.test()
async def stash_slot_of_deleted_flow(dut):
    # zero keys put every flow in buckets 0 and 1, so flows 9 to 72 go to the stash
    bench = await setup(dut, SEED + 45, name="stash_delete")
    quick = {"idle_timeout": 4, "half_open_timeout": 4, "close_timeout": 4}
    await bench.bring_up(handles=128, tick_cycles=16, timeouts=quick, hash_keys=(0, 0, 0),
                         table=True)
    bench.dram_quiet = False
    rng = bench.rng
    table = bench.model.table
    conversations = [Conversation(rng, f"s{number}", client_port=number & 1,
                                  server_port=number & 1) for number in range(76)]
    created = []
    for conversation in conversations:
        item = conversation.syn()
        await bench.run([[item]])
        if item.outcome.reason == L.REASON_NONE:
            created.append((conversation, key_of(item)))
        if not await bench.wait_verdicts(10000):
            bench.error(f"{conversation.name}: no verdict for its SYN within 10,000 cycles")
            raise AssertionError("; ".join(bench.errors[:8]))
    if len(created) != 72 or table.stash_used() != 64:
        bench.error(f"the model creates {len(created)} flows with {table.stash_used()} in the "
                    f"stash, the case needs 72 and 64")

    # the last four flows created are touched after they expired, which deletes them
    await ClockCycles(dut.clk, 200)
    last = created[-4:]
    for conversation, value in last:
        if table.home.get(value) != ("stash",):
            bench.error(f"{conversation.name}: not in the stash in the model")
    await bench.run([[conversation.ack(0)] for conversation, _ in last])
    if not await bench.wait_verdicts(10000):
        bench.error("no verdict for the ACKs of the expired flows within 10,000 cycles")
    for name in ("idle_timeout", "half_open_timeout", "close_timeout"):
        quick[name] = 300000
    await bench.write(B.IDLE_TIMEOUT, 300000)
    await bench.write(B.HALF_OPEN_TIMEOUT, 300000)
    await bench.write(B.CLOSE_TIMEOUT, 300000)
    bench.model.configure(**quick)
    await ClockCycles(dut.clk, 1000)
    occupancy = await bench.read_counter("stash_occupancy")
    if occupancy != table.stash_used():
        bench.error(f"STAT_STASH_OCCUPANCY {occupancy} after four stash flows were deleted, "
                    f"expected {table.stash_used()}")

    # four new keys find the freed slots
    for number in range(4):
        conversation = Conversation(rng, f"n{number}", client_port=0, server_port=0)
        await bench.run([[conversation.syn()]])
        if not await bench.wait_verdicts(10000):
            bench.error(f"{conversation.name}: no verdict for its SYN within 10,000 cycles")
            raise AssertionError("; ".join(bench.errors[:8]))
    await bench.finish()


async def run_largest(bench, **sizes):
    await bench.bring_up(**sizes)
    rng = bench.rng
    pool = sizes["pool"]
    conversations = []
    scripts = []
    for number in range(4):
        conversation = with_body(Conversation(rng, f"p{number}", client_port=number & 1,
                                              server_port=number & 1), (3000, 600))
        conversations.append(conversation)
        script = conversation.handshake() + spans(conversation, 0, [(0, 1000)])
        if number == 0:
            # one segment stored behind a hole
            script += spans(conversation, 0, [(2000, 3000)])
        scripts.append(script)
    await bench.run(scripts)
    await settle(bench)
    await bench.check_gauges()
    held = pool - await bench.read_counter("free_blocks")
    if held != bench.model.held_blocks() or not held:
        bench.error(f"{held} blocks held with a segment behind a hole, the model holds "
                    f"{bench.model.held_blocks()}")

    scripts = []
    for number, conversation in enumerate(conversations):
        script = spans(conversation, 0, [(1000, 2000)] if number == 0 else [(1000, 3000)])
        finish_body(conversation, 0)
        script += spans(conversation, 1, [(0, 600)])
        finish_body(conversation, 1)
        script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
        scripts.append(script)
    await bench.run(scripts)
    await bench.finish(conversations)


# in-order bytes that extend a draining head segment, well past the 961 blocks of one root

async def long_drain(dut, seed, name, own_port):
    bench = await setup(dut, seed, features=FULL_DESIGN, name=name,
                        scan_ready=0.4 if own_port else 1.0)
    await bench.bring_up()
    lane = int(own_port)
    conversation = Conversation(bench.rng, name, client_port=lane, server_port=lane,
                                timestamps=False)

    # The first segment goes to the other port and starts a drain. On the lane's own port the
    # later ones are stored behind it, because a scanner ready 40% of cycles keeps it running.
    script = conversation.handshake() + [conversation.data(0, 100)]
    script += [conversation.data(0, 1460, port=lane ^ 1)]
    segments = 360 if MEASURE else 186
    script += [conversation.data(0, 1460, port=lane if own_port else lane ^ 1)
               for _ in range(segments - 1)]
    await bench.run([script])
    await settle(bench)
    delivered = 100 + 1460 * segments
    _, _, stream = next(bench.model.streams())
    if len(stream.runs) != 1 or stream.delivered_end != delivered or bench.model.events:
        bench.error(f"the model delivers {stream.summary()} and raises {bench.model.events}, "
                    f"the stimulus asks for {delivered} bytes without a gap or an event")
    await bench.run([[conversation.fin(0), conversation.fin(1), conversation.ack(0)]])
    await bench.finish([conversation])


@cocotb.test()
async def drain_root_other_port(dut):
    await long_drain(dut, SEED + 43, "drain_root_other_port", own_port=False)


@cocotb.test()
async def drain_root_own_port(dut):
    await long_drain(dut, SEED + 44, "drain_root_own_port", own_port=True)


@cocotb.test()
async def largest_pool(dut):
    bench = await setup(dut, SEED + 46, features=FULL_DESIGN, name="largest_pool")
    await run_largest(bench, pool=1 << 23)


# every size register at the top of its range but TABLE_SIZE, whose clear sweep would take
# 2^22 cycles
@cocotb.test()
async def largest_sizes(dut):
    bench = await setup(dut, SEED + 47, features=FULL_DESIGN, name="largest_sizes")
    await run_largest(bench, pool=1 << 23, nodes=1 << 21, handles=1 << 22, seg_log2=18)
