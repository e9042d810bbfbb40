import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from common_util import rng_for, start_clock


@cocotb.test()
async def one_port_against_dict(dut):
    start_clock(dut)
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    rng = rng_for(dut, "one_port_against_dict")
    model = {}
    expected = None
    checked = 0
    for cycle in range(4000):
        req = int(rng.random() < 0.8)
        we = int(rng.random() < (0.7 if cycle < 300 else 0.4))
        addr = rng.randrange(depth)
        data = rng.getrandbits(width)
        dut.req.value = req
        dut.we.value = we
        dut.addr.value = addr
        dut.wdata.value = data
        await ReadOnly()
        if expected is not None:
            got = int(dut.rdata.value)
            assert got == expected, f"rdata {got:#x}, expected {expected:#x}"
            checked += 1
        if req and we:
            model[addr] = data
        elif req:
            expected = model.get(addr)
        await RisingEdge(dut.clk)
    assert checked > 1000


@cocotb.test()
async def two_port_against_dict(dut):
    start_clock(dut)
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    # with the write ahead, address and data are driven a cycle before their enable
    ahead = int(dut.WRITE_AHEAD.value)
    rng = rng_for(dut, "two_port_against_dict")
    model = {}
    expected = None
    collisions = 0
    checked = 0
    next_write = (rng.randrange(depth), rng.getrandbits(width))
    dut.we.value = 0
    dut.re.value = 0
    dut.waddr.value = next_write[0]
    dut.wdata.value = next_write[1]
    await RisingEdge(dut.clk)
    for cycle in range(4000):
        we = int(rng.random() < 0.6)
        re = int(rng.random() < 0.6)
        if ahead:
            waddr, data = next_write
            next_write = (rng.randrange(depth), rng.getrandbits(width))
            dut.waddr.value = next_write[0]
            dut.wdata.value = next_write[1]
        else:
            waddr = rng.randrange(depth)
            data = rng.getrandbits(width)
            dut.waddr.value = waddr
            dut.wdata.value = data
        raddr = waddr if rng.random() < 0.2 else rng.randrange(depth)
        dut.we.value = we
        dut.re.value = re
        dut.raddr.value = raddr
        await ReadOnly()
        if expected is not None:
            got = int(dut.rdata.value)
            assert got == expected, f"rdata {got:#x}, expected {expected:#x}"
            checked += 1
        if re:
            # same-cycle write is not yet visible
            expected = model.get(raddr)
            if we and waddr == raddr and expected is not None:
                collisions += 1
        if we:
            model[waddr] = data
        await RisingEdge(dut.clk)
    assert checked > 1000
    assert collisions > 10, "too few same-address read and write cycles"
