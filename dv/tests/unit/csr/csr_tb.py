import copy
import logging

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from cro_model.csr_model import (BY_NAME, COUNTERS, EVENT_POP, EVENT_SOURCES, GAUGES, MASK32,
                                 REGISTERS, RC, RO, RW, RWS, STAT_EVENT_OVERFLOWS, STATS,
                                 STATS_BASE, lookup)
from csr_bench import CsrBench, RawBus, Stimulus, random_event, random_status

ID = 0x0000
CTRL = 0x0004
STATUS = 0x0008
INT_STATUS = 0x0010
INT_MASK = 0x0014
INT_CLEAR = 0x0018
EVENT_SEQ = 0x0604
EVENT_FLOW = 0x0608
EVENT_INFO = 0x060C
EVENT_COUNT = 0x0610
EVENT_THRESHOLD = 0x0614

WRITABLE = [register for register in REGISTERS.values() if register.kind in (RW, RWS)]
RANGED = [register for register in WRITABLE if register.check is not None]
FED_COUNTERS = sorted(COUNTERS - {STAT_EVENT_OVERFLOWS})
STAT_REGISTERS = [register for register in REGISTERS.values() if register.name.startswith("STAT[")]


def stat_lo(index):
    return STATS_BASE + 8 * index


def stat_hi(index):
    return STATS_BASE + 8 * index + 4


def legal_value(register, rng, reserved=False):
    """A value inside the field ranges, with the reserved bits random on request."""
    name = register.name
    noise = rng.getrandbits(32) & ~register.mask & MASK32 if reserved else 0
    if name == "SCAN":
        value = rng.getrandbits(1) | rng.randint(1, 64) << 8
    elif name.endswith(".CONTROL"):
        ipv6 = rng.getrandbits(1)
        length = rng.randint(0, 128 if ipv6 else 32)
        value = length | rng.getrandbits(1) << 8 | ipv6 << 30 | rng.getrandbits(1) << 31
    elif name == "TABLE_SIZE":
        value = rng.randint(10, 20)
    elif name == "SEG_ARRAYS":
        value = rng.randint(4, 18)
    elif name == "POOL_BLOCKS":
        value = rng.randint(256, 1 << 23)
    elif name == "HANDLE_COUNT":
        value = rng.randint(64, 1 << 22)
    elif name == "NODE_COUNT":
        value = rng.randint(64, 1 << 21)
    elif name == "EMIT_QUANTUM":
        value = rng.randint(64, 0xFFFF)
    elif name == "DIR_QUOTA":
        value = rng.randint(1, 961)
    else:
        return rng.getrandbits(32) if reserved else rng.getrandbits(32) & register.mask
    return value | noise


def random_address(rng):
    pick = rng.random()
    if pick < 0.45:
        return rng.choice(WRITABLE).address
    if pick < 0.6:
        return rng.choice(STAT_REGISTERS).address
    if pick < 0.75:
        return rng.choice([ID, CTRL, STATUS, INT_STATUS, INT_MASK, INT_CLEAR, EVENT_POP,
                           EVENT_SEQ, EVENT_FLOW, EVENT_INFO, EVENT_COUNT, EVENT_THRESHOLD])
    while True:
        if rng.random() < 0.8:
            address = rng.randrange(0, 0x1400, 4)
        else:
            address = rng.randrange(0, 1 << 16, 4)
        if address not in REGISTERS:
            return address


def random_write_value(register, rng):
    if register is None or rng.random() < 0.3:
        return rng.getrandbits(32)
    if register.kind in (RW, RWS):
        return legal_value(register, rng, reserved=rng.random() < 0.3 and register.check is None)
    return rng.getrandbits(32)


def new_master(dut):
    logging.getLogger(f"cocotb.{dut._name}.s_csr").setLevel(logging.WARNING)
    return AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_csr"), dut.clk, dut.rst_n,
                         reset_active_level=False)


async def master_read(master, address):
    response = await master.read(address, 4)
    return int.from_bytes(response.data, "little"), int(response.resp)


async def master_write(master, address, data, lanes=(0, 4)):
    first, count = lanes
    payload = (data >> (8 * first) & ((1 << (8 * count)) - 1)).to_bytes(count, "little")
    response = await master.write(address + first, payload)
    return int(response.resp)


