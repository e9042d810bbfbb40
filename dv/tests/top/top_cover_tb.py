import os

import cocotb
from scapy.layers.inet import TCP
from scapy.layers.inet6 import IPv6, IPv6ExtHdrRouting
from scapy.packet import Raw

from cro_model import layout as L
from cro_model.top_model import FULL_DESIGN

import top_bench as B
from top_bench import Bench
from top_traffic import MASK32, Conversation, Item, ethernet

SEED = int(os.environ.get("CRO_STIMULUS_SEED", os.environ.get("CRO_SEED", "12345")))
BLOCK = 256
# bits 25:24 of EVENT_QUOTA_FLUSH, 1 for a full segment index
ROOT_FULL_CAUSE = 1 << 24


async def setup(dut, seed, name, **options):
    bench = Bench(dut, seed=seed, features=FULL_DESIGN, name=name, **options)
    await bench.start()
    await bench.bring_up()
    return bench


def with_body(conversation, lengths):
    conversation.body = [conversation.payload(length) for length in lengths]
    return conversation


def spans(conversation, side, ranges, note="range"):
    return [conversation.at(side, start, bytes(conversation.body[side][start:end]), note)
            for start, end in ranges]


def finish_body(conversation, side):
    length = len(conversation.body[side])
    conversation.sent[side] = bytearray(conversation.body[side])
    conversation.next[side] = (conversation.isn[side] + 1 + length) & MASK32


def wrap_offset(conversation, side):
    return ((1 << 32) - conversation.isn[side] - 1) & MASK32


@cocotb.test()
async def wrap_each_scale(dut):
    bench = await setup(dut, SEED + 70, "wrap_scales", scan_ready=0.85)
    rng = bench.rng
    conversations = []
    scripts = []

    # in order, stored and filling packets across 2^32 under each scale
    for index, wscale in enumerate(((0, 0), (None, None), (3, 9), (13, 1))):
        conversation = Conversation(rng, f"wrap{index}", client_port=index & 1,
                                    server_port=(index >> 1) & 1, wscale=wscale,
                                    client_isn=(1 << 32) - 1500 - 200 * index,
                                    server_isn=(1 << 32) - 900 + 100 * index)
        with_body(conversation, (6000, 3000))
        edges = [wrap_offset(conversation, side) for side in (0, 1)]
        script = conversation.handshake()
        script += spans(conversation, 0, [(0, 800), (edges[0] - 300, 2700), (800, edges[0] - 300),
                                          (3000, 4400), (2700, 3000), (4400, 6000)])
        script += spans(conversation, 1, [(0, 300), (edges[1] - 200, 1800), (300, edges[1] - 200),
                                          (1800, 3000)])
        finish_body(conversation, 0)
        finish_body(conversation, 1)
        script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
        conversations.append(conversation)
        scripts.append(script)
    await bench.run(scripts)
    await bench.settle()

    # picked up in mid-stream, so neither direction knows its scale
    await bench.set_midstream(True)
    picked = Conversation(rng, "wrap_picked", client_port=0, server_port=1,
                          client_isn=(1 << 32) - 2000, server_isn=(1 << 32) - 600)
    picked.clean = False
    with_body(picked, (5000, 2000))
    edges = [wrap_offset(picked, side) for side in (0, 1)]
    script = spans(picked, 0, [(0, 500)]) + spans(picked, 1, [(0, 200)])
    script += spans(picked, 0, [(edges[0] - 100, 3000), (500, edges[0] - 100), (3000, 5000)])
    script += spans(picked, 1, [(edges[1] - 50, 1500), (200, edges[1] - 50), (1500, 2000)])
    await bench.run([script])
    await bench.set_midstream(False)
    finish_body(picked, 0)
    finish_body(picked, 1)
    await bench.run([[picked.fin(0), picked.fin(1), picked.ack(0)]])

    bins = bench.model.cover
    for name in ("scale 0", "scale 1 to 13", "unknown"):
        if not bins["Sequence wrap and window scale", name + ", crossing 2^32"]:
            bench.error(f"the stimulus never crosses 2^32 under {name} in the model")
    await bench.finish(conversations)


