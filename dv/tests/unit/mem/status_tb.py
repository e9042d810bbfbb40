import random

import cocotb
from cocotb.handle import HierarchyObject

from cro_model.dram import RESP_OKAY, AxiDram, port_of
from cro_model.mem_model import CLIENTS, READ_IDS
from mem_tb import ALL_STROBES, MemBench, RandomTraffic, block_on_port

RESP_SLVERR = 2
RESP_DECERR = 3
PULSES = ("stat_read_issued", "stat_write_issued", "stat_read_stall", "stat_write_stall")
# error responses of the previous cycle, two bits a port
ERROR_COUNT = "stat_error"
COUNTS = ("reads_in_flight", "writes_in_flight")
WRITE_BURSTS = 128

# a read stall is required once the AR pipeline must be full
STALL_WAITING = 8
STALL_AR_LOW = 16


def find_mem(dut):
    for handle in dut:
        if not isinstance(handle, HierarchyObject):
            continue
        try:
            handle.stat_read_issued
        except AttributeError:
            continue
        return handle
    raise AssertionError("no instance below the harness drives stat_read_issued")


def block_lines(block):
    return {(block << 2) + beat for beat in range(4)}


class FaultyDram(AxiDram):
    def __init__(self, *args, error_lines=(), error_code=RESP_SLVERR, **options):
        self.error_lines = set(error_lines)
        self.error_code = error_code
        self.driven_resp = {"rresp": RESP_OKAY, "bresp": RESP_OKAY}
        super().__init__(*args, **options)

    def _drive_idle(self):
        super()._drive_idle()
        self.driven_resp = {"rresp": RESP_OKAY, "bresp": RESP_OKAY}

    def _respond(self, name, faulty):
        value = self.error_code if faulty else RESP_OKAY
        if self.driven_resp[name] != value:
            self.sig[name].value = value
            self.driven_resp[name] = value

    def _drive(self, cycle):
        super()._drive(cycle)

        # the response code follows the line of the beat or burst on the bus
        if self.rvalid:
            burst = self.active
            self._respond("rresp", (burst.addr >> 6) + burst.sent in self.error_lines)
        if self.bvalid:
            burst = self.b_active
            first = burst.addr >> 6
            self._respond("bresp", any(first + beat in self.error_lines
                                       for beat in range(len(burst.beats))))


class Tally:
    __slots__ = ("read_accepts", "ar", "reads_done", "write_accepts", "aw", "aw_beats", "b")

    def __init__(self):
        self.clear()

    def clear(self):
        for name in self.__slots__:
            setattr(self, name, 0)


class PortEvents:
    __slots__ = ("ar", "aw", "r_error", "b_error", "offered", "accepted", "waiting",
                 "ar_low", "clean")