async def start(dut, name):
    bench = CsrBench(dut, name)
    await bench.reset()
    return bench


async def finish(bench, minimum_responses=1):
    await bench.settle()
    assert bench.responses_checked >= minimum_responses, (
        f"only {bench.responses_checked} responses were checked")
    bench.check()


def one_shot(bench, steps, after=None):
    """Source that runs steps[k]() in the k-th cycle from now, then hands over to after."""
    state = {"start": None}

    def source(cycle):
        if state["start"] is None:
            state["start"] = cycle
        offset = cycle - state["start"]
        if offset < len(steps):
            stimulus = steps[offset]()
            if stimulus is not None:
                return stimulus
            return bench.driven
        bench.source = after
        return after(cycle) if after else bench.driven

    return source


def both(first, second):
    def step():
        first_result = first()
        second_result = second()
        return second_result if second_result is not None else first_result
    return step


def quiet(status=0):
    stimulus = Stimulus(status=status)
    return lambda cycle: stimulus


@cocotb.test()
async def reset_values_and_access_types(dut):
    bench = await start(dut, "reset_values")
    master = new_master(dut)
    for register in REGISTERS.values():
        await master_read(master, register.address)
    await master_read(master, INT_CLEAR)

    for register in REGISTERS.values():
        if register.kind in (RO, RC):
            await master_write(master, register.address, bench.rng.getrandbits(32))
            await master_read(master, register.address)
    await master_write(master, INT_CLEAR, 0xFFFFFFFF)
    await master_read(master, INT_CLEAR)
    await finish(bench, 560)


@cocotb.test()
async def field_readback_and_cfg(dut):
    bench = await start(dut, "field_readback")
    master = new_master(dut)
    rng = bench.rng
    for register in WRITABLE:
        if register.name == "CTRL":
            continue
        values = [legal_value(register, rng) for _ in range(3)]
        if register.check is None:
            values += [register.mask, 0]
        for value in values:
            await master_write(master, register.address, value)
            await master_read(master, register.address)
        for lanes in ((0, 1), (1, 1), (2, 1), (3, 1), (0, 2), (2, 2), (1, 3)):
            await master_write(master, register.address, legal_value(register, rng), lanes)
            await master_read(master, register.address)

    for value in (0x2, 0x3, 0x1, 0x0):
        await master_write(master, CTRL, value)
        await master_read(master, CTRL)
    await finish(bench, 100)


@cocotb.test()
async def locking(dut):
    bench = await start(dut, "locking")
    bus = RawBus(bench)
    rng = bench.rng
    static = [register for register in WRITABLE if register.kind == RWS]
    dynamic = [register for register in WRITABLE if register.kind == RW and register.name != "CTRL"]
    for register in static:
        await bus.write(register.address, legal_value(register, rng))

    # enable without byte 0 in the strobes does not lock
    await bus.write(CTRL, 0x3, strobe=0x2)
    await bus.read(STATUS)
    await bus.write(static[0].address, legal_value(static[0], rng))
    assert not bench.model.locked

    await bus.write(CTRL, 0x1)
    assert bench.model.locked
    await bus.read(STATUS)
    for register in static:
        await bus.write(register.address, legal_value(register, rng))
        await bus.write(register.address, 0, strobe=0)
        await bus.read(register.address)
    for register in rng.sample(dynamic, 12):
        await bus.write(register.address, legal_value(register, rng))
        await bus.read(register.address)

    await bus.write(CTRL, 0x0)
    await bus.read(STATUS)
    for register in rng.sample(static, 8):
        await bus.write(register.address, legal_value(register, rng))
        await bus.read(register.address)

    await bench.reset()
    await bus.read(STATUS)
    for register in rng.sample(static, 8):
        await bus.read(register.address)
        await bus.write(register.address, legal_value(register, rng))
        await bus.read(register.address)
    await finish(bench, 100)


