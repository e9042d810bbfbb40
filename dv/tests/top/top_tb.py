import os

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cro_model import layout as L
from cro_model.top_model import FIRST_INTEGRATION, FULL_DESIGN

import top_bench as B
from top_bench import Bench, results_file
from top_traffic import Conversation, bypass_frames

SEED = int(os.environ.get("CRO_SEED", "12345"))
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


async def setup(dut, seed, features=FIRST_INTEGRATION, name="top", **options):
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

    lane = conversation("lane", server_port=1)
    scripts.append(lane.handshake() + [lane.data(0, 200), lane.data(0, 200, port=1),
                                       lane.data(0, 100)])
    for conv in (unknown, stateless, old, window, paws, inexact, future, lane, reset):
        conv.clean = False

    await bench.run(scripts)
    await bench.quiesce()

    # fill the handle space, then ask for two more once it is full, because the order in
    # which new flows of the two ports take the last handles is free
    fillers = []
    alive = len(bench.model.flows)
    for index in range(64 - alive + 2):
        filler = conversation(f"filler{index}", client_port=index & 1, server_port=index & 1)
        fillers.append([filler.syn()])
    await bench.run(fillers[:-2])
    await bench.quiesce()
    await bench.run(fillers[-2:])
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


@cocotb.test()
async def line_rate(dut):
    bench = await setup(dut, SEED + 10, name="line_rate", known=("line_rate",))
    await bench.bring_up()
    rng = bench.rng
    flows = 1024
    conversations = []
    for index in range(flows):
        port = index & 1
        conversations.append(Conversation(rng, f"l{index}", client_port=port, server_port=port))
    await bench.run([conversation.handshake() for conversation in conversations], depth=32)
    await bench.quiesce()

    per_port = scaled(1200)
    data = [[], []]
    for port in (0, 1):
        group = [conversation for conversation in conversations if conversation.ports[0] == port]
        for _ in range(per_port):
            conversation = rng.choice(group)
            data[port].append(conversation.data(0, rng.randint(65, 1518) - 54))
    bench.backpressure = [0, 0]
    bench.offered = [0, 0]
    before = [await bench.read_counter(f"backpressure{port}") for port in (0, 1)]
    beats = list(bench.accepted_beats)
    start = bench.cycle
    bench.measuring = True

    # frames arrive at 100 Gb/s wire rate, preamble and inter-frame gap included
    for port in (0, 1):
        lengths = [len(item.data) for item in data[port]]
        bench.sources[port].set_pause_generator(wire_rate_pauses(lengths))
    await bench.run([data[0], data[1]], depth=64)
    while any(source.queue_occupancy_frames or source.active for source in bench.sources):
        await RisingEdge(dut.clk)
    for source in bench.sources:
        source.clear_pause_generator()
    bench.measuring = False
    cycles = bench.cycle - start
    after = [await bench.read_counter(f"backpressure{port}") for port in (0, 1)]
    counted = [after[port] - before[port] for port in (0, 1)]
    rates = [(bench.accepted_beats[port] - beats[port]) / cycles for port in (0, 1)]
    frames = per_port * 2
    lines = [
        "line rate at 0% out of order",
        f"flows {flows}, frames per port {per_port}, frame sizes 65 to 1518 bytes, "
        f"dram latency 120 cycles, scanner always ready",
        f"cycles {cycles}, accepted beats per cycle port0 {rates[0]:.3f} port1 {rates[1]:.3f}",
        f"ingress backpressure cycles (testbench) port0 {bench.backpressure[0]} "
        f"port1 {bench.backpressure[1]}",
        f"STAT_BACKPRESSURE0 {counted[0]}, STAT_BACKPRESSURE1 {counted[1]}",
        f"frames sent {frames}",
        "target: zero backpressure cycles, "
        + ("met" if not any(bench.backpressure) else "MISSED"),
        B.rerun_command("test_line_rate"),
    ]
    results_file("line_rate.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        cocotb.log.info(line)
    if counted != bench.backpressure:
        bench.error(f"STAT_BACKPRESSURE {counted} differs from the testbench count "
                    f"{bench.backpressure}")
    if any(bench.backpressure):
        bench.known_error("line_rate", f"line rate missed: {bench.backpressure} backpressure "
                                       f"cycles")
    await bench.finish(conversations[:40])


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


@cocotb.test()
async def latency(dut):
    bench = await setup(dut, SEED + 11, name="latency", ctx_latency=20)
    await bench.bring_up()
    rng = bench.rng
    target = Conversation(rng, "target", client_port=0, server_port=0)
    await bench.run([target.handshake() + [target.data(0, 200)]])
    await bench.quiesce()
    hits_before = await bench.read_counter("fcache_hits")
    cached = [await measure(bench, target, 500) for _ in range(5)]
    hits = await bench.read_counter("fcache_hits") - hits_before

    others = [Conversation(rng, f"o{index}", client_port=0, server_port=0) for index in range(320)]
    await bench.run([conversation.handshake() + [conversation.data(0, 100)]
                     for conversation in others], depth=16)
    await bench.quiesce()
    hits_before = await bench.read_counter("fcache_hits")
    missing = [await measure(bench, target, 500)]
    hits_missing = await bench.read_counter("fcache_hits") - hits_before

    cached_ok = [value for value in cached if value is not None]
    lines = [
        "latency, last beat at s0_rx to first data byte at m0_scan, scanner ready",
        f"record and context slot cached: {cached_ok} cycles "
        f"(record cache hits {hits} of {len(cached)})",
        f"context slot missing (320 other directions in between): {missing} cycles "
        f"(record cache hits {hits_missing} of 1)",
        "target: 48 cycles cached, "
        + ("met" if cached_ok and max(cached_ok) <= 48 else "MISSED"),
        B.rerun_command("test_latency"),
    ]
    results_file("latency.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        cocotb.log.info(line)
    if not cached_ok or max(cached_ok) > 48:
        bench.error(f"latency target missed: {cached_ok} cycles with record and context cached")
    await bench.finish([target])


# tests of features that are not built yet


@cocotb.test()
async def out_of_order_delivery(dut):
    bench = await setup(dut, SEED + 12, features=FULL_DESIGN, name="reorder", scan_ready=0.8)
    await bench.bring_up()
    rng = bench.rng
    scripts = []
    for index in range(scaled(16)):
        conversation = random_conversation(rng, f"o{index}", client_port=0, server_port=0)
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
    await bench.finish()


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
    bench = await setup(dut, SEED + 16, features=FULL_DESIGN, name="sweep")
    await bench.bring_up(tick_cycles=64, timeouts={"idle_timeout": 20})
    await bench.write(0x0214, 1)
    rng = bench.rng
    conversations = [Conversation(rng, f"s{index}", client_port=index & 1,
                                  server_port=index & 1) for index in range(4)]
    await bench.run([conversation.handshake() + [conversation.data(0, 100)]
                     for conversation in conversations])
    await bench.quiesce()
    await ClockCycles(dut.clk, 64 * 22 + 64 + 1024 + 1000 + 200)
    bench.model.sweep(bench.now())
    await bench.finish()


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