class StatusBench(MemBench):
    def __init__(self, dut, name, error_lines=((), ()), latency=120, jitter=40, axi_ready=0.8,
                 b_latency=(8, 60), r_rate=1.0):
        self.withdraw = None
        super().__init__(dut, name, latency=latency, jitter=jitter, axi_ready=axi_ready,
                         b_latency=b_latency, r_rate=r_rate)
        codes = (RESP_SLVERR, RESP_DECERR)
        self.drams = [
            FaultyDram(dut, f"m{port}_axi_", self.memory, f"{name}:dram{port}", port=port,
                       latency=latency, jitter=jitter, ar_rate=axi_ready, aw_rate=axi_ready,
                       w_rate=axi_ready, r_rate=r_rate, b_latency=b_latency,
                       error_lines=error_lines[port], error_code=codes[port])
            for port in range(2)
        ]

        mem = find_mem(dut)
        dut._log.info(f"status outputs read from instance {mem._name}")
        self.status = {name: getattr(mem, name) for name in PULSES + (ERROR_COUNT,) + COUNTS}
        self.count_bits = len(self.status["reads_in_flight"]) // 2
        self.totals = [Tally(), Tally()]
        self.previous = None
        self.ar_low = [0, 0]
        self.clean_writes = False
        self.history = []
        self.failures = {}
        self.pulses = {name: [0, 0] for name in PULSES + (ERROR_COUNT,)}
        self.handshakes = {name: [0, 0] for name in ("ar", "aw", "error", "double_error")}
        self.peak = {name: [0, 0] for name in COUNTS}

    def mismatch(self, kind, text):
        entry = self.failures.setdefault(kind, [0, f"cycle {self.cycle}: {text}"])
        entry[0] += 1

    def check(self):
        self.errors[:0] = [f"{kind}: {count} cycles, first in {first}"
                           for kind, (count, first) in self.failures.items()]
        super().check()

    def _drive_requests(self):
        # withdrawn after the accepts of the last cycle were applied, so none is lost
        if self.withdraw is not None:
            for client in range(CLIENTS):
                op = self.wr_cur[client]
                if op is not None and self.withdraw(op):
                    self.wr_cur[client] = None
        super()._drive_requests()

    # per-cycle sampling

    def _read_status(self):
        status = {}
        for name in PULSES:
            value = int(self.status[name].value)
            status[name] = (value & 1, value >> 1 & 1)
        value = int(self.status[ERROR_COUNT].value)
        status[ERROR_COUNT] = (value & 3, value >> 2 & 3)
        mask = (1 << self.count_bits) - 1
        for name in COUNTS:
            value = int(self.status[name].value)
            status[name] = (value & mask, value >> self.count_bits & mask)
        return status

    def _sample(self):
        super()._sample()
        status = self._read_status()
        if self.previous is not None:
            self._compare(self.previous, status)
        self.history.append((self.cycle, status))
        self.previous = self._observe()

    def _observe(self):
        if not self.rst_n:
            for tally in self.totals:
                tally.clear()
            return "reset"

        events = []
        for port in range(2):
            item = PortEvents()
            tally = self.totals[port]
            dram = self.drams[port]
            seen = dram.sampled or {}
            item.ar = int("ar" in seen)
            item.aw = int("aw" in seen)
            item.r_error = bool(seen.get("r")) and int(dram.sig["rresp"].value) != RESP_OKAY
            item.b_error = bool(seen.get("b")) and int(dram.sig["bresp"].value) != RESP_OKAY
            item.offered = 0
            item.accepted = 0
            item.waiting = tally.read_accepts - tally.ar
            self.ar_low[port] = 0 if dram.arready else self.ar_low[port] + 1
            item.ar_low = self.ar_low[port]
            item.clean = self.clean_writes

            tally.ar += item.ar
            tally.aw += item.aw
            if item.aw:
                tally.aw_beats += seen["aw"][2] + 1
            tally.b += int(bool(seen.get("b")))
            self.handshakes["ar"][port] += item.ar
            self.handshakes["aw"][port] += item.aw
            self.handshakes["error"][port] += item.r_error + item.b_error
            self.handshakes["double_error"][port] += item.r_error and item.b_error
            events.append(item)

        rd_ready, wr_ready, rsp_valid, _, rsp_tag, rsp_last, _, _ = self.seen
        for client in range(CLIENTS):
            op = self.wr_cur[client]
            if op is not None:
                port = port_of(op.addr)
                events[port].offered += 1
                if wr_ready >> client & 1:
                    events[port].accepted += 1
                    self.totals[port].write_accepts += 1
            op = self.rd_cur[client]
            if op is not None and rd_ready >> client & 1:
                self.totals[port_of(op.addr)].read_accepts += 1
            if rsp_valid >> client & rsp_last >> client & 1:
                op = self.reads[client].get(rsp_tag >> (8 * client) & 0xFF)
                if op is not None:
                    self.totals[port_of(op.addr)].reads_done += 1
        return events

    def _compare(self, previous, status):
        for port in range(2):
            for name in PULSES + (ERROR_COUNT,):
                self.pulses[name][port] += status[name][port]
            for name in COUNTS:
                self.peak[name][port] = max(self.peak[name][port], status[name][port])

            if previous == "reset":
                for name in PULSES + (ERROR_COUNT,) + COUNTS:
                    if status[name][port]:
                        self.mismatch(f"{name}[{port}] after a reset cycle",
                                      f"value {status[name][port]}")
                continue

            item = previous[port]
            tally = self.totals[port]

            # pulses one cycle after their handshakes
            expected = {"stat_read_issued": item.ar, "stat_write_issued": item.aw,
                        ERROR_COUNT: int(item.r_error) + int(item.b_error)}
            for name, value in expected.items():
                if status[name][port] != value:
                    self.mismatch(f"{name}[{port}]",
                                  f"value {status[name][port]}, expected {value}")

            refused = item.offered and not item.accepted
            if status["stat_write_stall"][port] and not refused:
                self.mismatch(f"stat_write_stall[{port}] without a refused write",
                              f"{item.offered} writes offered, {item.accepted} accepted")
            if item.clean and refused and not status["stat_write_stall"][port]:
                self.mismatch(f"stat_write_stall[{port}] low with the buffers full",
                              f"{item.offered} writes offered, none accepted")

            if status["stat_read_stall"][port] and not item.waiting:
                self.mismatch(f"stat_read_stall[{port}] with no read waiting", "")
            if item.waiting >= STALL_WAITING and item.ar_low >= STALL_AR_LOW and \
                    not status["stat_read_stall"][port]:
                self.mismatch(f"stat_read_stall[{port}] low behind arready",
                              f"{item.waiting} reads waiting, arready low {item.ar_low} cycles")

            # issued reads count from the ID, at the latest from the AR handshake
            issued = tally.ar - tally.reads_done
            low, high = issued, issued + tally.read_accepts - tally.ar
            value = status["reads_in_flight"][port]
            if not low <= value <= min(high, READ_IDS):
                self.mismatch(f"reads_in_flight[{port}]",
                              f"value {value}, expected {low} to {high}")

            # a burst is opened before its AW, and every unissued one holds an accepted beat
            opened = tally.aw - tally.b
            low, high = opened, opened + max(0, tally.write_accepts - tally.aw_beats)
            value = status["writes_in_flight"][port]
            if not low <= value <= min(high, WRITE_BURSTS):
                self.mismatch(f"writes_in_flight[{port}]",
                              f"value {value}, expected {low} to {high}")

    def summary(self):
        return (f"AR {self.handshakes['ar']}, AW {self.handshakes['aw']}, error responses "
                f"{self.handshakes['error']}, pulses {self.pulses}, peaks {self.peak}")