@cocotb.test()
async def range_checks_with_strobes(dut):
    bench = await start(dut, "range_checks")
    bus = RawBus(bench)
    rng = bench.rng
    bounds = {
        "SCAN": [0x0000, 0x0100, 0x4000, 0x4100, 0x7F00, 0x4001, 0x0001],
        "TABLE_SIZE": [9, 10, 20, 21, 0, 31],
        "SEG_ARRAYS": [3, 4, 18, 19, 0, 31],
        "POOL_BLOCKS": [255, 256, 1 << 23, (1 << 23) + 1, 0, 0xFFFFFF],
        "HANDLE_COUNT": [63, 64, 1 << 22, (1 << 22) + 1, 0, 0x7FFFFF],
        "NODE_COUNT": [63, 64, 1 << 21, (1 << 21) + 1, 0, 0x3FFFFF],
        "EMIT_QUANTUM": [63, 64, 0xFFFF, 0],
        "DIR_QUOTA": [0, 1, 961, 962, 0xFFFFFF],
    }
    for name, values in bounds.items():
        address = BY_NAME[name].address
        for value in values:
            await bus.write(address, value)
            await bus.read(address)

    control = BY_NAME["POLICY[3].CONTROL"].address
    for value in (32, 33, 0x40000000 | 128, 0x40000000 | 129, 0x80000100 | 32, 0xC0000000 | 100):
        await bus.write(control, value)
        await bus.read(control)
    # clearing IPV6 alone would leave a length of 100 on an IPv4 entry
    await bus.write(control, 0x00000000, strobe=0x8)
    await bus.read(control)
    await bus.write(control, 0x00000020, strobe=0x1)
    await bus.write(control, 0x00000000, strobe=0x8)
    await bus.read(control)

    for register in RANGED:
        for _ in range(12):
            value = rng.getrandbits(32) if rng.random() < 0.5 else legal_value(register, rng)
            await bus.write(register.address, value, strobe=rng.getrandbits(4))
            await bus.read(register.address)
    await finish(bench, 200)


@cocotb.test()
async def reserved_bits_on_ranged_registers(dut):
    bench = await start(dut, "reserved_bits")
    bus = RawBus(bench)
    rng = bench.rng
    for register in RANGED:
        for _ in range(3):
            await bus.write(register.address, legal_value(register, rng, reserved=True))
            await bus.read(register.address)
    await finish(bench, 6 * len(RANGED))


@cocotb.test()
async def unmapped_addresses(dut):
    bench = await start(dut, "unmapped")
    bus = RawBus(bench)
    rng = bench.rng
    holes = [address for address in range(0, 0x0700, 4) if address not in REGISTERS]
    holes += [stat_lo(index) for index in range(STATS) if lookup(stat_lo(index)) is None]
    holes += [stat_hi(index) for index in range(STATS) if lookup(stat_hi(index)) is None]
    holes += [0x1200, 0x1FFC, 0xFFFC] + [rng.randrange(0x1200, 1 << 16, 4) for _ in range(24)]
    holes += rng.sample([address for address in range(0x0700, 0x1000, 4)], 40)
    for address in holes:
        offset = rng.randrange(4)
        await bus.write(address | offset, rng.getrandbits(32), strobe=rng.choice([0xF, 0x1, 0x8]))
        await bus.read(address | rng.randrange(4))

    # byte offsets are ignored on mapped registers as well
    for register in rng.sample(WRITABLE, 10):
        await bus.write(register.address | rng.randrange(1, 4), legal_value(register, rng))
        await bus.read(register.address | rng.randrange(1, 4))

    # an unmapped high word leaves the shadow alone
    bench.source = quiet()
    increments = Stimulus(increments=[(index, 0xFFFF) for index in range(STATS)])
    bench.source = lambda cycle: increments
    await bench.hold(70000)
    bench.source = quiet()
    await bench.cycles(4)
    await bus.read(stat_lo(5))
    await bus.read(stat_hi(20))
    await bus.read(stat_lo(25))
    await bus.read(stat_hi(5))
    await finish(bench, 2 * len(holes))


