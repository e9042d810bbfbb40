import cocotb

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