def trace(bench, name, port, first, last):
    return [status[name][port] for cycle, status in bench.history if first <= cycle <= last]


@cocotb.test()
async def random_traffic_with_errors(dut):
    rng = random.Random("status_random")
    traffic = RandomTraffic(rng)
    error_blocks = []
    for port in range(2):
        block = next((block for block in traffic.hot if port_of(block << 8) == port), None)
        if block is None:
            block = block_on_port(rng, port)
            traffic.hot[port] = block
        error_blocks.append(block)
    bench = StatusBench(dut, "status_random", latency=60, jitter=30, axi_ready=0.75,
                        b_latency=(10, 60), r_rate=0.9,
                        error_lines=[block_lines(block) for block in error_blocks])
    await bench.start()
    bench.read_source = traffic.read
    bench.write_source = traffic.write
    await bench.step(1500)

    # reset with traffic in flight and requests waiting
    bench.reset(6)
    await bench.step(8)
    await bench.step(1500)
    await bench.drain(limit=1500, quiet=20)

    dut._log.info(f"random: {bench.summary()}")
    bench.compare_memory()
    bench.check()
    for port in range(2):
        assert bench.handshakes["error"][port] >= 10, \
            f"only {bench.handshakes['error'][port]} error responses on port {port}"
        assert bench.pulses["stat_read_issued"][port] == bench.handshakes["ar"][port]
        assert bench.pulses["stat_write_issued"][port] == bench.handshakes["aw"][port]
        assert bench.pulses[ERROR_COUNT][port] == bench.handshakes["error"][port]
    final = bench.history[-1][1]
    assert final["reads_in_flight"] == (0, 0) and final["writes_in_flight"] == (0, 0), \
        f"in-flight counts {final['reads_in_flight']} and {final['writes_in_flight']} when idle"


