import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge

from cro_model import layout
from cro_model.csr_model import EVENT_SOURCES, OKAY, SLVERR, CsrModel, status_t

CLOCK_PS = 2604
REPORT_LIMIT = 12
CFG_CHECK_INTERVAL = 64
EVENT_W = layout.event_t.width


def value_of(signal):
    value = signal.value
    try:
        return int(value)
    except ValueError:
        return None


def random_event(rng, kind=None):
    return layout.event_t.pack({
        "kind": rng.randrange(18) if kind is None else kind,
        "flow_id": {"gen": rng.getrandbits(10), "handle": rng.getrandbits(22)},
        "dir": rng.getrandbits(1),
        "seq": rng.getrandbits(32),
        "detail": rng.getrandbits(26),
    })


def random_status(rng, **fields):
    values = {field: rng.getrandbits(width) for field, width in status_t.fields}
    values.update(fields)
    return status_t.pack(values)


class Stimulus:
    """Inputs presented in one cycle: packed status, events per source, (index, amount) pairs."""

    __slots__ = ("status", "events", "increments")

    def __init__(self, status=0, events=None, increments=()):
        self.status = status
        self.events = events or [None] * EVENT_SOURCES
        self.increments = list(increments)


IDLE = Stimulus()


class FrontEnd:
    def __init__(self):
        self.reset()

    def reset(self):
        self.aw_held = False
        self.w_held = False
        self.ar_held = False
        self.aw_address = 0
        self.w_data = 0
        self.w_strobe = 0
        self.write_performed = False
        self.read_performed = False
        self.b_due = None
        self.r_due = None
        self.b_resp = None
        self.r_result = None
        self.handshakes = []

    def idle(self):
        return not (self.aw_held or self.w_held or self.ar_held)


