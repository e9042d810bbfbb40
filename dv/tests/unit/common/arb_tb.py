import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from common_util import reset, rng_for, start_clock


def lowest(request, width, start=0):
    for step in range(width):
        index = (start + step) % width
        if request >> index & 1:
            return index
    return None


def check_grant(dut, expected):
    grant = int(dut.grant.value)
    if expected is None:
        assert grant == 0, f"grant {grant:#x} with no request"
    else:
        assert grant == 1 << expected, f"grant {grant:#x}, expected index {expected}"
        assert int(dut.grant_index.value) == expected


@cocotb.test()
async def fixed_priority(dut):
    width = int(dut.N.value)
    rng = rng_for(dut, "fixed_priority")
    patterns = [0, (1 << width) - 1] + [1 << i for i in range(width)]
    patterns += [rng.getrandbits(width) for _ in range(2000)]
    for request in patterns:
        dut.request.value = request
        await Timer(1, unit="ns")
        check_grant(dut, lowest(request, width))


class RoundRobinModel:
    def __init__(self, width):
        self.width = width
        self.pointer = 0

    def grant(self, request):
        return lowest(request, self.width, self.pointer)

    def step(self, request, advance):
        winner = self.grant(request)
        if advance and winner is not None:
            self.pointer = (winner + 1) % self.width


async def rr_start(dut):
    start_clock(dut)
    dut.request.value = 0
    dut.advance.value = 0
    await reset(dut)
    return int(dut.N.value), RoundRobinModel(int(dut.N.value))


@cocotb.test()
async def round_robin_random(dut):
    width, model = await rr_start(dut)
    rng = rng_for(dut, "round_robin_random")
    for cycle in range(3000):
        request = rng.getrandbits(width) if rng.random() < 0.9 else 0
        advance = int(rng.random() < 0.7)
        dut.request.value = request
        dut.advance.value = advance
        await ReadOnly()
        check_grant(dut, model.grant(request))
        model.step(request, advance)
        await RisingEdge(dut.clk)

        # reset in mid-traffic now and then
        if cycle == 1500:
            dut.rst_n.value = 0
            await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            dut.rst_n.value = 1
            model.pointer = 0


@cocotb.test()
async def round_robin_fairness(dut):
    width, model = await rr_start(dut)
    rng = rng_for(dut, "round_robin_fairness")
    wins = [0] * width
    request = (1 << width) - 1
    dut.request.value = request
    dut.advance.value = 1
    for _ in range(width * 50):
        await ReadOnly()
        winner = int(dut.grant_index.value)
        check_grant(dut, model.grant(request))
        model.step(request, 1)
        wins[winner] += 1
        await RisingEdge(dut.clk)
    assert wins == [50] * width, f"uneven wins {wins}"

    # a steady requester waits at most one turn per other requester
    waits = [0] * width
    for _ in range(2000):
        request = rng.getrandbits(width) | 1
        dut.request.value = request
        await ReadOnly()
        winner = int(dut.grant_index.value)
        check_grant(dut, model.grant(request))
        model.step(request, 1)
        if winner == 0:
            waits[0] = 0
        else:
            waits[0] += 1
            assert waits[0] < width, "requester 0 starved"
        await RisingEdge(dut.clk)

    # hold without advance keeps the winner
    dut.request.value = (1 << width) - 1
    dut.advance.value = 0
    await ReadOnly()
    held = int(dut.grant.value)
    for _ in range(5):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.grant.value) == held, "grant moved without advance"
