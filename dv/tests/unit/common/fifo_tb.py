from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from common_util import reset, rng_for, start_clock


def params(dut):
    return int(dut.WIDTH.value), int(dut.DEPTH.value)


class FifoBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.width, self.depth = params(dut)
        # cro_fifo_direct has no count and holds one more entry in its head register
        self.direct = not hasattr(dut, "count")
        self.capacity = self.depth + int(self.direct)
        self.head_due = False
        self.model = deque()
        self.pushes = 0
        self.pops = 0

    def idle(self):
        self.dut.in_valid.value = 0
        self.dut.out_ready.value = 0
        self.dut.in_data.value = 0

    async def run(self, length, push_rate, pop_rate, in_reset=False):
        dut = self.dut
        for cycle in range(length):
            dut.in_valid.value = int(self.rng.random() < push_rate)
            dut.in_data.value = self.rng.getrandbits(self.width)
            dut.out_ready.value = int(self.rng.random() < pop_rate)
            await ReadOnly()
            self.check(in_reset, cycle)
            await RisingEdge(dut.clk)

    def check(self, in_reset, cycle=1):
        dut = self.dut
        in_ready = int(dut.in_ready.value)
        out_valid = int(dut.out_valid.value)
        if in_reset:
            assert in_ready == 0, "in_ready high in reset"
            assert out_valid == 0 or cycle == 0, "out_valid high in reset"
            self.head_due = False
            return
        if self.direct:
            assert in_ready or len(self.model) >= self.depth, "push refused below the depth"
            assert not self.head_due or out_valid, "entry pushed into an empty fifo not at the head"
        else:
            count = int(dut.count.value)
            assert count == len(self.model), f"count {count}, model {len(self.model)}"
            assert in_ready == int(len(self.model) < self.depth), "in_ready disagrees with occupancy"
        self.head_due = False
        was_empty = not self.model
        if out_valid:
            assert self.model, "out_valid on an empty fifo"
            got = int(dut.out_data.value)
            assert got == self.model[0], f"out_data {got:#x}, expected {self.model[0]:#x}"
        if out_valid and int(dut.out_ready.value):
            self.model.popleft()
            self.pops += 1
        if int(dut.in_valid.value) and in_ready:
            self.head_due = was_empty
            self.model.append(int(dut.in_data.value))
            self.pushes += 1


async def start(dut, name):
    start_clock(dut)
    bench = FifoBench(dut, rng_for(dut, name))
    bench.idle()
    await reset(dut)
    return bench


@cocotb.test()
async def random_traffic(dut):
    bench = await start(dut, "random_traffic")
    for push_rate, pop_rate in ((0.9, 0.3), (0.5, 0.5), (0.2, 0.9), (1.0, 0.1), (0.7, 0.7)):
        await bench.run(400, push_rate, pop_rate)
    assert bench.pushes > 500 and bench.pops > 500


@cocotb.test()
async def full_throughput(dut):
    bench = await start(dut, "full_throughput")
    await bench.run(bench.depth + 8, 1.0, 0.0)
    assert len(bench.model) == bench.capacity, "fifo did not fill"
    before = bench.pops
    await bench.run(200, 1.0, 1.0)
    if bench.depth >= 2:
        assert bench.pops - before == 200, f"{bench.pops - before} pops in 200 cycles"
    await bench.run(bench.depth + 8, 0.0, 1.0)
    assert not bench.model, "fifo did not drain"


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = await start(dut, "reset_mid_traffic")
    await bench.run(300, 0.8, 0.4)
    await bench.run(bench.depth, 1.0, 0.0)
    assert bench.model, "nothing buffered before the reset"
    dut.rst_n.value = 0
    await bench.run(4, 0.8, 0.8, in_reset=True)
    bench.model.clear()
    dut.rst_n.value = 1

    # push in the first cycle after reset
    dut.in_valid.value = 1
    dut.in_data.value = 0x5A % (1 << bench.width)
    dut.out_ready.value = 1
    await ReadOnly()
    assert int(dut.in_ready.value) == 1, "push refused in the first cycle after reset"
    bench.check(False)
    await RisingEdge(dut.clk)
    await bench.run(300, 0.6, 0.6)
    await bench.run(bench.depth + 8, 0.0, 1.0)
    assert not bench.model
