import os

import cocotb
from cocotb.clock import Clock

from cro_model import layout as L
from seg_random_bench import SegRandomBench

SEEDS = [int(seed) for seed in os.environ.get("SEG_RANDOM_SEEDS", "11,12").split(",") if seed]
SERIAL_SEEDS = [int(seed) for seed in os.environ.get("SEG_RANDOM_SERIAL_SEEDS", "13").split(",")
                if seed]
OPS = int(os.environ.get("SEG_RANDOM_OPS", "1500"))
HANDLES = int(os.environ.get("SEG_RANDOM_HANDLES", "0"))
SIZES = dict(zip(("pool_blocks", "node_count", "array_log2", "quota"),
                 map(int, os.environ.get("SEG_RANDOM_SIZES", "64,2048,4,10").split(","))))


def build_packet(bench):
    rng = bench.rng

    def build(direction):
        model = direction.model
        point = model.point
        end_of_stream = direction.length
        if model.ended or point >= end_of_stream:
            return None
        segments = model.segments.segments
        port = direction.lane if rng.random() < 0.75 else 1 - direction.lane
        version = 0
        policy = int(rng.random() < 0.5)
        choice = rng.random()

        # small holes, so that eight segments fit the quota, then the five cases and overlaps
        if choice < 0.1:
            offset = point + rng.randint(1, 2400)
            length = rng.randint(1, 24)
        elif choice < 0.25 or not segments:
            if choice < 0.12 or not segments:
                offset = point if rng.random() < 0.4 else point + rng.randint(1, 900)
            else:
                offset = point
            length = rng.randint(1, 600)
        elif choice < 0.4:
            segment = rng.choice(segments)
            offset = segment.end
            length = rng.randint(1, 500)
        elif choice < 0.55:
            segment = rng.choice(segments)
            length = rng.randint(1, 500)
            offset = max(point, segment.start - length)
            length = segment.start - offset
        elif choice < 0.7 and len(segments) > 1:
            index = rng.randrange(len(segments) - 1)
            first, second = segments[index], segments[index + 1]
            offset = max(point, first.end - rng.randint(0, 60))
            length = second.start + rng.randint(0, 60) - offset
        elif choice < 0.85:
            segment = rng.choice(segments)
            offset = rng.randint(segment.start, segment.end - 1)
            length = rng.randint(1, segment.end - offset + 100)
            version = rng.choice((0, 1, 2))
        else:
            offset = point
            length = segments[0].start - point

        offset = max(offset, point)
        length = min(length, end_of_stream - offset)
        if length < 1:
            return None
        end = offset + length

        # in-order packets on the lane must not overlap the first segment
        if offset == point and port == direction.lane and not model.drains and segments:
            if end > segments[0].start:
                if rng.random() < 0.5:
                    length = segments[0].start - offset
                    end = offset + length
                else:
                    port = 1 - direction.lane
        fin = int(end == end_of_stream and not direction.fin_sent and rng.random() < 0.7)
        return offset, length, fin, port, version, policy

    return build


def hole(index):
    """The index-th of nine small packets 50 bytes apart beyond the in-order point."""
    def build(direction):
        offset = direction.model.point + 20 + 50 * index
        length = min(8, direction.length - offset)
        if direction.model.ended or length < 1:
            return None
        return offset, length, 0, direction.lane, 0, 0
    return build


def traffic_step(bench, build):
    rng = bench.rng
    live = [d for d in bench.live() if not d.busy]
    queued = {id(entry[1]) for entry in bench.queue}
    idle = [d for d in live if id(d) not in queued]
    choice = rng.random()

    # a new flow on a free handle, a delete, a flush or a packet
    if bench.free_handles and (choice < 0.03 or len(bench.live()) < 2):
        bench.new_flow(bench.free_handles.popleft())
    elif len(bench.queue) > 6 or not idle:
        return
    elif choice < 0.05:
        direction = rng.choice(idle)
        peer = bench.directions.get((direction.handle, direction.gen, 1 - direction.dir))
        first = direction if direction.dir == 0 else peer
        second = peer if direction.dir == 0 else direction
        if first is not None and second is not None and id(first) not in queued and \
                id(second) not in queued and not first.busy and not second.busy:
            bench.submit(L.SEG_DELETE, first, peer=second)
            first.deleted = second.deleted = True
    elif choice < 0.07:
        direction = rng.choice(idle)
        if direction.seg_valid:
            bench.submit(L.SEG_FLUSH, direction)
    elif choice < 0.08:
        direction = rng.choice(idle)
        for index in range(9):
            bench.submit(L.SEG_DATA, direction, build=hole(index))
    else:
        bench.submit(L.SEG_DATA, rng.choice(idle), build=build)


async def traffic(bench, operations, build):
    last = (bench.stats["ops"], bench.cycle)
    while bench.stats["ops"] < operations:
        traffic_step(bench, build)
        await bench.cycles(bench.rng.randint(1, 6))
        if bench.stats["ops"] != last[0]:
            last = (bench.stats["ops"], bench.cycle)
        elif bench.cycle - last[1] > 20000:
            bench.fail(f"cycle {bench.cycle}: no operation accepted for 20000 cycles: "
                       f"{bench.describe()}")
            bench.raise_failures()


async def close_all(bench):
    for direction in bench.live():
        if direction.dir == 0:
            peer = bench.directions.get((direction.handle, direction.gen, 1))
            bench.submit(L.SEG_DELETE, direction, peer=peer)
            direction.deleted = peer.deleted = True
    await bench.quiet()


def first_packet(bench, build):
    def start():
        pair = bench.new_flow(bench.free_handles.popleft())
        direction = pair[0]
        bench.submit(L.SEG_DATA, direction,
                     build=lambda d: (0, 100, 0, 1 - d.lane, 0, 0))
    return start


async def run_seed(dut, seed, operations, **sizes):
    bench = SegRandomBench(dut, seed, **sizes)
    try:
        await drive_seed(bench, operations)
    finally:
        bench.report()
    return bench


async def drive_seed(bench, operations):
    dut = bench.dut
    cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
    bench.start()
    build = build_packet(bench)
    early = os.environ.get("SEG_RANDOM_LATE_FIRST") is None
    bench.reset(first_op=first_packet(bench, build) if early else None)
    cocotb.start_soon(bench.run())
    await bench.cycles(10)
    if not early:
        first_packet(bench, build)()
    for _ in range(bench.handles - 1):
        bench.new_flow(bench.free_handles.popleft())

    # traffic, a reset under it, then more traffic
    await traffic(bench, operations // 2, build)
    bench.reset(cycles=3, first_op=first_packet(bench, build))
    await bench.cycles(5)
    for _ in range(bench.handles - 1):
        bench.new_flow(bench.free_handles.popleft())
    start = bench.stats["ops"]
    await traffic(bench, start + operations // 2, build)
    await close_all(bench)
    bench.final_checks()


def seed_test(seed, in_flight, name):
    async def run(dut):
        # odd seeds keep four flows, even seeds ten, so that the 16 arrays run out
        handles = HANDLES or (4 if seed % 2 else 10)
        bench = await run_seed(dut, seed, OPS, handles=handles, in_flight=in_flight, **SIZES)
        bench.raise_failures()
    run.__name__ = name
    run.__qualname__ = name
    return cocotb.test(run)


# one operation at a time, then many in flight
for _seed in SERIAL_SEEDS:
    globals()[f"serial_seed_{_seed}"] = seed_test(_seed, 1, f"serial_seed_{_seed}")
for _seed in SEEDS:
    globals()[f"random_seed_{_seed}"] = seed_test(_seed, 16, f"random_seed_{_seed}")
