import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from cro_model.dram import LINE_BYTES, AxiDram, Memory
from cro_model.mem_model import AGE_LIMIT, CLIENTS, MemModel, write_id
from order_check import ORDER_FAILURE, ReadAfterWriteCheck

CLOCK_PS = 2604
ADDR_MASK = (1 << 40) - 1
DATA_MASK = (1 << 512) - 1
ALL_STROBES = (1 << 64) - 1
REPORT_LIMIT = 12


class ReadOp:
    __slots__ = ("client", "tag", "addr", "beats", "accepted", "expected", "received")

    def __init__(self, client, tag, addr, beats):
        self.client = client
        self.tag = tag
        self.addr = addr
        self.beats = beats
        self.accepted = None
        self.expected = None
        self.received = 0


class WriteOp:
    __slots__ = ("client", "tag", "addr", "data", "strb", "ack", "accepted")

    def __init__(self, client, tag, addr, data, strb, ack):
        self.client = client
        self.tag = tag
        self.addr = addr
        self.data = data
        self.strb = strb
        self.ack = ack
        self.accepted = None


def block_on_port(rng, port, avoid=()):
    while True:
        block = rng.getrandbits(32)
        if (bin(block).count("1") & 1) == port and block not in avoid:
            return block


class MemBench:
    def __init__(self, dut, name, latency=120, jitter=40, axi_ready=0.8, b_latency=(8, 60),
                 r_rate=1.0):
        self.dut = dut
        self.name = name
        self.rng = random.Random(name)
        self.memory = Memory()
        self.model = MemModel()
        self.drams = [
            AxiDram(dut, f"m{port}_axi_", self.memory, f"{name}:dram{port}", port=port,
                    latency=latency, jitter=jitter, ar_rate=axi_ready, aw_rate=axi_ready,
                    w_rate=axi_ready, r_rate=r_rate, b_latency=b_latency)
            for port in range(2)
        ]
        self.orders = [ReadAfterWriteCheck(dut, f"m{port}_axi_") for port in range(2)]
        self.cycle = 0
        self.errors = []
        self.rst_n = 0
        self.reset_cycles = 0
        self.reset_edges = 0

        self.read_source = None
        self.write_source = None
        self.rd_cur = [None] * CLIENTS
        self.wr_cur = [None] * CLIENTS
        self.reads = [dict() for _ in range(CLIENTS)]
        self.acks = [dict() for _ in range(CLIENTS)]
        self.active_tag = [None] * CLIENTS
        self.next_rd_tag = [0] * CLIENTS
        self.next_wr_tag = [0] * CLIENTS
        self.seen = None
        self.driven = {}

        self.read_accepts = []
        self.write_accepts = []
        self.read_done = []
        self.completions = 0
        self.reads_done = 0
        self.log_accepts = False
        self.first_cycle_accepts = []

        dut.rst_n.value = 0
        self._drive_requests()

    def error(self, text):
        if len(self.errors) < 50:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def check(self):
        problems = list(self.errors)
        for dram in self.drams:
            problems += dram.errors
        assert not problems, "\n".join(problems[:REPORT_LIMIT])

        # the order check fails last and on its own, so its failures can be told from others
        order = [text for check in self.orders for text in check.errors]
        assert not order, "\n".join([ORDER_FAILURE] + order[:REPORT_LIMIT])

    # requests

    def _new_read(self, client):
        request = self.read_source(client, self.cycle) if self.read_source else None
        if request is None:
            return None
        addr, beats = request
        tag = self.next_rd_tag[client]
        while tag in self.reads[client]:
            tag = (tag + 1) & 0xFF
        self.next_rd_tag[client] = (tag + 1) & 0xFF
        return ReadOp(client, tag, addr & ADDR_MASK, beats)

    def _new_write(self, client):
        request = self.write_source(client, self.cycle) if self.write_source else None
        if request is None:
            return None
        addr, data, strb, ack = request
        tag = self.next_wr_tag[client]
        while tag in self.acks[client]:
            tag = (tag + 1) & 0xFF
        self.next_wr_tag[client] = (tag + 1) & 0xFF
        return WriteOp(client, tag, addr & ADDR_MASK, data, strb, ack)

    def _set(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def _drive_requests(self):
        valid = addr = beats = tag = 0
        for client in reversed(range(CLIENTS)):
            op = self.rd_cur[client]
            valid <<= 1
            addr <<= 40
            beats <<= 2
            tag <<= 8
            if op is not None:
                valid |= 1
                addr |= op.addr
                beats |= op.beats - 1
                tag |= op.tag
        self._set("rd_req_valid", valid)
        if valid:
            self._set("rd_req_addr", addr)
            self._set("rd_req_beats", beats)
            self._set("rd_req_tag", tag)

        valid = addr = data = strb = ack = tag = 0
        for client in reversed(range(CLIENTS)):
            op = self.wr_cur[client]
            valid <<= 1
            addr <<= 40
            data <<= 512
            strb <<= 64
            ack <<= 1
            tag <<= 8
            if op is not None:
                valid |= 1
                addr |= op.addr
                data |= op.data
                strb |= op.strb
                ack |= op.ack
                tag |= op.tag
        self._set("wr_req_valid", valid)
        if valid:
            self._set("wr_req_addr", addr)
            self._set("wr_req_data", data)
            self._set("wr_req_strb", strb)
            self._set("wr_req_ack", ack)
            self._set("wr_req_tag", tag)

    # per-cycle step

    def _edge(self):
        self.cycle += 1
        in_reset = not self.rst_n
        for dram in self.drams:
            dram.edge(self.cycle, in_reset)
        seen = self.seen
        self.seen = None

        if in_reset:
            self.reset_edges += 1
            self._forget_in_flight()
        elif seen is not None:
            self._apply(seen)

        if self.reset_cycles:
            self.reset_cycles -= 1
            self.rst_n = 0
        elif not self.rst_n:
            self.rst_n = 1
            self.first_cycle = self.cycle
        self.dut.rst_n.value = self.rst_n

        for client in range(CLIENTS):
            if self.rd_cur[client] is None:
                self.rd_cur[client] = self._new_read(client)
            if self.wr_cur[client] is None:
                self.wr_cur[client] = self._new_write(client)
        self._drive_requests()

    def _forget_in_flight(self):
        if self.reset_edges == 1:
            wrong = self.model.adopt_after_reset(self.memory)
            for addr in wrong[:4]:
                self.error(f"after reset line {addr:#x} holds bytes no write gave it")
        self.reads = [dict() for _ in range(CLIENTS)]
        self.acks = [dict() for _ in range(CLIENTS)]
        self.active_tag = [None] * CLIENTS

    def _apply(self, seen):
        rd_ready, wr_ready, rsp_valid, rsp_data, rsp_tag, rsp_last, ack_valid, ack_tag = seen
        cycle = self.cycle - 1

        # writes of a cycle come before its reads
        for client in range(CLIENTS):
            op = self.wr_cur[client]
            if op is None or not wr_ready >> client & 1:
                continue
            op.accepted = cycle
            self.model.write(cycle, op.addr, op.data, op.strb)
            if op.ack:
                self.acks[client][op.tag] = op
            if self.log_accepts:
                self.write_accepts.append((cycle, client, op.addr))
            self.wr_cur[client] = None
        for client in range(CLIENTS):
            op = self.rd_cur[client]
            if op is None or not rd_ready >> client & 1:
                continue
            op.accepted = cycle
            op.expected = self.model.read(op.addr, op.beats)
            self.reads[client][op.tag] = op
            if self.log_accepts:
                self.read_accepts.append((cycle, client, op.addr))
            self.rd_cur[client] = None

        if rsp_valid:
            for client in range(CLIENTS):
                if rsp_valid >> client & 1:
                    self._response(client, (rsp_tag >> (8 * client)) & 0xFF,
                                   (rsp_data >> (512 * client)) & DATA_MASK,
                                   rsp_last >> client & 1, cycle)
        if ack_valid:
            for client in range(CLIENTS):
                if ack_valid >> client & 1:
                    self._completion(client, (ack_tag >> (8 * client)) & 0xFF)

    def _response(self, client, tag, data, last, cycle):
        op = self.reads[client].get(tag)
        if op is None:
            self.error(f"client {client}: read response with tag {tag} and no read in flight")
            return
        if self.active_tag[client] not in (None, tag):
            self.error(f"client {client}: beat of tag {tag} inside the burst of tag "
                       f"{self.active_tag[client]}")
        beat = op.received
        addr = op.addr + LINE_BYTES * beat
        if beat >= op.beats:
            self.error(f"client {client} tag {tag}: more than {op.beats} beats")
            return
        if not self.model.read_allowed(addr, op.accepted, op.expected[beat], data):
            self.error(f"client {client} tag {tag}: read {addr:#x} accepted in cycle "
                       f"{op.accepted} beat {beat}: data differs from the latest write in "
                       f"bits {op.expected[beat] ^ data:#x}")
        op.received += 1
        if bool(last) != (op.received == op.beats):
            self.error(f"client {client} tag {tag}: rsp_last {last} on beat {beat} of "
                       f"{op.beats}")
        if op.received == op.beats:
            del self.reads[client][tag]
            self.active_tag[client] = None
            self.reads_done += 1
            self.read_done.append((cycle, client, op.addr, op.accepted))
        else:
            self.active_tag[client] = tag

    def _completion(self, client, tag):
        op = self.acks[client].pop(tag, None)
        if op is None:
            self.error(f"client {client}: completion with tag {tag} for no write")
            return
        held = self.memory.line(op.addr)
        if not self.model.completion_allowed(op.accepted, op.addr, op.data, op.strb, held):
            self.error(f"client {client} tag {tag}: completion of write {op.addr:#x} "
                       f"(cycle {op.accepted}) before its bytes reached DRAM")
        self.completions += 1

    def _sample(self):
        dut = self.dut
        rd_ready = int(dut.rd_req_ready.value)
        wr_ready = int(dut.wr_req_ready.value)
        rsp_valid = int(dut.rd_rsp_valid.value)
        ack_valid = int(dut.wr_rsp_valid.value)
        if not self.rst_n:
            for order in self.orders:
                order.reset()
            if rd_ready or wr_ready:
                self.error(f"req_ready in reset (read {rd_ready:#x}, write {wr_ready:#x})")
            if (rsp_valid or ack_valid) and self.reset_edges:
                self.error("response in reset")
            if self.reset_edges:
                for port in range(2):
                    for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
                        if int(getattr(dut, f"m{port}_axi_{name}").value):
                            self.error(f"m{port}_axi_{name} high in reset")
            return
        rsp_data = rsp_tag = rsp_last = ack_tag = 0
        if rsp_valid:
            rsp_data = int(dut.rd_rsp_data.value)
            rsp_tag = int(dut.rd_rsp_tag.value)
            rsp_last = int(dut.rd_rsp_last.value)
        if ack_valid:
            ack_tag = int(dut.wr_rsp_tag.value)
        if self.cycle == getattr(self, "first_cycle", None):
            self.first_cycle_accepts.append((rd_ready, wr_ready))
        self.seen = (rd_ready, wr_ready, rsp_valid, rsp_data, rsp_tag, rsp_last, ack_valid,
                     ack_tag)
        for dram in self.drams:
            dram.sample()
        for order in self.orders:
            order.sample(self.cycle)

    async def step(self, count=1):
        clk = self.dut.clk
        for _ in range(count):
            await RisingEdge(clk)
            self._edge()
            await ReadOnly()
            self._sample()

    async def start(self, reset_cycles=4):
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        self.reset(reset_cycles)
        await self.step(reset_cycles + 2)

    def reset(self, cycles):
        self.reset_cycles = cycles
        self.reset_edges = 0

    def busy(self):
        return (any(op is not None for op in self.rd_cur) or
                any(op is not None for op in self.wr_cur) or any(self.reads) or any(self.acks))

    async def drain(self, limit=4000, quiet=200):
        self.read_source = None
        self.write_source = None
        waited = 0
        while self.busy() or not all(dram.idle() for dram in self.drams):
            await self.step()
            waited += 1
            if waited > limit:
                pending = sum(len(reads) for reads in self.reads)
                acks = sum(len(acks) for acks in self.acks)
                self.error(f"not drained after {limit} cycles: {pending} reads, {acks} "
                           f"completions outstanding")
                return
        await self.step(quiet)
        if any(not dram.idle() for dram in self.drams):
            self.error("DRAM traffic after the drain")

    def compare_memory(self):
        wrong = self.model.compare(self.memory)
        for addr in wrong[:4]:
            self.error(f"final contents of line {addr:#x}: expected "
                       f"{self.model.image.line(addr):#x}, DRAM holds {self.memory.line(addr):#x}")
        if wrong:
            self.error(f"{len(wrong)} lines differ at the end")


class RandomTraffic:
    def __init__(self, rng, hot_blocks=24, read_rate=0.3, write_rate=0.3, ack_rate=0.4):
        self.rng = rng
        self.hot = [rng.getrandbits(32) for _ in range(hot_blocks)]
        self.read_rate = read_rate
        self.write_rate = write_rate
        self.ack_rate = ack_rate
        self.last_write = [None] * CLIENTS
        self.clients = set(range(CLIENTS))

    def block(self, hot_share):
        if self.rng.random() < hot_share * len(self.hot) / 24:
            return self.rng.choice(self.hot)
        return self.rng.getrandbits(32)

    def read(self, client, cycle):
        rng = self.rng
        if client not in self.clients or rng.random() >= self.read_rate:
            return None
        first = rng.randrange(4)
        beats = rng.randint(1, 4 - first)
        return (self.block(0.6) << 8) + first * LINE_BYTES, beats

    def write(self, client, cycle):
        rng = self.rng
        if client not in self.clients or rng.random() >= self.write_rate:
            return None
        previous = self.last_write[client]
        pick = rng.random()
        if previous is not None and pick < 0.25:
            addr = previous
        elif previous is not None and pick < 0.6 and previous % 256 != 192:
            addr = previous + LINE_BYTES
        else:
            addr = (self.block(0.7) << 8) + rng.randrange(4) * LINE_BYTES
        self.last_write[client] = addr
        kind = rng.random()
        if kind < 0.6:
            strb = ALL_STROBES
        elif kind < 0.9:
            strb = rng.getrandbits(64)
        else:
            low = rng.randrange(64)
            strb = ((1 << rng.randint(1, 64 - low)) - 1) << low
        return addr, rng.getrandbits(512), strb, int(rng.random() < self.ack_rate)


@cocotb.test()
async def first_cycle_after_reset(dut):
    bench = MemBench(dut, "first_cycle", latency=20, jitter=0, axi_ready=1.0)
    rng = bench.rng
    block = block_on_port(rng, 1)
    addr = block << 8

    # a write and a read of its block wait at the ports through reset
    pending = {"write": (addr, rng.getrandbits(512), ALL_STROBES, 1),
               "read": (addr, 4)}
    bench.write_source = lambda client, cycle: (pending.pop("write", None)
                                                if client == 6 else None)
    bench.read_source = lambda client, cycle: (pending.pop("read", None)
                                               if client == 3 else None)
    await bench.start(reset_cycles=5)
    await bench.drain(limit=600, quiet=20)
    rd_ready, wr_ready = bench.first_cycle_accepts[0] if bench.first_cycle_accepts else (0, 0)
    dut._log.info(f"first cycle after reset: read ready {rd_ready >> 3 & 1}, write ready "
                  f"{wr_ready >> 6 & 1}")
    assert bench.reads_done == 1 and bench.completions == 1, "request after reset not served"
    bench.compare_memory()
    bench.check()


@cocotb.test()
async def priority_order(dut):
    bench = MemBench(dut, "priority", latency=16, jitter=0, axi_ready=1.0)
    await bench.start()
    rng = bench.rng
    blocks = []
    for client in range(CLIENTS):
        blocks.append(block_on_port(rng, 0, blocks))
    owner = {block << 8: client for client, block in enumerate(blocks)}
    pending = {client: ((blocks[client] << 8), 1) for client in range(CLIENTS)}
    bench.drams[0].log_ar = True
    bench.log_accepts = True
    bench.read_source = lambda client, cycle: pending.pop(client, None)
    await bench.step(2)
    await bench.drain(limit=400, quiet=10)

    cycles = {cycle for cycle, _, _ in bench.read_accepts}
    order = [owner[addr] for _, _, addr, _ in bench.drams[0].ar_log]
    dut._log.info(f"AR order with all clients waiting: {order}")
    assert len(cycles) == 1, f"reads accepted over cycles {sorted(cycles)}"
    assert order == list(range(CLIENTS)), f"grant order {order}, expected fixed priority"
    bench.check()


@cocotb.test()
async def starvation_guard_writes(dut):
    bench = MemBench(dut, "starve_writes", latency=16, jitter=0, axi_ready=1.0,
                     b_latency=(4, 8))
    await bench.start()
    rng = bench.rng
    bench.log_accepts = True

    def write(client, cycle):
        return (block_on_port(rng, 0) << 8), rng.getrandbits(512), ALL_STROBES, 0

    bench.write_source = write
    await bench.step(600)
    await bench.drain(limit=800, quiet=10)

    grants = [client for _, client, _ in bench.write_accepts]
    leading = next((index for index, client in enumerate(grants) if client != 0), len(grants))
    following = grants[leading:leading + CLIENTS - 1]
    waits = []
    last = {}
    for cycle, client, _ in bench.write_accepts:
        waits.append(cycle - last.get(client, bench.write_accepts[0][0]))
        last[client] = cycle
    longest = max(waits)
    dut._log.info(f"writes: client 0 alone for {leading} grants, then {following}, longest "
                  f"wait {longest} cycles")
    assert AGE_LIMIT - 4 <= leading <= AGE_LIMIT + 4, \
        f"client 0 held the port for {leading} grants, expected about {AGE_LIMIT}"
    assert following == list(range(1, CLIENTS)), f"aged clients granted as {following}"
    assert longest <= AGE_LIMIT + CLIENTS + 4, f"a write waited {longest} cycles"
    cycles = [cycle for cycle, _, _ in bench.write_accepts[:500]]
    assert cycles[-1] - cycles[0] == len(cycles) - 1, "write port idle under full load"
    bench.compare_memory()
    bench.check()


@cocotb.test()
async def starvation_guard_reads(dut):
    bench = MemBench(dut, "starve_reads", latency=10, jitter=0, axi_ready=1.0)
    await bench.start()
    rng = bench.rng
    sweep_block = block_on_port(rng, 0)
    bench.drams[0].log_ar = True
    bench.log_accepts = True
    state = {"sweep": None}

    def read(client, cycle):
        if client < CLIENTS - 1:
            return (block_on_port(rng, 0) << 8), 1
        if cycle == 200 and state["sweep"] is None:
            state["sweep"] = cycle
            return sweep_block << 8, 1
        return None

    bench.read_source = read
    await bench.step(500)
    await bench.drain(limit=800, quiet=10)

    accepted = [cycle for cycle, client, _ in bench.read_accepts if client == CLIENTS - 1]
    issued = [cycle for cycle, _, addr, _ in bench.drams[0].ar_log if addr == sweep_block << 8]
    assert accepted and issued, "the sweep read was never issued"
    busy = sum(1 for cycle, _, _, _ in bench.drams[0].ar_log if accepted[0] < cycle < issued[0])
    wait = issued[0] - accepted[0]
    dut._log.info(f"sweep read waited {wait} cycles behind {busy} reads of higher clients")
    assert busy >= AGE_LIMIT - 8, "higher clients did not keep the port busy"
    assert wait <= AGE_LIMIT + CLIENTS + 8, f"sweep read waited {wait} cycles"
    bench.check()


@cocotb.test()
async def read_after_write(dut):
    bench = MemBench(dut, "raw", latency=120, jitter=30, axi_ready=0.7, b_latency=(40, 120))
    await bench.start()
    rng = bench.rng
    block = block_on_port(rng, 1)
    state = {"pairs": 4, "write": None, "stream": False, "read_at": None}

    # write and read of one block presented in one cycle by other clients
    def read(client, cycle):
        if client == 3 and state["pairs"] and state["write"] is None and \
                bench.wr_cur[6] is None:
            state["pairs"] -= 1
            beat = rng.randrange(4)
            state["write"] = ((block << 8) + beat * LINE_BYTES, rng.getrandbits(512),
                              ALL_STROBES, 1)
            return block << 8, 4
        if client == 4 and state["read_at"] == cycle:
            return block << 8, 4
        return None

    def write(client, cycle):
        if client == 6 and state["write"] is not None:
            request, state["write"] = state["write"], None
            return request
        if client == 7 and state["stream"]:
            return ((block << 8) + rng.randrange(4) * LINE_BYTES, rng.getrandbits(512),
                    rng.getrandbits(64), int(rng.random() < 0.5))
        return None

    bench.write_source = write
    bench.read_source = read
    bench.log_accepts = True
    await bench.step(40)

    # a stream of writes to the block must not starve a read of it
    state["stream"] = True
    state["read_at"] = bench.cycle + 100
    await bench.step(1200)
    state["stream"] = False
    done = [entry for entry in bench.read_done if entry[1] == 4]
    await bench.drain()
    assert done, "a read stayed behind a stream of writes to its block for 1,100 cycles"
    dut._log.info(f"read behind a write stream took {done[0][0] - done[0][3]} cycles")
    same = sum(1 for cycle, client, _ in bench.read_accepts
               if client == 3 and any(w[0] == cycle for w in bench.write_accepts))
    dut._log.info(f"{same} of 4 reads accepted in the cycle of their write")
    bench.compare_memory()
    bench.check()


@cocotb.test()
async def granted_read_behind_stalled_ar(dut):
    bench = MemBench(dut, "stalled_ar", latency=40, jitter=0, axi_ready=1.0, b_latency=(60, 80))
    await bench.start()
    rng = bench.rng
    bench.log_accepts = True
    for dram in bench.drams:
        dram.log_ar = True
    requests = {"read": {}, "write": {}}
    presented = {}

    def read(client, cycle):
        return requests["read"].pop(client, None)

    def write(client, cycle):
        request = requests["write"].pop(client, None)
        if request is not None:
            presented[request[0]] = cycle
        return request

    bench.read_source = read
    bench.write_source = write

    reader, other_writer = 4, 7
    cases = [(port, depth, writer) for port in range(2) for depth in range(3)
             for writer in (other_writer, reader)]
    results = []
    for port, depth, writer in cases:
        dram = bench.drams[port]
        before = bench.orders[port].violations
        target = block_on_port(rng, port)
        fillers = []
        while len(fillers) < depth:
            block = block_on_port(rng, port, [target] + fillers)
            if write_id(block << 8) != write_id(target << 8):
                fillers.append(block)
        addr = target << 8
        line = addr + rng.randrange(4) * LINE_BYTES
        dram.ar_rate = 0.0
        await bench.step(2)

        # reads of other blocks wait in the AR path ahead of the read under test
        for client, block in enumerate(fillers):
            requests["read"][client] = (block << 8, 4)
        await bench.step(depth + 1)
        requests["read"][reader] = (addr, 4)
        await bench.step(4)
        requests["write"][writer] = (line, rng.getrandbits(512), ALL_STROBES, 1)

        # arready rises once the write's AW is out, or after a long stall without it
        held = 0
        while held < 150 and not bench.orders[port].open_writes(write_id(addr)):
            await bench.step()
            held += 1
        await bench.step(2)
        dram.ar_rate = 1.0
        await bench.drain(limit=800, quiet=20)
        bench.read_source = read
        bench.write_source = write

        accepted = [cycle for cycle, client, seen in bench.read_accepts
                    if client == reader and seen == addr]
        written = [cycle for cycle, client, seen in bench.write_accepts if seen == line]
        issued = [cycle for cycle, _, seen, _ in dram.ar_log if seen == addr]
        assert accepted and written and issued, \
            f"port {port} depth {depth}: the read or the write of {addr:#x} was not served"
        assert accepted[0] < presented[line] < issued[0], \
            f"port {port} depth {depth}: read accepted in cycle {accepted[0]}, write presented " \
            f"in {presented[line]}, AR in {issued[0]}, so the write did not follow a waiting read"
        results.append((port, depth, "same" if writer == reader else "other",
                        written[0] - presented[line], issued[0] - presented[line],
                        bench.orders[port].violations - before))

    for port, depth, who, accept_wait, ar_wait, violations in results:
        dut._log.info(f"port {port}, {depth} reads ahead, {who} client writes: write accepted "
                      f"after {accept_wait} cycles, AR after {ar_wait}, {violations} ARs presented "
                      f"against an open write")

    # random traffic on a few blocks with arready low for long stretches
    traffic = RandomTraffic(rng, hot_blocks=4, read_rate=0.2, write_rate=0.2)
    offered = []

    def logged_write(client, cycle):
        request = traffic.write(client, cycle)
        if request is not None:
            offered.append((cycle, request[0] >> 8))
        return request

    bench.read_source = traffic.read
    bench.write_source = logged_write
    start = len(bench.read_accepts)
    marks = [len(dram.ar_log) for dram in bench.drams]
    before = sum(check.violations for check in bench.orders)
    stretch = [0, 0]
    for _ in range(4000):
        for port, dram in enumerate(bench.drams):
            if stretch[port] == 0:
                stalling = dram.ar_rate > 0
                dram.ar_rate = 0.0 if stalling else 1.0
                stretch[port] = rng.randint(40, 200) if stalling else rng.randint(1, 12)
            stretch[port] -= 1
        await bench.step()
    for dram in bench.drams:
        dram.ar_rate = 1.0
    await bench.drain(limit=1500, quiet=20)

    followed = count_writes_behind_reads(bench.read_accepts[start:],
                                         [entry for dram, mark in zip(bench.drams, marks)
                                          for entry in dram.ar_log[mark:]], offered)
    violations = sum(check.violations for check in bench.orders) - before
    dut._log.info(f"long AR stalls: {len(bench.read_accepts) - start} reads, {len(offered)} "
                  f"writes, {followed} writes offered while a read of their block waited for AR, "
                  f"{violations} ARs presented against an open write")
    assert followed >= 20, f"only {followed} writes were offered behind a waiting read"
    bench.compare_memory()
    bench.check()


def count_writes_behind_reads(read_accepts, ar_log, offered):
    # reads of one address are paired with their ARs in order
    issued = {}
    for cycle, _, addr, _ in sorted(ar_log):
        issued.setdefault(addr, []).append(cycle)
    windows = {}
    for cycle, _, addr in read_accepts:
        if issued.get(addr):
            windows.setdefault(addr >> 8, []).append((cycle, issued[addr].pop(0)))
    return sum(1 for cycle, block in offered
               if any(accepted < cycle < ar for accepted, ar in windows.get(block, ())))


@cocotb.test()
async def random_traffic_with_reset(dut):
    bench = MemBench(dut, "random", latency=120, jitter=60, axi_ready=0.75, b_latency=(10, 140),
                     r_rate=0.9)
    await bench.start()
    traffic = RandomTraffic(bench.rng)
    bench.read_source = traffic.read
    bench.write_source = traffic.write
    await bench.step(3000)

    # reset in mid-traffic with requests waiting at the ports
    bench.reset(6)
    await bench.step(8)
    await bench.step(3000)

    # fewer shared blocks, so that reads rarely wait for writes
    traffic.hot = traffic.hot[:6]
    traffic.read_rate = traffic.write_rate = 0.5
    for dram in bench.drams:
        dram.ar_rate = dram.aw_rate = dram.w_rate = 0.95
    await bench.step(2500)
    await bench.drain()
    dut._log.info(f"random: {bench.reads_done} reads, {bench.completions} completions, "
                  f"{bench.drams[0].aw_count + bench.drams[1].aw_count} write bursts, "
                  f"reads in flight up to {bench.drams[0].max_reads_in_flight} and "
                  f"{bench.drams[1].max_reads_in_flight}")
    bench.compare_memory()
    bench.check()


@cocotb.test()
async def throughput(dut):
    bench = MemBench(dut, "throughput", latency=120, jitter=0, axi_ready=1.0)
    await bench.start()
    rng = bench.rng
    bench.read_source = lambda client, cycle: ((rng.getrandbits(32) << 8), 1)
    await bench.step(400)
    start = [dram.r_beats for dram in bench.drams]
    window = 2000
    await bench.step(window)
    rates = [(dram.r_beats - first) / window for dram, first in zip(bench.drams, start)]
    in_flight = [dram.max_reads_in_flight for dram in bench.drams]
    stalls = [dram.r_stalls for dram in bench.drams]
    dut._log.info(f"single-beat reads at 120 cycles: {rates[0]:.3f} and {rates[1]:.3f} beats "
                  f"per cycle, reads in flight up to {in_flight}, rready low {stalls} cycles")

    # past 128 cycles of latency the read ids run out
    for dram in bench.drams:
        dram.latency = 200
    await bench.step(600)
    start = [dram.r_beats for dram in bench.drams]
    await bench.step(window)
    slow = [(dram.r_beats - first) / window for dram, first in zip(bench.drams, start)]
    full = [dram.max_reads_in_flight for dram in bench.drams]
    await bench.drain()
    dut._log.info(f"single-beat reads at 200 cycles: {slow[0]:.3f} and {slow[1]:.3f} beats "
                  f"per cycle, reads in flight up to {full}")
    assert min(rates) >= 0.9, f"read rate {rates} beats per cycle at 120 cycles"
    assert full == [128, 128], f"reads in flight reached {full}"
    assert min(slow) >= 0.9 * 128 / 200, f"read rate {slow} beats per cycle at 200 cycles"
    bench.check()