@cocotb.test()
async def root_node_full(dut):
    bench = await setup(dut, SEED + 71, "root_full", scan_ready=0.9)
    await bench.set_quota(961)
    rng = bench.rng
    conversation = Conversation(rng, "root", client_port=1, server_port=1)
    conversation.clean = False
    hole = 100
    chunk = 16 * BLOCK
    stride = chunk + BLOCK
    chunks = 32
    first = hole + BLOCK
    top = first + stride * chunks
    with_body(conversation, (top + 2000, 0))
    await bench.run([conversation.handshake() + [conversation.ack(1)]
                     + spans(conversation, 0, [(0, hole // 2)])])

    # chunks of one 16-block leaf, one block apart. Each filler adds a block to the tail leaf,
    # so the next chunk's leaf no longer fits behind it and every merge links one leaf
    script = []
    for index in range(chunks):
        low = first + stride * index
        pieces = [(start, start + 5 * BLOCK) for start in range(low, low + 15 * BLOCK, 5 * BLOCK)]
        script += spans(conversation, 0, pieces + [(low + 15 * BLOCK, low + chunk)])
        if 0 < index < chunks - 1:
            script += spans(conversation, 0, [(low - BLOCK, low)], "merge")
    await bench.run([script])
    await bench.settle()

    # one segment in each of 40 other directions pushes the array out of the cache, so the walk
    # reads its 31 leaves from DRAM
    others = [with_body(Conversation(rng, f"evict{index}", client_port=index & 1,
                                     server_port=index & 1), (1000, 0)) for index in range(40)]
    await bench.run([other.handshake() + spans(other, 0, [(0, 100)]) for other in others])
    await bench.settle()

    # the streams are opened first so that their context writes are done before the evictions.
    # A context write wins the port between the beats of a write-back and splits its burst, and
    # the shadow only trusts an array written back in one burst.
    await bench.run([spans(other, 0, [(500, 800)]) for other in others])
    await bench.settle()
    if not any(len(leaves) == 31 for leaves in bench.shadow.leaf_counts.values()):
        bench.error("the walk never read the full root's leaves from DRAM")

    # 31 leaves of about 17 blocks fill the root, so the last merge flushes with cause 1
    last = first + stride * (chunks - 1)
    outcome = bench.send(spans(conversation, 0, [(last - BLOCK, last)], "root full")[0])
    flushes = [event for event in outcome.events if event.kind == L.EVENT_QUOTA_FLUSH]
    if len(flushes) != 1 or flushes[0].detail & (3 << 24) != ROOT_FULL_CAUSE:
        bench.error(f"the model does not flush at a full root: events {outcome.events}")
    await bench.settle()

    script = spans(conversation, 0, [(top - BLOCK, top + 2000)])
    finish_body(conversation, 0)
    script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
    scripts = [script]
    for other in others:
        scripts.append(spans(other, 0, [(100, 500), (800, 1000)]))
        finish_body(other, 0)
        scripts[-1] += [other.fin(0), other.fin(1), other.ack(0)]
    await bench.run(scripts)
    await bench.finish(others)


def talk(conversation, rng):
    script = conversation.handshake()
    for _ in range(3):
        for side in (0, 1):
            script.append(conversation.data(side, rng.randint(1, 1400)))
    script += [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
    return script


@cocotb.test()
async def reset_idle(dut):
    bench = await setup(dut, SEED + 72, "reset_idle", scan_ready=0.9)
    rng = bench.rng
    before = [Conversation(rng, f"before{index}", client_port=index, server_port=index ^ 1)
              for index in (0, 1)]
    await bench.run([talk(conversation, rng) for conversation in before])
    await bench.quiesce()

    # a reset with nothing in flight, then a register access and a frame in its first cycle
    await bench.reset(cycles=3)
    started = bench.cycle
    first = Conversation(rng, "first", client_port=1, server_port=0)
    bench.send(first.syn())
    identity = await bench.read(B.ID)
    took = bench.cycle - started
    if identity != 0x43520100 or took > 12:
        bench.error(f"first access after reset: ID {identity:#x} after {took} cycles")
    resets = {B.CTRL: 0, B.STATUS: 0, B.SCAN: 0x4000, B.INT_STATUS: 0, B.INT_MASK: 0xF,
              B.TABLE_SIZE: 10, B.SEG_ARRAYS: 10, B.POOL_BLOCKS: 0x1000, B.HANDLE_COUNT: 0x1000,
              B.NODE_COUNT: 0x1000, B.TICK_CYCLES: 384000, B.EMIT_QUANTUM: 1024}
    for address, value in resets.items():
        seen = await bench.read(address)
        if seen != value:
            bench.error(f"register {address:#06x} is {seen:#x} after reset, expected {value:#x}")
    if int(dut.s0_rx_tready.value) or int(dut.s1_rx_tready.value):
        bench.error("ingress ready after reset before enable")
    if await bench.read(B.EVENT_COUNT):
        bench.error("events left in the queue after reset")

    # counters start again from zero, which finish() compares with the new model
    await bench.bring_up()
    script = [first.syn_ack(), first.ack(0)]
    for side in (0, 1, 0):
        script.append(first.data(side, rng.randint(1, 1400)))
    script += [first.fin(0), first.fin(1), first.ack(0)]
    await bench.run([script])
    await bench.finish([first])


@cocotb.test()
async def segments_left(dut):
    bench = await setup(dut, SEED + 73, "segments_left")
    rng = bench.rng
    items = []
    for port in (0, 1):
        for kind, left in ((3, 1), (2, 1), (3, 0), (0, 1)):
            # type 0 and a header with no segments left have a known destination
            packet = (ethernet(()) / IPv6(src="2001:db8::1", dst="2001:db8::2")
                      / IPv6ExtHdrRouting(type=kind, segleft=left, addresses=["2001:db8::3"])
                      / TCP(sport=rng.randrange(1024, 65536), dport=80, flags="PA",
                            seq=rng.getrandbits(32), ack=rng.getrandbits(32))
                      / Raw(rng.randbytes(rng.randint(1, 300))))
            items.append(Item(port, bytes(packet), note=f"routing type {kind} left {left}"))
    await bench.run([[item] for item in items])
    seen = [item.outcome.reason for item in items]
    if seen.count(L.REASON_SEGMENTS_LEFT) != 4:
        bench.error(f"the model gives reasons {seen}, four frames should have segments left")
    await bench.finish()
