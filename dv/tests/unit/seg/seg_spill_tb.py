import cocotb

from cro_model import layout as L
from seg_tb import BASE, ISN, finish, setup


@cocotb.test()
async def ready_spill(dut):
    # twenty directions on one lane queue a drain each while the slots take none
    bench = await setup(dut)
    bench.pops_held = True
    directions = [bench.direction(flow=0x100 + index, dir=index & 1, isn=ISN, lane=0)
                  for index in range(20)]
    for direction in directions:
        await bench.data(direction, BASE + 500, 100)
    order = []
    for direction in directions:
        await bench.data(direction, BASE, 500)
        order.append(direction.flow)
    await bench.cycles(300)
    bench.check(not bench.drains, "a drain left while the slots took none")

    # the slots take every one of them exactly once; the order across directions is free
    bench.pops_held = False
    for _ in range(200):
        await bench.quiet(timeout=60000)
        if len(bench.finishes) >= len(order):
            break
    seen = [drain["flow_id"]["handle"] for drain in bench.drains]
    bench.check(sorted(seen) == sorted(order), f"drains popped {seen}, expected {order}")
    bench.check(len(bench.finishes) == len(order),
                f"{len(bench.finishes)} finishes, expected {len(order)}")
    finish(bench)


async def watch_room(bench, seen):
    # whether the spill queues of the ready lists ever stopped admitting requests
    ready = bench.dut.u_ctrl.u_ready
    while True:
        await bench.cycles(1)
        if not int(ready.room.value):
            seen["full"] = True


@cocotb.test()
async def murphi_spill_room(dut):
    # seg_spill_room: drains pushed faster than links thread them fill the spill queue
    bench = await setup(dut)
    seen = {"full": False}
    cocotb.start_soon(watch_room(bench, seen))
    bench.pops_held = True
    directions = [bench.direction(flow=0x200 + index, dir=index & 1, isn=ISN, lane=0)
                  for index in range(28)]
    for direction in directions:
        await bench.data(direction, BASE + 500, 100)
    fills = [bench.op(direction, L.SEG_DATA, BASE, 500) for direction in directions]
    for item in fills:
        await bench.wait(item, timeout=40000)
    bench.pops_held = False
    for _ in range(200):
        await bench.quiet(timeout=60000)
        if len(bench.finishes) >= len(directions):
            break
    handles = sorted(drain["flow_id"]["handle"] for drain in bench.drains)
    bench.check(handles == sorted(d.flow for d in directions), f"drains popped {handles}")
    bench.check(seen["full"], "the spill queue never filled, the case was not reached")
    finish(bench)


@cocotb.test()
async def murphi_dying_room(dut):
    # seg_dying_room: deletions fill the dying table while their drains wait to be threaded
    bench = await setup(dut)
    bench.pops_held = True
    pairs = []
    for index in range(18):
        flow = 0x300 + index
        direction = bench.direction(flow=flow, dir=0, isn=ISN, lane=0)
        pairs.append((direction, bench.direction(flow=flow, dir=1, isn=ISN, lane=0)))
        await bench.data(direction, BASE + 500, 100)
        await bench.data(direction, BASE, 500)
    await bench.cycles(300)
    bench.check(not bench.drains, "a drain left while the slots took none")
    done = [bench.op(direction, L.SEG_DELETE, peer=peer) for direction, peer in pairs]
    await bench.cycles(2000)
    bench.pops_held = False
    for item in done:
        result = await bench.wait(item, timeout=100000)
        bench.check(result["hold_handle"], f"a deletion returned its handle at once: {result}")
    # refills of the spilled list are internal, so the bench may look quiet between them
    for _ in range(200):
        await bench.quiet(timeout=200000)
        if len(bench.drains) >= len(pairs) and len(bench.handles) >= len(pairs):
            break
    returned = sorted(handle["handle"] for handle in bench.handles)
    bench.check(returned == [0x300 + index for index in range(18)],
                f"handles returned {[hex(h) for h in returned]}")
    aborts = [drain["abort"] for drain in bench.drains] + [e["abort"] for e in bench.extends]
    bench.check(len(bench.drains) == 18 and any(aborts), f"drains {len(bench.drains)}")
    finish(bench)