@cocotb.test()
async def write_stall_under_backpressure(dut):
    bench = StatusBench(dut, "status_write_stall", latency=40, jitter=0, axi_ready=1.0,
                        b_latency=(8, 20))
    await bench.start()
    rng = bench.rng

    # no reads and no completions here, so a refused write can only mean full buffers
    bench.clean_writes = True

    for port in range(2):
        other = 1 - port
        mode = {"blocked": True}

        def write(client, cycle, port=port, other=other, mode=mode):
            if client < 6 and mode["blocked"]:
                return block_on_port(rng, port) << 8, rng.getrandbits(512), ALL_STROBES, 0
            if 6 <= client < 9:
                return block_on_port(rng, other) << 8, rng.getrandbits(512), ALL_STROBES, 0
            return None

        dram = bench.drams[port]
        dram.aw_rate = dram.w_rate = 0.0
        bench.write_source = write

        # fill the buffers while the DRAM refuses AW and W
        accepts = bench.totals[port].write_accepts
        still = 0
        for _ in range(400):
            await bench.step()
            still = still + 1 if bench.totals[port].write_accepts == accepts else 0
            accepts = bench.totals[port].write_accepts
            if still >= 24:
                break
        assert still >= 24, f"port {port} kept accepting writes with wready and awready low"
        start = bench.cycle
        await bench.step(40)
        stalls = trace(bench, "stat_write_stall", port, start + 1, bench.cycle)
        assert sum(stalls) == len(stalls), f"port {port}: write stall in {sum(stalls)} of " \
            f"{len(stalls)} cycles with its buffers full"
        stalls = trace(bench, "stat_write_stall", other, start + 1, bench.cycle)
        assert not any(stalls), f"port {other}: write stall in {sum(stalls)} cycles while " \
            f"only port {port} was full"

        # no write for the port is offered, and the DRAM still refuses
        mode["blocked"] = False
        bench.withdraw = lambda op, port=port: port_of(op.addr) == port
        start = bench.cycle
        await bench.step(60)
        stalls = trace(bench, "stat_write_stall", port, start + 2, bench.cycle)
        assert not any(stalls), f"port {port}: write stall in {sum(stalls)} of " \
            f"{len(stalls)} cycles with no write offered"
        bench.withdraw = None

        # offer again, then let the DRAM take everything
        mode["blocked"] = True
        await bench.step(20)
        dram.aw_rate = dram.w_rate = 1.0
        await bench.step(100)
        bench.write_source = None
        await bench.step(200)

    await bench.drain(limit=600, quiet=20)
    dut._log.info(f"write stall: {bench.summary()}")
    bench.compare_memory()
    bench.check()


@cocotb.test()
async def read_stall_and_reads_in_flight(dut):
    bench = StatusBench(dut, "status_read_stall", latency=40, jitter=0, axi_ready=1.0,
                        b_latency=(8, 20))
    await bench.start()
    rng = bench.rng
    mode = {"phase": "hold"}

    def read(client, cycle):
        if mode["phase"] == "hold":
            return block_on_port(rng, 0 if client < 10 else 1) << 8, 1
        if mode["phase"] == "fill":
            return rng.getrandbits(32) << 8, 1
        return None

    # port 0 reads wait behind arready
    bench.drams[0].ar_rate = 0.0
    bench.read_source = read
    start = bench.cycle
    await bench.step(80)
    stalls = trace(bench, "stat_read_stall", 0, start + 30, bench.cycle)
    assert sum(stalls) == len(stalls), \
        f"read stall in {sum(stalls)} of {len(stalls)} cycles with arready low"
    assert not any(trace(bench, "stat_read_issued", 0, start + 2, bench.cycle))

    # all 128 read IDs in use on both ports
    bench.drams[0].ar_rate = 1.0
    for dram in bench.drams:
        dram.latency = 320
    mode["phase"] = "fill"
    await bench.step(600)
    mode["phase"] = "off"
    await bench.drain(limit=1200, quiet=10)
    assert bench.peak["reads_in_flight"] == [READ_IDS, READ_IDS], \
        f"reads_in_flight peaked at {bench.peak['reads_in_flight']}"

    # a read waits for the B response of a write to its block
    for dram in bench.drams:
        dram.latency = 40
        dram.b_latency = (150, 150)
    block = block_on_port(rng, 1)
    pending = {"write": (block << 8, rng.getrandbits(512), ALL_STROBES, 0)}
    bench.write_source = lambda client, cycle: pending.pop("write", None) if client == 6 else None
    bench.log_accepts = True
    bench.drams[1].log_ar = True
    await bench.step(4)
    pending["read"] = (block << 8, 1)
    bench.read_source = lambda client, cycle: pending.pop("read", None) if client == 3 else None
    await bench.step(4)
    await bench.drain(limit=600, quiet=10)

    accepted = [cycle for cycle, client, addr in bench.read_accepts if addr == block << 8]
    issued = [cycle for cycle, _, addr, _ in bench.drams[1].ar_log if addr == block << 8]
    assert accepted and issued, "the read behind the write was never issued"
    assert issued[0] - accepted[0] > 100, \
        f"read issued {issued[0] - accepted[0]} cycles after acceptance, before the B response"
    stalls = trace(bench, "stat_read_stall", 1, accepted[0] + 3, issued[0] - 3)
    dut._log.info(f"read stall: {bench.summary()}, hazard wait {issued[0] - accepted[0]} "
                  f"cycles with the stall high in {sum(stalls)} of them")
    assert sum(stalls) == len(stalls), \
        f"read stall in {sum(stalls)} of {len(stalls)} cycles while the read waited for a write"
    bench.compare_memory()
    bench.check()
