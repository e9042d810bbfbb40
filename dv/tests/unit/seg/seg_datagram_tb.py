import cocotb
from cocotb.clock import Clock

from cro_model import layout as L
from seg_random_bench import SegRandomBench

SEED = 21


def packet(offset, length, port=None, version=0, policy=0, fin=0):
    def build(direction):
        return offset, length, fin, direction.lane if port is None else port, version, policy
    return build


async def start(dut, **sizes):
    bench = SegRandomBench(dut, SEED, handles=8, backpressure=0.3, **sizes)
    cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
    bench.start()
    bench.reset()
    cocotb.start_soon(bench.run())
    await bench.cycles(10)
    return bench


async def steps(bench, direction, *packets):
    """Each (kind, build) in turn, the unit quiet between them."""
    for kind, build in packets:
        bench.submit(kind, direction, build=build)
        await bench.quiet()


async def close(bench):
    for direction in bench.live():
        if direction.dir == 0:
            peer = bench.directions.get((direction.handle, direction.gen, 1))
            bench.submit(L.SEG_DELETE, direction, peer=peer)
            direction.deleted = peer.deleted = True
    await bench.quiet()
    bench.final_checks()
    bench.report()
    bench.raise_failures()


def flow(bench):
    return bench.new_flow(bench.free_handles.popleft(), lanes=(0, 0))[0]


DATA, DATAGRAM = L.SEG_DATA, L.SEG_DATAGRAM


@cocotb.test()
async def datagram_cases(dut):
    bench = await start(dut)

    # in order on the lane's port and on the other one, the last with a fin: stored and
    # drained, never cut
    direction = flow(bench)
    await steps(bench, direction, (DATAGRAM, packet(0, 600)), (DATA, packet(600, 200)),
                (DATAGRAM, packet(800, 300, port=1, fin=1)))
    if direction.stream.ended != "end_of_stream":
        bench.fail(f"{direction.key}: stream ended with {direction.stream.ended} after the "
                   f"datagram's fin")

    # out of order, then the bytes before it
    direction = flow(bench)
    await steps(bench, direction, (DATAGRAM, packet(1000, 500)), (DATA, packet(0, 1000)))

    # filling the hole between the in-order point and a buffered segment
    direction = flow(bench)
    await steps(bench, direction, (DATA, packet(0, 300)), (DATA, packet(800, 200)),
                (DATAGRAM, packet(300, 500)))

    # surrounding a buffered segment whose bytes differ, first-wins and last-wins
    for policy in (0, 1):
        direction = flow(bench)
        await steps(bench, direction, (DATA, packet(0, 100)),
                    (DATA, packet(500, 200, version=1)),
                    (DATAGRAM, packet(300, 600, policy=policy)),
                    (DATA, packet(100, 200)))
    await close(bench)


@cocotb.test()
async def datagram_limits(dut):
    bench = await start(dut, quota=10)

    # a ninth hole is refused with its event
    direction = flow(bench)
    holes = [(DATA, packet(100 + 50 * index, 8)) for index in range(8)]
    await steps(bench, direction, *holes, (DATAGRAM, packet(600, 8)))

    # past the quota the direction is flushed, and the datagram stored behind the new point
    direction = flow(bench)
    await steps(bench, direction, (DATA, packet(1000, 700)), (DATA, packet(2000, 700)),
                (DATAGRAM, packet(3000, 1300)))
    await close(bench)
