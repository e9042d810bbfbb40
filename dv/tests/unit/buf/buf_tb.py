import os

import cocotb

from buf_bench import BufBench
from cro_model.buf_model import (EVENT_POOL_EMPTY, EVENT_SEG_ARRAYS_EMPTY,
                                 RESERVE_ARRAYS_EMPTY, RESERVE_NODES_EMPTY, RESERVE_OK,
                                 RESERVE_POOL_EMPTY, RESERVE_QUOTA)

RESULTS = os.environ.get("BUF_RESULTS")


def report(line):
    cocotb.log.info(line)
    if RESULTS:
        with open(RESULTS, "a") as out:
            out.write(line + "\n")


def sizes(dut):
    """Pool sizes for the default build, or the whole number space of a small one."""
    if int(dut.BLOCK_W.value) < 10:
        return dict(blocks=1 << int(dut.BLOCK_W.value), nodes=1 << int(dut.NODE_W.value),
                    array_log2=int(dut.ARRAY_W.value), low=4, high=8)
    return dict(blocks=1024, nodes=256, array_log2=8, low=256, high=512)


def largest(bench):
    return min(39, bench.stage_blocks // 2)


@cocotb.test()
async def first_cycle_and_bump(dut):
    bench = BufBench(dut, "first_cycle", **sizes(dut))
    await bench.start()

    # asked in the first cycle after reset
    blocks = largest(bench)
    bench.request(0, blocks=blocks, nodes=3, array=1)
    start = bench.cycle
    assert await bench.answered(0, 1) == [RESERVE_OK]
    latency = bench.clients[0].answers[-1][2] - start
    await bench.drain()
    got = bench.clients[0].got
    assert got["block"] == list(range(blocks)), "bump pointer did not hand out 0, 1, 2, ..."
    assert got["node"] == [0, 1, 2] and got["array"] == [0]

    # a reservation of nothing is granted too
    bench.request(1)
    assert await bench.answered(1, 1) == [RESERVE_OK]
    bench.request(1, blocks=5)
    assert await bench.answered(1, 1) == [RESERVE_OK]
    await bench.drain()
    assert bench.clients[1].got["block"] == list(range(blocks, blocks + 5))
    assert bench.block_dram.traffic() == 0 and bench.stack_dram.traffic() == 0
    bench.check_levels()
    report(f"grant latency for {blocks} blocks from an empty staging queue: {latency} cycles")


@cocotb.test()
async def exhaust_and_recover(dut):
    bench = BufBench(dut, "exhaust", **sizes(dut))
    await bench.start()
    model = bench.model
    step = largest(bench)

    # blocks: fill, one event per run-out, a smaller store still fits
    granted = 0
    while model.free_count("block") >= step:
        bench.request(0, blocks=step)
        assert await bench.answered(0, 1) == [RESERVE_OK]
        granted += step
    await bench.drain()
    left = model.free_count("block")
    bench.request(0, blocks=left + 1, nodes=3)
    bench.request(0, blocks=left + 1)
    assert await bench.answered(0, 2) == [RESERVE_POOL_EMPTY] * 2
    bench.check_levels()
    if left:
        bench.request(0, blocks=left)
        assert await bench.answered(0, 1) == [RESERVE_OK]
    bench.request(0, blocks=1)
    assert await bench.answered(0, 1) == [RESERVE_POOL_EMPTY]
    await bench.drain()
    assert model.free_count("block") == 0
    pool_events = [event for event in bench.events if event.kind == EVENT_POOL_EMPTY]
    assert len(pool_events) == (2 if left else 1), f"{len(pool_events)} pool events"
    assert all(event.detail == 0 for event in pool_events)

    # recovery after frees
    held = bench.held_numbers("block")
    for number in bench.rng.sample(held, min(len(held), 2 * step)):
        bench.queue_free("block", number)
    await bench.drain()
    bench.request(0, blocks=step)
    assert await bench.answered(0, 1) == [RESERVE_OK]
    await bench.drain()

    # nodes, then arrays
    while model.free_count("node") >= 3:
        bench.request(0, nodes=3)
        assert await bench.answered(0, 1) == [RESERVE_OK]
    bench.request(0, nodes=model.free_count("node") + 1, array=1)
    bench.request(0, nodes=3)
    assert await bench.answered(0, 2) == [RESERVE_NODES_EMPTY] * 2
    await bench.drain()
    node_events = [event for event in bench.events
                   if event.kind == EVENT_POOL_EMPTY and event.detail == 1]
    assert len(node_events) == 1

    while model.free_count("array"):
        bench.request(0, array=1)
        assert await bench.answered(0, 1) == [RESERVE_OK]
    first = bench.request(0, array=1)
    bench.request(0, array=1)
    assert await bench.answered(0, 2) == [RESERVE_ARRAYS_EMPTY] * 2
    await bench.drain()
    array_events = [event for event in bench.events if event.kind == EVENT_SEG_ARRAYS_EMPTY]
    assert len(array_events) == 1
    assert array_events[0].detail == first.length and array_events[0].seq == first.seq
    assert array_events[0].flow_id == first.flow_id and array_events[0].dir == first.dir

    # one array back, taken again, then empty once more with a fresh event
    bench.queue_free("array", bench.held_numbers("array")[0])
    await bench.drain()
    bench.request(1, array=1)
    bench.request(1, array=1)
    assert await bench.answered(1, 2) == [RESERVE_OK, RESERVE_ARRAYS_EMPTY]
    await bench.drain()
    assert len([event for event in bench.events if event.kind == EVENT_SEG_ARRAYS_EMPTY]) == 2

    bench.check_levels()
    bench.check_events()
    await bench.free_everything()
    bench.check_levels()
    await bench.take_whole_pool()


@cocotb.test()
async def quota_refusals(dut):
    bench = BufBench(dut, "quota", quota=100, **sizes(dut))
    await bench.start()
    model = bench.model
    step = min(10, largest(bench))
    bench.request(0, blocks=step, quota=True, dir_blocks=100 - step)
    bench.request(0, blocks=step, quota=True, dir_blocks=101 - step)
    bench.request(1, blocks=step, quota=True, dir_blocks=101 - step, nodes=2)
    bench.request(0, blocks=step, quota=False, dir_blocks=900)
    bench.request(0, blocks=0, quota=True, dir_blocks=100)
    bench.request(0, blocks=1, quota=True, dir_blocks=100)
    await bench.drain()
    outcomes = [outcome for _, outcome, _ in bench.clients[0].answers]
    assert outcomes == [RESERVE_OK, RESERVE_QUOTA, RESERVE_OK, RESERVE_OK, RESERVE_QUOTA]
    assert [outcome for _, outcome, _ in bench.clients[1].answers] == [RESERVE_QUOTA]
    assert model.free_count("block") == bench.blocks - 2 * step
    assert model.free_count("node") == bench.nodes
    bench.check_levels()

    # the quota is checked before the pool
    while model.free_count("block") >= step:
        bench.request(0, blocks=step)
        assert await bench.answered(0, 1) == [RESERVE_OK]
    bench.request(0, blocks=step, quota=True, dir_blocks=200)
    bench.request(0, blocks=step, quota=True, dir_blocks=0)
    assert await bench.answered(0, 2) == [RESERVE_QUOTA, RESERVE_POOL_EMPTY]
    await bench.drain()
    bench.check_levels()
    bench.check_events()


async def random_phase(bench, cycles, request_rate, free_rate, pop_rate, sizes_max):
    rng = bench.rng
    for agent in bench.clients:
        agent.pop_rate = pop_rate
        agent.request_rate = request_rate
        agent.overlap = rng.random() < 0.7
    for _ in range(cycles):
        for index, agent in enumerate(bench.clients):
            if len(agent.requests) < 2 and rng.random() < request_rate:
                blocks, nodes = sizes_max
                bench.request(index, blocks=rng.randint(0, blocks), nodes=rng.randint(0, nodes),
                              array=int(rng.random() < 0.2), quota=rng.random() < 0.3,
                              dir_blocks=rng.randint(0, bench.quota))
        if rng.random() < free_rate:
            kind = rng.choice(("block", "block", "block", "node", "array"))
            if bench.owned[kind]:
                bench.queue_free(kind, rng.choice(sorted(bench.owned[kind])))
        await bench.step()


@cocotb.test()
async def random_traffic(dut):
    bench = BufBench(dut, "random", **sizes(dut))
    await bench.start()
    bench.block_dram.read_ready_rate = 0.6
    bench.block_dram.write_ready_rate = 0.5
    bench.stack_dram.read_ready_rate = 0.7
    bench.stack_dram.write_ready_rate = 0.6
    for agent in bench.frees:
        agent.rate = 0.7
    step = largest(bench)
    phases = [
        (1500, 0.5, 0.3, 1.0, (step, 3)),
        (1500, 0.3, 0.9, 0.6, (step // 2, 2)),
        (1500, 0.6, 0.6, 0.8, (step, 3)),
    ]
    for cycles, request_rate, free_rate, pop_rate, sizes_max in phases:
        await random_phase(bench, cycles, request_rate, free_rate, pop_rate, sizes_max)

    # hold nearly everything, return it in random order so the stacks spill, then churn
    await bench.drain()
    model = bench.model
    while model.free_count("block") > step or model.free_count("node") > 3 or \
            model.free_count("array"):
        bench.request(0, blocks=min(step, model.free_count("block")),
                      nodes=min(3, model.free_count("node")),
                      array=min(1, model.free_count("array")))
        await bench.answered(0, 1)
    await bench.drain()
    for kind in ("block", "node", "array"):
        for number in sorted(bench.owned[kind], key=lambda _: bench.rng.random()):
            bench.queue_free(kind, number)
    await bench.drain()
    await random_phase(bench, 1500, 0.6, 0.6, 0.8, (step, 3))
    await bench.drain()
    bench.check_levels()
    bench.check_events()
    refusals = sum(bench.model.refusals.values())
    assert bench.model.refusals[RESERVE_POOL_EMPTY] > 0, "pool never ran out"
    await bench.free_everything()
    bench.check_levels()
    await bench.take_whole_pool()

    # every stack has spilled and, by the whole pool taken out, refilled
    spills = {"block": bench.block_dram.writes["block"], "node": bench.stack_dram.writes["node"],
              "array": bench.stack_dram.writes["array"]}
    refills = {"block": bench.block_dram.reads["block"], "node": bench.stack_dram.reads["node"],
               "array": bench.stack_dram.reads["array"]}
    report(f"random traffic: {bench.model.grants} grants, {refusals} refusals, spills {spills}, "
           f"refills {refills}")
    if bench.blocks > 512:
        for kind in spills:
            assert spills[kind] > 0 and refills[kind] > 0, f"{kind} stack never spilled and refilled"


@cocotb.test()
async def sustained_rate(dut):
    bench = BufBench(dut, "sustained", blocks=8192, nodes=256, array_log2=6, low=256, high=512)
    await bench.start()
    step = largest(bench)

    # allocations only, one free per cycle on top, then both clients
    window = 4000
    for phase in ("alloc", "alloc_and_free", "two_clients"):
        first_pop = len(bench.block_pops)
        first_free = len(bench.free_cycles)
        start = bench.cycle
        while bench.cycle - start < window:
            for index in range(2 if phase == "two_clients" else 1):
                while len(bench.clients[index].requests) < 2:
                    bench.request(index, blocks=step)
            port = bench.cycle % 4
            if phase != "alloc" and len(bench.frees[port].queue) < 2:
                bench.queue_free("block", min(bench.owned["block"]), port=port)
            await bench.step()
        pops = [cycle for cycle, _ in bench.block_pops[first_pop:] if cycle >= start + 200]
        frees = [cycle for cycle in bench.free_cycles[first_free:] if cycle >= start + 200]
        span = bench.cycle - start - 200
        pop_rate = len(pops) / span
        free_rate = len(frees) / span
        report(f"sustained {phase}: {pop_rate:.3f} block pops and {free_rate:.3f} frees per cycle "
               f"over {span} cycles")
        assert pop_rate >= 0.99, f"{pop_rate:.3f} allocations per cycle"
        if phase != "alloc":
            assert free_rate >= 0.99, f"{free_rate:.3f} frees per cycle"
    for agent in bench.clients:
        agent.requests.clear()
    await bench.drain()
    bench.check_levels()


@cocotb.test()
async def alternating_without_thrash(dut):
    bench = BufBench(dut, "alternating", blocks=2048, nodes=256, array_log2=6, low=256, high=512)
    await bench.start()
    step = largest(bench)

    # every block out, every other one back in random order: a stack of single entries
    while bench.model.free_count("block") >= step:
        bench.request(0, blocks=step)
        await bench.answered(0, 1)
    await bench.drain()
    evens = [number for number in bench.held_numbers("block") if number % 2 == 0]
    bench.rng.shuffle(evens)
    for number in evens:
        bench.queue_free("block", number)
    await bench.drain()
    await bench.run(400)
    spilled = bench.block_dram.writes["block"]
    assert spilled > 0, "single entries did not spill"

    # alternate small reservations and frees of odd blocks
    traffic = bench.block_dram.traffic()
    odds = [number for number in bench.held_numbers("block") if number % 2 == 1]
    bench.rng.shuffle(odds)
    pops = len(bench.block_pops)
    start = bench.cycle
    while bench.cycle - start < 4000 and len(odds) >= 4:
        if not bench.clients[0].busy():
            bench.request(0, blocks=4)
            for _ in range(4):
                bench.queue_free("block", odds.pop())
        await bench.step()
    await bench.drain()
    transfers = bench.block_dram.traffic() - traffic
    moved = len(bench.block_pops) - pops
    report(f"alternating: {moved} blocks allocated and freed in turn, {transfers} block stack "
           f"transfers (spills before it: {spilled})")
    assert moved > 800
    assert transfers <= 2, f"{transfers} block stack transfers while alternating"
    bench.check_levels()


@cocotb.test()
async def pressure_hysteresis(dut):
    bench = BufBench(dut, "pressure", blocks=1024, nodes=256, array_log2=6, low=300, high=600)
    await bench.start()
    model = bench.model

    async def reserve_to(level):
        while model.free_count("block") > level:
            bench.request(0, blocks=min(39, model.free_count("block") - level))
            assert await bench.answered(0, 1) == [RESERVE_OK]
        await bench.drain()

    async def free_to(level):
        held = bench.held_numbers("block")
        for number in bench.rng.sample(held, level - model.free_count("block")):
            bench.queue_free("block", number)
        await bench.drain()

    path = [("reserve", 300, 0), ("reserve", 299, 1), ("free", 450, 1), ("free", 600, 1),
            ("free", 601, 0), ("reserve", 400, 0), ("reserve", 200, 1), ("free", 700, 0)]
    for action, level, pressure in path:
        await (reserve_to(level) if action == "reserve" else free_to(level))
        assert model.free_count("block") == level
        assert int(dut.pressure.value) == pressure, \
            f"pressure {int(dut.pressure.value)} at {level} free blocks after {action}"
        bench.check_levels()


@cocotb.test()
async def pressure_gauges(dut):
    layout = dict(sizes(dut), low=0, high=0)
    bench = BufBench(dut, "gauges", **layout)
    await bench.start()
    model = bench.model

    async def reserve_to(kind, level):
        while model.free_count(kind) > level:
            if kind == "node":
                bench.request(0, nodes=min(3, model.free_count(kind) - level))
            else:
                bench.request(0, array=1)
            assert await bench.answered(0, 1) == [RESERVE_OK]
        await bench.drain()

    async def free_to(kind, level):
        held = bench.held_numbers(kind)
        for number in bench.rng.sample(held, level - model.free_count(kind)):
            bench.queue_free(kind, number)
        await bench.drain()

    async def check(label, pressure):
        assert int(dut.pressure.value) == pressure, \
            f"pressure {int(dut.pressure.value)} {label}, free counts " \
            f"{[model.free_count(kind) for kind in ('block', 'node', 'array')]}"
        bench.check_levels()

    # each gauge alone through both of its marks
    for kind in ("node", "array"):
        low, high = model.marks(kind)
        for action, level, pressure in (("reserve", low, 0), ("reserve", low - 1, 1),
                                        ("free", high, 1), ("free", high + 1, 0)):
            await (reserve_to(kind, level) if action == "reserve" else free_to(kind, level))
            await check(f"at {level} free {kind}s after {action}", pressure)

    # with both low, pressure stays until the last of them is above its high mark
    await reserve_to("node", model.marks("node")[0] - 1)
    await reserve_to("array", model.marks("array")[0] - 1)
    await check("with nodes and arrays low", 1)
    await free_to("node", model.marks("node")[1] + 1)
    await check("with arrays still low", 1)
    await free_to("array", model.marks("array")[1] + 1)
    await check("with both above their high marks", 0)


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = BufBench(dut, "reset", **sizes(dut))
    await bench.start()
    step = largest(bench)
    await random_phase(bench, 1200, 0.6, 0.5, 0.8, (step, 3))
    await bench.reset(4)

    # first cycle after reset: the pool starts over from its first numbers
    bench.request(0, blocks=step, nodes=1, array=1)
    bench.request(1, blocks=1)
    assert await bench.answered(0, 1) == [RESERVE_OK]
    await bench.drain()
    got = bench.clients[0].got["block"] + bench.clients[1].got["block"]
    assert sorted(got) == list(range(step + 1))
    assert bench.clients[0].got["node"] == [0] and bench.clients[0].got["array"] == [0]
    bench.check_levels()
    await random_phase(bench, 1200, 0.6, 0.5, 0.8, (step, 3))
    await bench.drain()
    bench.check_levels()
    await bench.free_everything()
    await bench.take_whole_pool()
