import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from common_util import CLOCK_PS, start_clock


async def edges_until_release(dut, limit):
    for edge in range(1, limit + 1):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.rst_n.value):
            return edge
    return None


@cocotb.test()
async def release_timing(dut):
    start_clock(dut)
    stages = int(dut.STAGES.value)
    dut.rst_n_in.value = 0
    await Timer(3 * CLOCK_PS, unit="ps")
    await ReadOnly()
    assert int(dut.rst_n.value) == 0

    for offset in (300, 1302, 2400):
        # release off the clock edge, count edges to the output release
        await RisingEdge(dut.clk)
        await Timer(offset, unit="ps")
        dut.rst_n_in.value = 1
        edges = await edges_until_release(dut, stages + 3)
        assert edges == stages, f"released after {edges} edges, expected {stages}"
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.rst_n.value) == 1

        # assert between edges, output must follow before the next edge
        await Timer(offset // 3 + 1, unit="ps")
        dut.rst_n_in.value = 0
        await Timer(1, unit="ps")
        await ReadOnly()
        assert int(dut.rst_n.value) == 0, "assert did not pass straight through"
        await Timer(2 * CLOCK_PS, unit="ps")


@cocotb.test()
async def short_pulse(dut):
    start_clock(dut)
    stages = int(dut.STAGES.value)
    dut.rst_n_in.value = 1
    await Timer(10 * CLOCK_PS, unit="ps")
    await ReadOnly()
    assert int(dut.rst_n.value) == 1

    # a pulse shorter than a clock period still resets
    await FallingEdge(dut.clk)
    dut.rst_n_in.value = 0
    await Timer(200, unit="ps")
    await ReadOnly()
    assert int(dut.rst_n.value) == 0
    await Timer(10, unit="ps")
    dut.rst_n_in.value = 1
    edges = await edges_until_release(dut, stages + 3)
    assert edges == stages, f"released after {edges} edges, expected {stages}"