class CsrBench:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.rng = random.Random(f"csr:{name}")
        self.model = CsrModel()
        self.front = FrontEnd()
        self.errors = []
        self.cycle = 0
        self.known = False
        self.in_reset = True
        self.release_cycles = []
        self.source = None
        self.driven = Stimulus()
        self.hold_cycles = 0
        self.hold_done = Event()
        self.last_cfg_version = None
        self.writes_performed = 0
        self.reads_performed = 0
        self.responses_checked = 0

        dut.rst_n.value = 0
        for signal in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(dut, f"s_csr_{signal}").value = 0
        for signal in ("awaddr", "awprot", "wdata", "wstrb", "araddr", "arprot"):
            getattr(dut, f"s_csr_{signal}").value = 0
        self._drive(IDLE, force=True)
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        cocotb.start_soon(self._clock_loop())

    def error(self, text):
        if len(self.errors) < 100:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def check(self):
        assert not self.errors, f"{len(self.errors)} mismatches:\n" + "\n".join(
            self.errors[:REPORT_LIMIT])

    # reset

    async def reset(self, cycles=3, resume=True):
        # the units behind status are reset together with the block
        saved = self.source
        self.source = None
        self._drive(IDLE)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self.source = saved if resume else None

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def hold(self, cycles):
        """Steps the model without sampling while the bus is idle and the inputs stay fixed."""
        self.hold_done.clear()
        self.hold_cycles = cycles
        await self.hold_done.wait()

    async def settle(self, extra=6):
        while not self.front.idle():
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, extra)

    # stimulus

    def _drive(self, stimulus, force=False):
        dut = self.dut
        old = self.driven
        if force or stimulus.status != old.status:
            dut.status.value = stimulus.status
        if force or stimulus.events != old.events:
            valid = 0
            data = 0
            for source, event in enumerate(stimulus.events):
                if event is not None:
                    valid |= 1 << source
                    data |= event << (EVENT_W * source)
            dut.event_valid.value = valid
            dut.event_data.value = data
        if force or stimulus.increments != old.increments:
            strobes = 0
            amounts = 0
            for index, amount in stimulus.increments:
                strobes |= 1 << index
                amounts |= amount << (16 * index)
            dut.stat_inc.value = strobes
            dut.stat_amount.value = amounts
        self.driven = stimulus

    async def _clock_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            stimulus = self.source(self.cycle) if self.source else self.driven
            self._drive(stimulus)

            if self.hold_cycles:
                count = self.hold_cycles
                self.hold_cycles = 0
                if not self.front.idle():
                    self.error("hold requested with an access in flight")
                for _ in range(count):
                    self._step(stimulus, None, None)
                if count > 1:
                    await ClockCycles(dut.clk, count - 1)
                self.cycle += count - 1
                self.hold_done.set()
                continue

            await ReadOnly()
            self._observe(stimulus)

    def _step(self, stimulus, write, read):
        events = [event for event in stimulus.events if event is not None]
        return self.model.step(stimulus.status, events, stimulus.increments, write, read)

    # scoreboard

    def _observe(self, stimulus):
        dut = self.dut
        front = self.front
        rst_n = value_of(dut.rst_n)
        bus = {name: value_of(getattr(dut, f"s_csr_{name}")) for name in (
            "awvalid", "awready", "wvalid", "wready", "bvalid", "bready",
            "arvalid", "arready", "rvalid", "rready")}

        if rst_n != 1:
            for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
                if bus[name] != 0:
                    self.error(f"s_csr_{name} is {bus[name]} while rst_n is low")
            self.model.reset()
            front.reset()
            self.known = True
            self.in_reset = True
            self.last_cfg_version = None
            return
        if self.in_reset:
            self.in_reset = False
            self.release_cycles.append(self.cycle)
        if not self.known:
            return

        # outputs of this cycle
        irq = value_of(dut.irq)
        if irq != self.model.irq:
            self.error(f"irq {irq}, expected {self.model.irq}")
        expected = {
            "awready": int(not front.aw_held),
            "wready": int(not front.w_held),
            "arready": int(not front.ar_held),
            "bvalid": int(front.b_due is not None and self.cycle >= front.b_due),
            "rvalid": int(front.r_due is not None and self.cycle >= front.r_due),
        }
        for name, value in expected.items():
            if bus[name] != value:
                self.error(f"s_csr_{name} {bus[name]}, expected {value}")
        if bus["bvalid"] and front.b_resp is not None:
            bresp = value_of(dut.s_csr_bresp)
            if bresp != front.b_resp:
                self.error(f"bresp {bresp} for write of {front.w_data:#010x} strobe "
                           f"{front.w_strobe:#x} to {front.aw_address:#06x}, "
                           f"expected {front.b_resp}")
        if bus["rvalid"] and front.r_result is not None:
            rdata = value_of(dut.s_csr_rdata)
            rresp = value_of(dut.s_csr_rresp)
            data, resp = front.r_result
            if (rdata, rresp) != (data, resp):
                shown = "X" if rdata is None else f"{rdata:#010x}"
                self.error(f"read of {front.ar_address:#06x} returned {shown} resp {rresp}, "
                           f"expected {data:#010x} resp {resp}")

        check_cfg = self.cycle % CFG_CHECK_INTERVAL == 0
        if self.model.cfg_version != self.last_cfg_version:
            check_cfg = True
            self.last_cfg_version = self.model.cfg_version

        # accesses performed in this cycle
        write = None
        if front.aw_held and front.w_held and not front.write_performed:
            write = (front.aw_address, front.w_data, front.w_strobe)
            front.write_performed = True
            front.b_due = self.cycle + 1
            self.writes_performed += 1
            check_cfg = True
        read = None
        if front.ar_held and not front.read_performed and write is None:
            read = front.ar_address
            front.read_performed = True
            front.r_due = self.cycle + 3
            self.reads_performed += 1

        if check_cfg:
            cfg = value_of(dut.cfg)
            if cfg != self.model.cfg_word():
                self.error("cfg differs: " + self._cfg_difference(cfg))

        write_okay, read_result = self._step(stimulus, write, read)
        if write is not None:
            front.b_resp = OKAY if write_okay else SLVERR
        if read is not None:
            data, okay = read_result
            front.r_result = (data, OKAY if okay else SLVERR)

        # handshakes of this cycle
        if bus["awvalid"] and bus["awready"]:
            front.aw_held = True
            front.aw_address = value_of(dut.s_csr_awaddr)
            front.handshakes.append(("aw", self.cycle))
        if bus["wvalid"] and bus["wready"]:
            front.w_held = True
            front.w_data = value_of(dut.s_csr_wdata)
            front.w_strobe = value_of(dut.s_csr_wstrb)
            front.handshakes.append(("w", self.cycle))
        if bus["bvalid"] and bus["bready"]:
            front.aw_held = front.w_held = front.write_performed = False
            front.b_due = front.b_resp = None
            front.handshakes.append(("b", self.cycle))
            self.responses_checked += 1
        if bus["arvalid"] and bus["arready"]:
            front.ar_held = True
            front.ar_address = value_of(dut.s_csr_araddr)
            front.handshakes.append(("ar", self.cycle))
        if bus["rvalid"] and bus["rready"]:
            front.ar_held = front.read_performed = False
            front.r_due = front.r_result = None
            front.handshakes.append(("r", self.cycle))
            self.responses_checked += 1

    def _cfg_difference(self, seen):
        if seen is None:
            return "cfg carries X or Z"
        expected = layout.cfg_t.unpack(self.model.cfg_word())
        actual = layout.cfg_t.unpack(seen)
        for field, _ in layout.cfg_t.fields:
            if expected[field] != actual[field]:
                return f"{field} is {actual[field]}, expected {expected[field]}"
        return "no field differs"


