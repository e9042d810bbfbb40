import os

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from common_util import rng_for, start_clock
from cro_model import layout as L

ROW_BYTES = 64
MAX_LATENCY = 120
GENERATIONS = 1 << L.GEN_W
FLOW_ID_W = L.GEN_W + L.HANDLE_W


class DramModel:
    """Memory behind the stack's read and write channels.

    Read data is taken when the response is sent, so a write accepted after a
    read can change what that read returns, as it may in cro_mem.
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.mem = {}
        self.written = set()
        self.pending = []
        self.reads = 0
        self.writes = 0
        self.read_ready_rate = 0.8
        self.write_ready_rate = 0.8
        self.region = (0, 0)
        self.tag = None
        self.stall_rate = 0.0
        self.read_stall = 0
        self.write_stall = 0

    def reset(self):
        self.pending.clear()
        self.read_stall = 0
        self.write_stall = 0

    def drive(self, cycle):
        dut = self.dut

        # now and then a channel stops accepting for a long stretch
        if self.read_stall == 0 and self.rng.random() < self.stall_rate:
            self.read_stall = self.rng.randint(20, 150)
        if self.write_stall == 0 and self.rng.random() < self.stall_rate:
            self.write_stall = self.rng.randint(20, 150)
        read_ready = self.read_stall == 0 and self.rng.random() < self.read_ready_rate
        write_ready = self.write_stall == 0 and self.rng.random() < self.write_ready_rate
        self.read_stall = max(0, self.read_stall - 1)
        self.write_stall = max(0, self.write_stall - 1)
        dut.rd_req_ready.value = int(read_ready)
        dut.wr_req_ready.value = int(write_ready)
        due = [entry for entry in self.pending if entry[0] <= cycle]
        if due and self.rng.random() < 0.9:
            entry = self.rng.choice(due)
            self.pending.remove(entry)
            _, address, tag = entry
            dut.rd_rsp_valid.value = 1
            dut.rd_rsp_data.value = self.mem.get(address, 0)
            dut.rd_rsp_tag.value = tag
            dut.rd_rsp_last.value = 1
        else:
            dut.rd_rsp_valid.value = 0
            dut.rd_rsp_data.value = self.rng.getrandbits(512)
            dut.rd_rsp_tag.value = self.rng.getrandbits(8)
            dut.rd_rsp_last.value = 0

    def check_address(self, address, kind):
        low, high = self.region
        assert address % ROW_BYTES == 0, f"{kind} address {address:#x} not beat aligned"
        assert low <= address < high, f"{kind} address {address:#x} outside the stack region"

    def sample(self, cycle):
        dut = self.dut
        if int(dut.rd_req_valid.value) and int(dut.rd_req_ready.value):
            address = int(dut.rd_req_addr.value)
            self.check_address(address, "read")
            assert int(dut.rd_req_beats.value) == 0, "refill read longer than one beat"
            assert address in self.written, f"read of a row never written at {address:#x}"
            tag = int(dut.rd_req_tag.value)
            assert self.tag is None or tag == self.tag
            self.pending.append((cycle + self.rng.randint(1, MAX_LATENCY), address, tag))
            self.reads += 1
        if int(dut.wr_req_valid.value) and int(dut.wr_req_ready.value):
            address = int(dut.wr_req_addr.value)
            self.check_address(address, "write")
            strobe = int(dut.wr_req_strb.value)
            data = int(dut.wr_req_data.value)
            old = self.mem.get(address, 0)
            for byte in range(ROW_BYTES):
                if strobe >> byte & 1:
                    mask = 0xFF << (8 * byte)
                    old = (old & ~mask) | (data & mask)
            self.mem[address] = old
            self.written.add(address)
            self.writes += 1


class FreeStackBench:
    def __init__(self, dut, name):
        self.dut = dut
        self.rng = rng_for(dut, name)
        self.ptr_w = int(dut.PTR_W.value)
        self.spill_high = int(dut.SPILL_HIGH.value)
        self.pool_size = int(os.environ.get("FREE_STACK_COUNT", 1 << self.ptr_w))
        self.entry_bytes = 4 if self.ptr_w <= 30 else 8
        self.dram = DramModel(dut, self.rng)
        self.dram.tag = int(dut.TAG_BASE.value)

        # a stack of flow ids gets {generation + 1, handle} back for every id freed
        self.flow_ids = self.ptr_w == FLOW_ID_W
        self.index_w = L.HANDLE_W if self.flow_ids else self.ptr_w
        self.index_mask = (1 << self.index_w) - 1
        self.latest = {}

        self.count = 0
        self.outstanding = set()
        self.allocated = []
        self.cycle = 0
        self.in_reset = False
        self.free_pending = None
        self.free_accepted = 0
        self.free_offered = 0

    def configure(self, count, base):
        self.dut.cfg_count.value = count
        self.dut.cfg_base.value = base
        self.next_count = count
        # a dead spill raised before an init may still land in the old region
        low, high = self.dram.region
        size = -(-count * self.entry_bytes // ROW_BYTES) * ROW_BYTES
        if low == base:
            high = max(high, base + size)
        else:
            high = base + size
        self.dram.region = (base, high)

    async def start(self, count, base=0x4000_0000):
        dut = self.dut
        start_clock(dut)
        dut.init.value = 0
        dut.alloc_ready.value = 0
        dut.free_valid.value = 0
        dut.free_ptr.value = 0
        dut.rd_rsp_valid.value = 0
        dut.wr_rsp_valid.value = 0
        dut.wr_rsp_tag.value = 0
        self.configure(count, base)
        await self.reset(3)

    async def reset(self, length):
        self.dut.rst_n.value = 0
        self.in_reset = True
        for cycle in range(length):
            await self.step(0, check_reset_cycle=cycle)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.dram.reset()
        self.count = self.next_count
        self.outstanding.clear()
        self.latest.clear()
        self.free_pending = None

    def reissue(self, number):
        """The number pushed when an allocated number is freed."""
        if not self.flow_ids:
            return number
        generation = (number >> L.HANDLE_W) + 1
        return (generation % GENERATIONS) << L.HANDLE_W | number & self.index_mask

    def returned(self, numbers):
        return [self.reissue(number) for number in numbers]

    def pool_numbers(self):
        """Every number of the pool once all are back, in ascending order."""
        return sorted(self.latest.get(index, index) for index in range(self.count))

    async def step(self, alloc_ready, free_ptr=None, init=False, check_reset_cycle=None):
        """One clock cycle: drive, check, and account the handshakes."""
        dut = self.dut
        if self.free_pending is None and free_ptr is not None:
            self.free_pending = free_ptr
        dut.alloc_ready.value = int(alloc_ready)
        dut.free_valid.value = int(self.free_pending is not None)
        dut.free_ptr.value = self.reissue(self.free_pending) if self.free_pending is not None else 0
        dut.init.value = int(init)
        self.dram.drive(self.cycle)
        await ReadOnly()

        fired = None
        if self.in_reset:
            assert int(dut.free_ready.value) == 0, "free_ready high in reset"
            if check_reset_cycle:
                assert int(dut.alloc_valid.value) == 0, "alloc_valid high in reset"
            self.dram.sample(self.cycle)
            await RisingEdge(dut.clk)
            self.cycle += 1
            return None

        free_count = int(dut.free_count.value)
        expected = self.count - len(self.outstanding)
        assert free_count == expected, f"free_count {free_count}, expected {expected}"
        assert int(dut.empty.value) == int(free_count == 0), "empty disagrees with free_count"

        if init:
            assert int(dut.alloc_valid.value) == 0 and int(dut.free_ready.value) == 0
        if int(dut.alloc_valid.value):
            assert free_count > 0, "alloc offered from an empty pool"
            if alloc_ready:
                fired = int(dut.alloc_ptr.value)
                index = fired & self.index_mask
                assert index < self.count, f"number {fired:#x} outside 0..{self.count - 1}"
                assert fired not in self.outstanding, f"number {fired:#x} handed out twice"
                expected = self.latest.get(index, index)
                assert fired == expected, f"number {fired:#x} handed out, pool holds {expected:#x}"
                self.outstanding.add(fired)
                self.allocated.append(fired)
        if self.free_pending is not None:
            self.free_offered += 1
            if int(dut.free_ready.value):
                pushed = self.reissue(self.free_pending)
                self.latest[pushed & self.index_mask] = pushed
                self.outstanding.discard(self.free_pending)
                self.free_pending = None
                self.free_accepted += 1
        self.dram.sample(self.cycle)
        await RisingEdge(dut.clk)
        self.cycle += 1

        if init:
            self.count = self.next_count
            self.outstanding.clear()
            self.latest.clear()
            self.free_pending = None
        return fired

    def pick_free(self):
        candidates = self.outstanding - ({self.free_pending} if self.free_pending is not None else set())
        if not candidates:
            return None
        return self.rng.choice(sorted(candidates))

    async def traffic(self, cycles, alloc_rate, free_rate, ready_rate=1.0):
        for _ in range(cycles):
            free_ptr = None
            if self.free_pending is None and self.rng.random() < free_rate:
                free_ptr = self.pick_free()
            want = self.rng.random() < alloc_rate and self.rng.random() < ready_rate
            await self.step(want, free_ptr)

    async def free_all(self, numbers, alloc_ready=False):
        for number in numbers:
            await self.step(alloc_ready, number)
            while self.free_pending is not None:
                await self.step(alloc_ready)

    async def alloc_n(self, wanted, limit=None, ready_rate=1.0):
        got = []
        limit = limit or wanted * 4 + 2 * MAX_LATENCY + 100
        for _ in range(limit):
            if len(got) == wanted:
                break
            number = await self.step(self.rng.random() < ready_rate)
            if number is not None:
                got.append(number)
        assert len(got) == wanted, f"only {len(got)} of {wanted} numbers came out"
        return got

    async def settle(self, cycles=2 * MAX_LATENCY + 50):
        for _ in range(cycles):
            await self.step(False)

    async def verify_nothing_lost(self):
        """Return every number, then take the whole pool out again."""
        await self.free_all(sorted(self.outstanding, key=lambda _: self.rng.random()))
        await self.settle()
        got = await self.alloc_n(self.count)
        assert sorted(got) == self.pool_numbers(), "pool lost or duplicated numbers"
        for _ in range(50):
            await self.step(True)
        assert int(self.dut.alloc_valid.value) == 0 and int(self.dut.empty.value) == 1


def run_breaks(numbers):
    return sum(1 for before, after in zip(numbers, numbers[1:]) if after != before + 1)


@cocotb.test()
async def bump_then_exhaust(dut):
    bench = FreeStackBench(dut, "bump_then_exhaust")
    count = bench.pool_size - 3
    await bench.start(count)

    # alloc asked in the first cycle after reset
    got = await bench.alloc_n(count, limit=count + 3)
    assert got == list(range(count)), "bump pointer did not hand out 0, 1, 2, ..."
    assert bench.cycle - 3 <= count + 2, "bump pointer slower than one per cycle"
    for _ in range(30):
        assert await bench.step(True) is None
    assert int(dut.empty.value) == 1
    assert bench.dram.reads == 0 and bench.dram.writes == 0


@cocotb.test()
async def sequential_frees_come_back_consecutive(dut):
    bench = FreeStackBench(dut, "sequential_frees")
    count = bench.pool_size
    await bench.start(count)
    await bench.alloc_n(count)

    # one ascending run
    first = count // 3
    run = list(range(first, first + 40))
    await bench.free_all(run)
    await bench.settle(20)
    assert await bench.alloc_n(len(run)) == bench.returned(run), \
        "ascending frees did not come back as a run"

    # many runs, enough to spill, each freed in ascending order
    runs = []
    numbers = sorted(bench.outstanding, key=bench.reissue)
    index = 0
    while index < len(numbers):
        length = bench.rng.randint(1, 5)
        run = numbers[index:index + 1]
        while len(run) < length and index + len(run) < len(numbers) and \
                bench.reissue(numbers[index + len(run)]) == bench.reissue(run[-1]) + 1:
            run.append(numbers[index + len(run)])
        runs.append(run)
        index += len(run)
    bench.rng.shuffle(runs)
    writes_before = bench.dram.writes
    for run in runs:
        await bench.free_all(run)
    await bench.settle()
    assert bench.dram.writes > writes_before, "no spill with more runs than the cache holds"
    got = await bench.alloc_n(len(numbers))
    assert sorted(got) == sorted(bench.returned(numbers))
    position = {number: place for place, number in enumerate(got)}
    for run in runs:
        places = [position[number] for number in bench.returned(run)]
        assert places == list(range(places[0], places[0] + len(run))), \
            f"run {run[0]}..{run[-1]} split on the way out"
    assert bench.dram.reads > 0, "no refill"
    assert run_breaks(got) <= len(runs)


@cocotb.test()
async def random_traffic_with_spills(dut):
    bench = FreeStackBench(dut, "random_traffic")
    count = bench.pool_size
    await bench.start(count, base=0x12_3456_7000)
    bench.dram.stall_rate = 0.005
    phases = [
        (600, 0.9, 0.2, 1.0),
        (800, 0.1, 0.9, 0.5),
        (800, 0.8, 0.3, 0.7),
        (800, 0.5, 0.5, 0.6),
        (600, 0.2, 0.8, 1.0),
        (800, 0.9, 0.6, 0.9),
    ]
    bench.dram.read_ready_rate = 0.6
    bench.dram.write_ready_rate = 0.5
    for cycles, alloc_rate, free_rate, ready_rate in phases:
        await bench.traffic(cycles, alloc_rate, free_rate, ready_rate)
    assert bench.dram.writes > 4 and bench.dram.reads > 4, \
        f"spill and refill not exercised ({bench.dram.writes} writes, {bench.dram.reads} reads)"
    await bench.verify_nothing_lost()


@cocotb.test()
async def churn_around_the_thresholds(dut):
    bench = FreeStackBench(dut, "churn")
    count = bench.pool_size
    await bench.start(count)
    bench.dram.stall_rate = 0.01
    await bench.alloc_n(count)

    # short alternating bursts keep refills in flight while spills are wanted
    for _ in range(40):
        await bench.traffic(bench.rng.randint(20, 80), 0.95, 0.1)
        await bench.traffic(bench.rng.randint(20, 80), 0.05, 1.0)
    assert bench.dram.writes > 10 and bench.dram.reads > 10, \
        f"thresholds not crossed ({bench.dram.writes} writes, {bench.dram.reads} reads)"
    await bench.verify_nothing_lost()


@cocotb.test()
async def init_with_spill_pending(dut):
    bench = FreeStackBench(dut, "init_with_spill")
    count = bench.pool_size
    await bench.start(count)
    await bench.alloc_n(count)
    bench.dram.write_ready_rate = 0.0
    for number in bench.rng.sample(sorted(bench.outstanding), count // 2):
        await bench.step(False, number)
        while bench.free_pending is not None:
            await bench.step(False)
        if int(dut.wr_req_valid.value):
            break
    for _ in range(5):
        await bench.step(False)
    assert int(dut.wr_req_valid.value), "no spill held back by the write channel"

    bench.configure(count, 0x4000_0000)
    await bench.step(True, init=True)
    for _ in range(10):
        await bench.step(True)
    bench.dram.write_ready_rate = 0.7
    await bench.traffic(2000, 0.5, 0.5, 0.8)
    await bench.verify_nothing_lost()


@cocotb.test()
async def init_with_reads_in_flight(dut):
    bench = FreeStackBench(dut, "init_with_reads")
    count = bench.pool_size
    await bench.start(count)
    await bench.alloc_n(count)
    await bench.free_all(bench.rng.sample(sorted(bench.outstanding), count))
    await bench.settle()

    # refills start as soon as allocation drains the cache
    reads_before = bench.dram.reads
    for _ in range(400):
        await bench.step(True)
        if bench.dram.pending and bench.dram.reads > reads_before + 1:
            break
    assert bench.dram.pending, "no refill in flight to be dropped"

    new_count = count - 37
    bench.configure(new_count, 0x4000_0000)
    await bench.step(True, init=True)
    got = await bench.alloc_n(new_count)
    assert got == list(range(new_count)), "init did not restart the bump pointer"
    await bench.settle()
    await bench.traffic(1500, 0.5, 0.5, 0.8)
    await bench.verify_nothing_lost()


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = FreeStackBench(dut, "reset_mid_traffic")
    count = bench.pool_size
    await bench.start(count)
    await bench.traffic(700, 0.8, 0.3)
    await bench.traffic(500, 0.3, 0.8)
    await bench.reset(4)

    # alloc asked in the first cycle after reset
    got = await bench.alloc_n(8, limit=10)
    assert got == list(range(8)), f"after reset got {got}"
    await bench.traffic(1500, 0.6, 0.5, 0.8)
    await bench.verify_nothing_lost()


@cocotb.test()
async def sustained_rate(dut):
    bench = FreeStackBench(dut, "sustained_rate")
    count = bench.pool_size
    await bench.start(count)
    bench.dram.read_ready_rate = 1.0
    bench.dram.write_ready_rate = 1.0
    await bench.alloc_n(count)

    # frees at one per cycle, no run longer than one
    order = sorted(range(count), key=lambda number: (number % 2, bench.rng.random()))
    start = bench.cycle
    await bench.free_all(order)
    free_cycles = bench.cycle - start
    assert free_cycles <= count * 1.02 + 20, f"{count} frees took {free_cycles} cycles"

    # allocs at one per cycle through the refill path
    await bench.settle()
    start = bench.cycle
    got = await bench.alloc_n(count)
    alloc_cycles = bench.cycle - start
    assert sorted(got) == bench.pool_numbers()
    assert alloc_cycles <= count * 1.02 + 20, f"{count} allocs took {alloc_cycles} cycles"

    # both at once around a half-full pool
    await bench.free_all(bench.rng.sample(sorted(bench.outstanding), count // 2))
    await bench.settle()
    fired = 0
    cycles = 2000
    for _ in range(cycles):
        if await bench.step(True, bench.pick_free()) is not None:
            fired += 1
    assert fired >= cycles * 0.98, f"{fired} allocs in {cycles} cycles of mixed traffic"
    assert bench.free_accepted >= bench.free_offered * 0.98
    dut._log.info("free %d cycles, alloc %d cycles for %d numbers, mixed %d/%d",
                  free_cycles, alloc_cycles, count, fired, cycles)


@cocotb.test()
async def generation_wraps(dut):
    bench = FreeStackBench(dut, "generation_wraps")
    count = bench.pool_size
    await bench.start(count)
    await bench.alloc_n(count)

    # one run recycled until its next free pushes the last generation
    first = count // 2
    run = list(range(first, first + 8))
    for _ in range(GENERATIONS - 2):
        await bench.free_all(run)
        got = await bench.alloc_n(len(run))
        assert got == bench.returned(run), f"recycled run came back as {got}"
        run = got

    # the run lands in a spilled row between single numbers
    others = sorted(bench.outstanding - set(run), key=lambda _: bench.rng.random())
    below = bench.spill_high + 16
    await bench.free_all(others[:below] + run + others[below:])
    await bench.settle()
    assert bench.dram.writes > 0, "nothing spilled"
    run = bench.returned(run)
    got = await bench.alloc_n(count)
    assert sorted(got) == bench.pool_numbers(), "pool lost or duplicated numbers"
    start = got.index(run[0])
    assert got[start:start + len(run)] == run, "run split on its way through dram"

    # the generation wraps to zero
    await bench.free_all(run)
    got = await bench.alloc_n(len(run))
    assert got == bench.returned(run), f"wrapped run came back as {got}"
    await bench.verify_nothing_lost()