def plan_carry_reads(model, steady, start, rng):
    """AR cycles for a low word read close to each counter's first carry, then its high word.

    A copy of the model finds T, the first cycle whose reads see bit 32 set. The low word is
    read in T - 1 to T + 2 and the high word after it, with reads at least six cycles apart.
    """
    probe = copy.deepcopy(model)
    carry = {}
    for offset in range(4000):
        for index in FED_COUNTERS:
            if index not in carry and probe.counts[index] >> 32:
                carry[index] = start + offset
        if len(carry) == len(FED_COUNTERS):
            break
        probe.step(increments=steady.increments)
    plan = {}
    busy_until = start + 2
    for turn, (index, cycle) in enumerate(sorted(carry.items(), key=lambda item: item[1])):
        # a read is performed in the cycle after its AR handshake
        low_ar = cycle - 2 + turn % 4
        if low_ar < busy_until:
            continue
        plan[low_ar] = stat_lo(index)
        plan[low_ar + 6] = stat_hi(index)
        busy_until = low_ar + 12
    return plan


@cocotb.test()
async def counters_cross_high_word(dut):
    bench = await start(dut, "counters")
    bus = RawBus(bench)
    rng = bench.rng
    indices = list(range(STATS))

    def random_increments(low, high, share):
        def source(cycle):
            chosen = [index for index in indices if rng.random() < share]
            return Stimulus(increments=[(index, rng.randint(low, high)) for index in chosen])
        return source

    async def reader(rounds):
        for _ in range(rounds):
            index = rng.choice(indices)
            await bus.read(stat_lo(index), r_delay=rng.choice([0, 0, 2]))
            if rng.random() < 0.2:
                await bus.read(stat_hi(rng.choice(indices)))
            await bus.read(stat_hi(index))

    bench.source = random_increments(0, 0xFFFF, 0.5)
    await reader(150)

    # park every counter a random distance below 2^32
    span = 65600
    amounts = []
    for index in indices:
        margin = rng.randint(0, 90_000_000)
        current = bench.model.counts[index] + 2 * 0xFFFF
        amounts.append((index, max(0, (1 << 32) - margin - current) // span))
    parked = Stimulus(increments=amounts)
    bench.source = lambda cycle: parked
    await bench.cycles(2)
    await bench.hold(span)

    # low words wrap under steady increments, read around the carry of each counter
    steady = Stimulus(increments=[(index, rng.randint(0xC000, 0xFFFF)) for index in indices])
    plan = {}

    def aimed_reads(cycle):
        if not plan:
            plan.update(plan_carry_reads(bench.model, steady, cycle, rng))
            plan["end"] = max(plan) + 8
        dut.s_csr_arvalid.value = 0
        if cycle in plan:
            dut.s_csr_araddr.value = plan[cycle]
            dut.s_csr_arvalid.value = 1
        if cycle >= plan["end"]:
            bench.source = quiet()
        return steady

    dut.s_csr_rready.value = 1
    bench.source = aimed_reads
    while bench.source is aimed_reads:
        await bench.cycles(16)
    dut.s_csr_rready.value = 0
    crossed = [index for index in FED_COUNTERS if bench.model.counts[index] >> 32]
    assert len(crossed) == len(FED_COUNTERS), f"only {len(crossed)} counters passed 2^32"
    assert len(plan) > len(FED_COUNTERS), f"only {len(plan) - 1} reads were aimed"
    taken = {cycle for kind, cycle in bench.front.handshakes if kind == "ar"}
    missed = sorted(cycle for cycle in plan if cycle != "end" and cycle not in taken)
    assert not missed, f"aimed reads not taken in cycles {missed}"

    bench.source = random_increments(0x8000, 0xFFFF, 0.95)
    await reader(150)
    bench.source = quiet()
    await bench.cycles(4)
    for index in indices:
        await bus.read(stat_lo(index))
        await bus.read(stat_hi(index))
    await finish(bench, 700)


@cocotb.test()
async def gauges_and_status(dut):
    bench = await start(dut, "gauges")
    bus = RawBus(bench)
    rng = bench.rng
    state = {"status": 0}

    def source(cycle):
        if rng.random() < 0.05:
            state["status"] = random_status(rng)
        return Stimulus(status=state["status"])

    bench.source = source
    await bus.write(INT_MASK, 0x0)
    for _ in range(250):
        choice = rng.random()
        if choice < 0.5:
            index = rng.choice(list(GAUGES))
            await bus.read(stat_lo(index))
            await bus.read(stat_hi(index))
        elif choice < 0.8:
            await bus.read(rng.choice([STATUS, INT_STATUS]))
        elif choice < 0.9:
            await bus.write(INT_CLEAR, rng.getrandbits(4))
        else:
            await bus.write(INT_MASK, rng.getrandbits(4))
        if rng.random() < 0.05:
            await bus.write(CTRL, rng.getrandbits(2))
    await finish(bench, 300)


@cocotb.test()
async def event_queue(dut):
    bench = await start(dut, "events")
    bus = RawBus(bench)
    rng = bench.rng

    def trickle(probability):
        def source(cycle):
            events = [random_event(rng) if rng.random() < probability else None
                      for _ in range(EVENT_SOURCES)]
            return Stimulus(events=events)
        return source

    async def pop(details=True):
        await bus.read(EVENT_POP)
        if details:
            for address in (EVENT_SEQ, EVENT_FLOW, EVENT_INFO):
                await bus.read(address)

    await bus.write(INT_MASK, 0x0)
    await bus.write(EVENT_THRESHOLD, 4)
    bench.source = trickle(0.03)
    for _ in range(120):
        await pop(details=rng.random() < 0.5)
        if rng.random() < 0.1:
            await bus.read(EVENT_COUNT)
        if rng.random() < 0.05:
            await bus.write(EVENT_THRESHOLD, rng.randrange(8))

    # fill past the depth from all sources at once
    bench.source = trickle(1.0)
    await bench.cycles(40)
    bench.source = quiet()
    await bench.cycles(6)
    assert len(bench.model.queue) == 256 and bench.model.counts[STAT_EVENT_OVERFLOWS] > 0
    await bus.read(EVENT_COUNT)
    await bus.read(INT_STATUS)
    await bus.read(stat_lo(STAT_EVENT_OVERFLOWS))
    await bus.read(stat_hi(STAT_EVENT_OVERFLOWS))
    await bus.write(INT_CLEAR, 0x2)
    await bus.read(INT_STATUS)

    # increments on the overflow index from outside are ignored
    bench.source = lambda cycle: Stimulus(increments=[(STAT_EVENT_OVERFLOWS, 0xFFFF)])
    await bench.cycles(20)
    bench.source = quiet()
    await bus.read(stat_lo(STAT_EVENT_OVERFLOWS))

    # pop of a full queue in the cycle three events arrive keeps exactly one
    dut.s_csr_rready.value = 1
    arrivals = [random_event(rng) for _ in range(3)]

    def pop_with_push():
        dut.s_csr_araddr.value = EVENT_POP
        dut.s_csr_arvalid.value = 1
        return Stimulus(events=[arrivals[0], None, arrivals[1], None, None, arrivals[2], None,
                                None])

    def release():
        dut.s_csr_arvalid.value = 0
        return Stimulus()

    bench.source = one_shot(bench, [pop_with_push, release], quiet())
    await bench.cycles(12)
    dut.s_csr_rready.value = 0
    assert len(bench.model.queue) == 256
    await bus.read(EVENT_COUNT)

    # drain in order
    for _ in range(258):
        await pop(details=rng.random() < 0.25)
    await pop()
    await bus.read(EVENT_COUNT)

    # random subsets of sources against a nearly full queue
    bench.source = trickle(0.5)
    for _ in range(60):
        await pop(details=False)
    bench.source = quiet()
    for _ in range(300):
        await pop(details=rng.random() < 0.1)

    # pop of an empty queue in the cycle an event arrives
    dut.s_csr_rready.value = 1
    late = random_event(rng)

    def empty_pop_with_push():
        dut.s_csr_araddr.value = EVENT_POP
        dut.s_csr_arvalid.value = 1
        return Stimulus(events=[None] * 7 + [late])

    bench.source = one_shot(bench, [empty_pop_with_push, release], quiet())
    await bench.cycles(12)
    dut.s_csr_rready.value = 0
    await pop()
    await bus.read(EVENT_COUNT)
    await finish(bench, 500)


@cocotb.test()
async def event_threshold_interrupt(dut):
    bench = await start(dut, "threshold")
    bus = RawBus(bench)
    rng = bench.rng
    await bus.write(INT_MASK, 0xE)
    for threshold in (0, 3, 255, 1):
        await bus.write(EVENT_THRESHOLD, threshold)
        for _ in range(min(threshold, 8) + 3):
            arrival = Stimulus(events=[None] * 3 + [random_event(rng)] + [None] * 4)
            bench.source = one_shot(bench, [lambda: arrival], quiet())
            await bench.cycles(5)
            await bus.read(INT_STATUS)
        await bus.write(INT_MASK, 0xF)
        await bench.cycles(4)
        await bus.write(INT_CLEAR, 0x1)
        await bus.write(INT_MASK, 0xE)
        while bench.model.queue:
            await bus.read(EVENT_POP)
            await bus.read(INT_STATUS)
    await finish(bench, 40)


@cocotb.test()
async def interrupt_clear_races(dut):
    bench = await start(dut, "interrupts")
    bus = RawBus(bench)
    rng = bench.rng
    await bus.write(INT_MASK, 0x0)

    def write_now(address, data):
        dut.s_csr_awaddr.value = address
        dut.s_csr_wdata.value = data
        dut.s_csr_wstrb.value = 0xF
        dut.s_csr_awvalid.value = 1
        dut.s_csr_wvalid.value = 1
        dut.s_csr_bready.value = 1

    def release():
        dut.s_csr_awvalid.value = 0
        dut.s_csr_wvalid.value = 0
        return None

    # pressure and ready rise in the cycle the clear is handshaken
    for field, bit in (("pressure", 0x4), ("table_ready", 0x8)):
        for offset in (0, -1, 1):
            rising = random_status(rng, pressure=0, table_ready=0)
            high = random_status(rng, **{"pressure": 0, "table_ready": 0, field: 1})
            bench.source = quiet(rising)
            await bench.cycles(4)
            await bus.write(INT_CLEAR, 0xF)
            await bench.cycles(2)
            steps = [lambda: None] * 4
            steps[1] = lambda: Stimulus(status=high)
            steps[1 + offset] = both(lambda data=bit: write_now(INT_CLEAR, data),
                                     steps[1 + offset])
            steps[2 + offset] = both(release, steps[2 + offset])
            bench.source = one_shot(bench, steps, quiet(high))
            await bench.cycles(12)
            await bus.read(INT_STATUS)
            await bus.read(STATUS)

    # an event lost to a full queue in the cycle its clear is handshaken
    bench.source = lambda cycle: Stimulus(events=[random_event(rng)] * EVENT_SOURCES)
    await bench.cycles(40)
    bench.source = quiet()
    await bench.cycles(6)
    for offset in (1, 0, 2):
        await bus.write(INT_CLEAR, 0x2)
        await bus.read(INT_STATUS)
        lost = random_event(rng)
        steps = [lambda: Stimulus(events=[lost] + [None] * 7), lambda: Stimulus(), lambda: None,
                 lambda: None]
        steps[offset] = both(lambda: write_now(INT_CLEAR, 0x2), steps[offset])
        steps[offset + 1] = both(release, steps[offset + 1])
        bench.source = one_shot(bench, steps, quiet())
        await bench.cycles(12)
        await bus.read(INT_STATUS)
    dut.s_csr_bready.value = 0

    # masks one at a time
    for mask in (0xE, 0xD, 0xB, 0x7, 0x0, 0xF):
        await bus.write(INT_MASK, mask)
        await bench.cycles(3)
    await finish(bench, 20)


@cocotb.test()
async def bus_corner_cases(dut):
    bench = await start(dut, "bus_corners")
    bus = RawBus(bench)
    rng = bench.rng
    target = BY_NAME["TICK_CYCLES"].address

    for aw_delay, w_delay in ((0, 3), (5, 0), (0, 0), (1, 2), (7, 1)):
        await bus.write(target, rng.getrandbits(32), aw_delay=aw_delay, w_delay=w_delay)
        await bus.read(target)

    # responses held back by the manager
    for delay in (1, 4, 9):
        await bus.write(target, rng.getrandbits(32), b_delay=delay)
        await bus.read(target, r_delay=delay)
    await bus.write(0x001C, 1, b_delay=5)
    await bus.read(0x001C, r_delay=6)

    # a second access waits while the first response is held
    write = cocotb.start_soon(bus.write(target, rng.getrandbits(32), b_delay=8))
    await bench.cycles(3)
    await write
    await bus.write(target, rng.getrandbits(32))

    # read and write handshaken in one cycle, same address
    dut.s_csr_bready.value = 1
    dut.s_csr_rready.value = 1
    for address in (target, BY_NAME["HASH_KEY1[2]"].address, EVENT_THRESHOLD, INT_MASK):
        data = rng.getrandbits(32)

        def together(address=address, data=data):
            dut.s_csr_awaddr.value = address
            dut.s_csr_araddr.value = address
            dut.s_csr_wdata.value = data
            dut.s_csr_wstrb.value = 0xF
            for name in ("awvalid", "wvalid", "arvalid"):
                getattr(dut, f"s_csr_{name}").value = 1
            return None

        def release():
            for name in ("awvalid", "wvalid", "arvalid"):
                getattr(dut, f"s_csr_{name}").value = 0
            return None

        bench.source = one_shot(bench, [together, release], quiet())
        await bench.cycles(10)

    # read handshaken one cycle after the write data
    for gap in (1, 2):
        data = rng.getrandbits(32)
        steps = [lambda: None] * (gap + 2)

        def write_start(data=data):
            dut.s_csr_awaddr.value = target
            dut.s_csr_wdata.value = data
            dut.s_csr_awvalid.value = 1
            dut.s_csr_wvalid.value = 1

        def write_end():
            dut.s_csr_awvalid.value = 0
            dut.s_csr_wvalid.value = 0

        def read_start():
            dut.s_csr_araddr.value = target
            dut.s_csr_arvalid.value = 1

        def read_end():
            dut.s_csr_arvalid.value = 0

        steps[0] = write_start
        steps[1] = write_end
        steps[gap] = both(steps[gap], read_start)
        steps[gap + 1] = read_end
        bench.source = one_shot(bench, steps, quiet())
        await bench.cycles(10)
    dut.s_csr_bready.value = 0
    dut.s_csr_rready.value = 0

    # independent read and write streams
    async def writer():
        for _ in range(60):
            register = rng.choice(WRITABLE)
            await bus.write(register.address, legal_value(register, rng),
                            strobe=rng.getrandbits(4), aw_delay=rng.randrange(3),
                            w_delay=rng.randrange(3), b_delay=rng.randrange(3))

    async def reader():
        for _ in range(80):
            await bus.read(rng.choice(WRITABLE).address, r_delay=rng.randrange(3),
                           ar_delay=rng.randrange(2))

    writes = cocotb.start_soon(writer())
    await reader()
    await writes
    await finish(bench, 150)


@cocotb.test()
async def reset_in_mid_traffic(dut):
    bench = await start(dut, "reset")
    bus = RawBus(bench)
    rng = bench.rng

    def traffic(cycle):
        events = [random_event(rng) if rng.random() < 0.2 else None for _ in range(EVENT_SOURCES)]
        increments = [(index, rng.getrandbits(16)) for index in range(STATS) if rng.random() < 0.3]
        status = random_status(rng) if rng.random() < 0.1 else bench.driven.status
        return Stimulus(status=status, events=events, increments=increments)

    async def writer():
        while True:
            address = random_address(rng)
            result = await bus.write(address | rng.randrange(4),
                                     random_write_value(lookup(address), rng),
                                     strobe=rng.getrandbits(4), b_delay=rng.randrange(3))
            if result is None:
                return

    async def reader():
        while True:
            if await bus.read(random_address(rng), r_delay=rng.randrange(3)) is None:
                return

    for round_index, length in enumerate((1, 2, 4)):
        bench.source = traffic
        await bus.write(INT_MASK, rng.getrandbits(4))
        if round_index == 1:
            await bus.write(CTRL, 1)
        tasks = [cocotb.start_soon(writer()), cocotb.start_soon(reader())]
        await bench.cycles(rng.randint(150, 400))

        # events and increments keep arriving while rst_n is low and must be dropped
        await RisingEdge(dut.clk)
        bench.source = lambda cycle: Stimulus(events=traffic(cycle).events,
                                              increments=traffic(cycle).increments)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, length)
        bench.source = quiet()
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for task in tasks:
            await task
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(dut, f"s_csr_{name}").value = 0

        # everything is back at its reset value
        bench.source = quiet()
        assert not bench.model.queue and not any(bench.model.counts)
        for register in REGISTERS.values():
            await bus.read(register.address)
        await bench.settle()

    # accesses presented during reset are taken in the first cycle after it
    bench.source = traffic
    await bench.cycles(30)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.source = None
    bench._drive(Stimulus())
    dut.s_csr_awaddr.value = BY_NAME["TABLE_SIZE"].address
    dut.s_csr_wdata.value = 15
    dut.s_csr_wstrb.value = 0xF
    dut.s_csr_araddr.value = ID
    for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
        getattr(dut, f"s_csr_{name}").value = 1
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    for name in ("awvalid", "wvalid", "arvalid"):
        getattr(dut, f"s_csr_{name}").value = 0
    await bench.cycles(10)
    released = bench.release_cycles[-1]
    accepted = {kind: cycle for kind, cycle in bench.front.handshakes if kind in ("aw", "w", "ar")}
    assert accepted == {"aw": released, "w": released, "ar": released}, (
        f"handshakes {bench.front.handshakes}, expected aw, w and ar in cycle {released}")
    dut.s_csr_bready.value = 0
    dut.s_csr_rready.value = 0
    await bus.read(BY_NAME["TABLE_SIZE"].address)
    await finish(bench, 100)


@cocotb.test()
async def random_register_traffic(dut):
    bench = await start(dut, "random")
    rng = bench.rng
    state = {"status": 0}

    def traffic(cycle):
        if rng.random() < 0.02:
            state["status"] = random_status(rng)
        events = [random_event(rng) if rng.random() < 0.02 else None for _ in range(EVENT_SOURCES)]
        increments = [(index, rng.getrandbits(16)) for index in range(STATS) if rng.random() < 0.1]
        return Stimulus(status=state["status"], events=events, increments=increments)

    bench.source = traffic
    master = new_master(dut)

    def pauses(share):
        while True:
            yield rng.random() < share

    master.write_if.aw_channel.set_pause_generator(pauses(0.2))
    master.write_if.w_channel.set_pause_generator(pauses(0.3))
    master.write_if.b_channel.set_pause_generator(pauses(0.3))
    master.read_if.ar_channel.set_pause_generator(pauses(0.2))
    master.read_if.r_channel.set_pause_generator(pauses(0.3))

    async def writer(count):
        for step in range(count):
            address = random_address(rng)
            if step == count // 2:
                address, data = CTRL, 1
            else:
                data = random_write_value(lookup(address), rng)
            first = rng.randrange(4)
            lanes = (first, rng.randint(1, 4 - first)) if rng.random() < 0.3 else (0, 4)
            await master_write(master, address, data, lanes)

    async def reader(count):
        for _ in range(count):
            await master_read(master, random_address(rng))

    writes = cocotb.start_soon(writer(700))
    await reader(900)
    await writes

    await finish(bench, 1500)


@cocotb.test()
async def random_raw_traffic(dut):
    bench = await start(dut, "random_raw")
    rng = bench.rng
    state = {"status": 0}

    def traffic(cycle):
        if rng.random() < 0.02:
            state["status"] = random_status(rng)
        events = [random_event(rng) if rng.random() < 0.02 else None for _ in range(EVENT_SOURCES)]
        increments = [(index, rng.getrandbits(16)) for index in range(STATS) if rng.random() < 0.1]
        return Stimulus(status=state["status"], events=events, increments=increments)

    bench.source = traffic
    bus = RawBus(bench)

    async def raw_writer(count):
        for step in range(count):
            address = random_address(rng)
            data = 1 if step == count // 2 and address == CTRL else random_write_value(
                lookup(address), rng)
            await bus.write(address | rng.randrange(4), data, strobe=rng.getrandbits(4),
                            aw_delay=rng.randrange(3), w_delay=rng.randrange(3),
                            b_delay=rng.randrange(2))

    async def raw_reader(count):
        for _ in range(count):
            await bus.read(random_address(rng) | rng.randrange(4), r_delay=rng.randrange(2))

    writes = cocotb.start_soon(raw_writer(500))
    await raw_reader(500)
    await writes
    await finish(bench, 900)
