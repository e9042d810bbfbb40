import random

from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

CLOCK_PS = 2604


def start_clock(dut):
    Clock(dut.clk, CLOCK_PS, unit="ps").start()


def rng_for(dut, name):
    # one fixed stream per test, independent of the order tests run in
    return random.Random(f"{name}:{dut._name}")


async def reset(dut, length=3):
    dut.rst_n.value = 0
    for _ in range(length):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
