import os

import cocotb

from cro_model import layout as L
from cro_model.top_model import FULL_DESIGN

from top_tb import finish_body, scaled, settle, setup, spans, with_body
from top_traffic import Conversation

SEED = int(os.environ.get("CRO_STIMULUS_SEED", os.environ.get("CRO_SEED", "12345")))


def hole_script(rng, conversation):
    """One to eight holes behind 100 in-order bytes, and the fills that close them."""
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
    script = conversation.handshake() + [conversation.ack(1)] + spans(conversation, 0, [(0, 100)])
    script += spans(conversation, 0, ranges, "segment")
    return script, spans(conversation, 0, fills, "fill")


async def run_acked_fill(dut, seed, name, flows):
    bench = await setup(dut, seed + 32, features=FULL_DESIGN, name=name, scan_ready=0.9)
    await bench.bring_up(pool=8192, nodes=16384, seg_log2=10)
    rng = bench.rng
    conversations = []
    scripts = []
    later = []
    for index in range(flows):
        conversation = Conversation(rng, f"b{index}", client_port=index & 1,
                                    server_port=index & 1, timestamps=False)
        script, fills = hole_script(rng, conversation)
        conversations.append(conversation)
        scripts.append(script)
        later.append(fills)
    await bench.run(scripts)
    await settle(bench)
    await bench.check_gauges()

    await bench.run(later)
    for conversation in conversations:
        finish_body(conversation, 0)
    await bench.run([[conversation.fin(0), conversation.fin(1), conversation.ack(0)]
                     for conversation in conversations])
    await bench.finish(conversations)


@cocotb.test()
async def acked_fill_2024(dut):
    await run_acked_fill(dut, 2024, "acked_fill_2024", scaled(48))


@cocotb.test()
async def acked_fill_160(dut):
    # the seg free port waits here while a root free overtakes a waiting array free
    await run_acked_fill(dut, 2028, "acked_fill_160", 160)


# 1.5 GiB ahead of the in-order point is past the largest window of 65,535 x 2^14
BEYOND_WINDOW = 0x60000000


def beyond_window(rng, conversation, offset, note="beyond the window"):
    return conversation.at(0, offset + BEYOND_WINDOW, rng.randbytes(rng.randint(1, 600)), note)


def window_rst(conversation, offset):
    # the script has not moved past the syn, so next is the stream start
    return conversation.rst(0, seq_delta=offset + BEYOND_WINDOW)


async def out_of_window_arrays(dut, seed, name):
    bench = await setup(dut, seed, features=FULL_DESIGN, name=name, scan_ready=0.4)
    pool = 4096
    nodes = 4096
    seg_log2 = 10
    await bench.bring_up(pool=pool, nodes=nodes, seg_log2=seg_log2)
    rng = bench.rng
    conversations = []
    openings = []
    fills = []
    closings = []

    def conversation_for(tag, index, length):
        conversation = with_body(
            Conversation(rng, f"{tag}{index}", client_port=index & 1, server_port=index & 1,
                         timestamps=False), (length, 0))
        conversation.clean = False
        conversations.append(conversation)
        return conversation

    def opening(conversation):
        return (conversation.handshake() + [conversation.ack(1)]
                + spans(conversation, 0, [(0, 100)]))

    # holes only: refusals while the array holds two segments and waits for both fills
    for index in range(4):
        conversation = conversation_for("holes", index, 3000)
        script = opening(conversation) + spans(conversation, 0, [(600, 900), (1500, 3000)])
        script += [beyond_window(rng, conversation, 100), window_rst(conversation, 100),
                   beyond_window(rng, conversation, 3000)]
        openings.append(script)
        fills.append(spans(conversation, 0, [(900, 1500), (100, 600)], "fill"))
        closings.append(conversation)

    # drains: a long segment behind one hole, refused packets right behind its fill, so they
    # meet the drain queued on the ready list or running on a slow scanner
    for index in range(8):
        length = 100 + rng.randint(40, 80) * 256
        conversation = conversation_for("drain", index, length)
        step = 1400
        script = opening(conversation)
        script += spans(conversation, 0, [(low, min(low + step, length))
                                          for low in range(200, length, step)])
        openings.append(script)
        fills.append(spans(conversation, 0, [(100, 200)], "fill")
                     + [beyond_window(rng, conversation, 200), window_rst(conversation, 200)]
                     + [beyond_window(rng, conversation, length) for _ in range(3)])
        closings.append(conversation)

    # held fin: payload past the fin and past the window while the fin waits behind a hole
    held = []
    for index in range(4):
        conversation = conversation_for("held", index, 1200)
        script = opening(conversation) + spans(conversation, 0, [(700, 1200)])
        script.append(conversation.at(0, 1200, b"", "held fin", flags="FA"))
        script += [conversation.at(0, 1250, rng.randbytes(40), "beyond the held fin"),
                   beyond_window(rng, conversation, 100)]
        openings.append(script)
        fills.append(spans(conversation, 0, [(100, 700)], "fill")
                     + [conversation.at(0, 1300, rng.randbytes(40), "beyond the reached fin")])
        held.append(conversation)

    await bench.run(openings)
    await settle(bench)
    await bench.check_gauges()
    await bench.run(fills)
    await settle(bench)

    for conversation in closings:
        finish_body(conversation, 0)
    for conversation in held:
        finish_body(conversation, 0)
        conversation.next[0] = (conversation.next[0] + 1) & 0xFFFFFFFF
    await bench.run([[conversation.fin(0), conversation.fin(1), conversation.ack(0)]
                     for conversation in closings]
                    + [[conversation.fin(1), conversation.ack(0)] for conversation in held])
    await settle(bench)

    refused = sum(1 for event in bench.model.events if event.kind == L.EVENT_OUT_OF_WINDOW)
    wanted = 4 * 3 + 8 * 5 + 4 * 3
    if refused != wanted:
        bench.error(f"the model raises {refused} EVENT_OUT_OF_WINDOW, the stimulus asks for "
                    f"{wanted}")
    resets = {"free_seg_arrays": 1 << seg_log2, "free_blocks": pool, "free_nodes": nodes}
    for gauge, value in resets.items():
        seen = await bench.read_counter(gauge)
        if seen != value:
            bench.error(f"{gauge} is {seen} once every flow has ended, {value} after reset")
    await bench.finish()


@cocotb.test()
async def out_of_window_refusals(dut):
    await out_of_window_arrays(dut, SEED + 90, "out_of_window")