class RawBus:
    """Drives s_csr directly, with AW and W in either order and ready held low on request."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut

    async def _present(self, valid, ready, delay):
        dut = self.dut
        for _ in range(delay):
            await RisingEdge(dut.clk)
        valid.value = 1
        while True:
            await ReadOnly()
            if self.dut.rst_n.value != 1:
                await RisingEdge(dut.clk)
                valid.value = 0
                return None
            if ready.value == 1:
                cycle = self.bench.cycle
                await RisingEdge(dut.clk)
                valid.value = 0
                return cycle
            await RisingEdge(dut.clk)

    async def _accept(self, valid, ready, delay):
        # ready stays low until valid has been seen for delay cycles
        dut = self.dut
        waited = 0
        if delay == 0:
            ready.value = 1
        while True:
            await ReadOnly()
            if dut.rst_n.value != 1:
                await RisingEdge(dut.clk)
                ready.value = 0
                return None
            if valid.value == 1:
                if ready.value == 1:
                    cycle = self.bench.cycle
                    await RisingEdge(dut.clk)
                    ready.value = 0
                    return cycle
                waited += 1
            await RisingEdge(dut.clk)
            if waited >= delay:
                ready.value = 1

    async def write(self, address, data, strobe=0xF, aw_delay=0, w_delay=0, b_delay=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.s_csr_awaddr.value = address
        dut.s_csr_awprot.value = self.bench.rng.getrandbits(3)
        dut.s_csr_wdata.value = data
        dut.s_csr_wstrb.value = strobe
        dut.s_csr_bready.value = 0
        aw = cocotb.start_soon(self._present(dut.s_csr_awvalid, dut.s_csr_awready, aw_delay))
        w = cocotb.start_soon(self._present(dut.s_csr_wvalid, dut.s_csr_wready, w_delay))
        b = cocotb.start_soon(self._accept(dut.s_csr_bvalid, dut.s_csr_bready, b_delay))
        aw_cycle = await aw
        w_cycle = await w
        if aw_cycle is None or w_cycle is None:
            b.cancel()
            dut.s_csr_bready.value = 0
            return None
        b_cycle = await b
        if b_cycle is None:
            return None
        return aw_cycle, w_cycle, b_cycle

    async def read(self, address, r_delay=0, ar_delay=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.s_csr_araddr.value = address
        dut.s_csr_arprot.value = self.bench.rng.getrandbits(3)
        dut.s_csr_rready.value = 0
        r = cocotb.start_soon(self._accept(dut.s_csr_rvalid, dut.s_csr_rready, r_delay))
        ar_cycle = await self._present(dut.s_csr_arvalid, dut.s_csr_arready, ar_delay)
        if ar_cycle is None:
            r.cancel()
            dut.s_csr_rready.value = 0
            return None
        r_cycle = await r
        if r_cycle is None:
            return None
        return ar_cycle, r_cycle
