from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from common_util import reset, rng_for, start_clock


class SkidBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.width = int(dut.WIDTH.value)
        self.model = deque()
        self.sent = 0
        self.received = 0
        self.next_value = 0

    async def run(self, length, valid_rate, ready_rate, in_reset=False):
        dut = self.dut
        for cycle in range(length):
            dut.in_valid.value = int(self.rng.random() < valid_rate)
            dut.in_data.value = self.next_value
            dut.out_ready.value = int(self.rng.random() < ready_rate)
            await ReadOnly()
            if in_reset:
                assert int(dut.in_ready.value) == 0
                assert int(dut.out_valid.value) == 0 or cycle == 0
            else:
                self.check()
            await RisingEdge(dut.clk)

    def check(self):
        dut = self.dut
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            assert self.model, "output with nothing sent"
            got = int(dut.out_data.value)
            expected = self.model.popleft()
            assert got == expected, f"out_data {got:#x}, expected {expected:#x}"
            self.received += 1
        if int(dut.in_valid.value) and int(dut.in_ready.value):
            self.model.append(self.next_value)
            self.next_value = (self.next_value * 5 + 3) % (1 << self.width)
            self.sent += 1
        assert len(self.model) <= 2, "more than two entries held"


async def start(dut, name):
    start_clock(dut)
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    bench = SkidBench(dut, rng_for(dut, name))
    await reset(dut)
    return bench


@cocotb.test()
async def ordering(dut):
    bench = await start(dut, "ordering")
    for valid_rate, ready_rate in ((0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 0.5)):
        await bench.run(500, valid_rate, ready_rate)
    await bench.run(10, 0.0, 1.0)
    assert bench.sent == bench.received and bench.sent > 600


@cocotb.test()
async def throughput(dut):
    bench = await start(dut, "throughput")
    await bench.run(5, 1.0, 1.0)
    before = bench.received
    await bench.run(300, 1.0, 1.0)
    assert bench.received - before == 300, "skid buffer lost a cycle at full rate"

    # one stalled cycle fills the skid entry, then full rate again
    await bench.run(1, 1.0, 0.0)
    before = bench.received
    await bench.run(100, 1.0, 1.0)
    assert bench.received - before == 100


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = await start(dut, "reset_mid_traffic")
    await bench.run(200, 0.8, 0.3)
    dut.rst_n.value = 0
    await bench.run(3, 0.8, 0.8, in_reset=True)
    bench.model.clear()
    dut.rst_n.value = 1
    dut.in_valid.value = 1
    dut.in_data.value = bench.next_value
    dut.out_ready.value = 0
    await ReadOnly()
    assert int(dut.in_ready.value) == 1, "input refused in the first cycle after reset"
    bench.check()
    await RisingEdge(dut.clk)
    await bench.run(300, 0.6, 0.6)
    await bench.run(10, 0.0, 1.0)
    assert not bench.model
