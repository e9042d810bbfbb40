import hashlib
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

LINE_BYTES = 64
BLOCK_BYTES = 256
RESP_OKAY = 0
READ_IDS = 128

_BYTE_MASK = [sum(0xFF << (8 * bit) for bit in range(8) if value >> bit & 1) for value in range(256)]


def initial_line(line):
    # deterministic contents so that reads of never-written lines are checked too
    digest = hashlib.blake2b(line.to_bytes(8, "little"), digest_size=LINE_BYTES).digest()
    return int.from_bytes(digest, "little")


def strobe_mask(strb):
    mask = 0
    shift = 0
    while strb:
        mask |= _BYTE_MASK[strb & 0xFF] << shift
        strb >>= 8
        shift += 64
    return mask


def port_of(addr):
    return bin((addr >> 8) & 0xFFFFFFFF).count("1") & 1


class Memory:
    def __init__(self, fill=initial_line):
        self.lines = {}
        self.fill = fill

    def line(self, addr):
        key = addr >> 6
        value = self.lines.get(key)
        return self.fill(key) if value is None else value

    def write(self, addr, data, strb):
        mask = strobe_mask(strb)
        self.lines[addr >> 6] = (self.line(addr) & ~mask) | (data & mask)

    def read_bytes(self, addr, length):
        out = bytearray()
        while length:
            offset = addr & (LINE_BYTES - 1)
            take = min(length, LINE_BYTES - offset)
            line = self.line(addr).to_bytes(LINE_BYTES, "little")
            out += line[offset:offset + take]
            addr += take
            length -= take
        return bytes(out)

    def write_bytes(self, addr, data):
        position = 0
        while position < len(data):
            offset = addr & (LINE_BYTES - 1)
            take = min(len(data) - position, LINE_BYTES - offset)
            strb = ((1 << take) - 1) << offset
            value = int.from_bytes(bytes(offset) + data[position:position + take], "little")
            self.write(addr & ~(LINE_BYTES - 1), value, strb)
            addr += take
            position += take


class _ReadBurst:
    __slots__ = ("ident", "addr", "data", "due", "sent")

    def __init__(self, ident, addr, data, due):
        self.ident = ident
        self.addr = addr
        self.data = data
        self.due = due
        self.sent = 0


class _WriteBurst:
    __slots__ = ("ident", "addr", "beats", "due")

    def __init__(self, ident, addr, beats, due):
        self.ident = ident
        self.addr = addr
        self.beats = beats
        self.due = due


class AxiDram:

    def __init__(self, dut, prefix, memory, seed, port=None, latency=120, jitter=0,
                 ar_rate=1.0, aw_rate=1.0, w_rate=1.0, r_rate=1.0, b_rate=1.0,
                 b_latency=(8, 60), ready_always=False):
        self.memory = memory
        self.ready_always = ready_always
        self.rng = random.Random(seed)
        self.port = port
        self.latency = latency
        self.jitter = jitter
        self.ar_rate = ar_rate
        self.aw_rate = aw_rate
        self.w_rate = w_rate
        self.r_rate = r_rate
        self.b_rate = b_rate
        self.b_latency = b_latency
        self.errors = []
        self.name = prefix.rstrip("_")

        def signal(name):
            return getattr(dut, prefix + name)

        names = ("awid awaddr awlen awsize awburst awvalid awready wdata wstrb wlast wvalid "
                 "wready bid bresp bvalid bready arid araddr arlen arsize arburst arvalid "
                 "arready rid rdata rresp rlast rvalid rready").split()
        self.sig = {name: signal(name) for name in names}

        self.observers = []
        self.max_reads_in_flight = 0
        self.r_beats = 0
        self.r_stalls = 0
        self.ar_count = 0
        self.ar_log = []
        self.log_ar = False
        self.reset_state()
        self._drive_idle()

    def reset_state(self):
        self.reads = []
        self.read_ids = set()
        self.id_due = {}
        self.active = None
        self.aw_queue = deque()
        self.aw_count = 0
        self.w_started = 0
        self.w_bursts = deque()
        self.w_current = []
        self.writes = []
        self.b_pending = {}
        self.b_active = None
        self.arready = 0
        self.awready = 0
        self.wready = 0
        self.rvalid = 0
        self.bvalid = 0
        self.sampled = None

    def _drive_idle(self):
        for name in ("arready", "awready", "wready", "rvalid", "bvalid", "rlast"):
            self.sig[name].value = 0
        self.sig["rresp"].value = RESP_OKAY
        self.sig["bresp"].value = RESP_OKAY

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"{self.name}: {text}")

    @property
    def reads_in_flight(self):
        return len(self.read_ids)

    # handshakes seen at the last ReadOnly, applied at this edge
    def edge(self, cycle, in_reset):
        seen = self.sampled
        self.sampled = None
        if in_reset:
            self.reset_state()
            self._drive_idle()
            return
        if seen is not None:
            self._apply(cycle, seen)
        self._drive(cycle)

    def _apply(self, cycle, seen):
        if seen.get("ar"):
            self._accept_read(cycle, *seen["ar"])
        if seen.get("r"):
            burst = self.active
            burst.sent += 1
            self.r_beats += 1
            if burst.sent == len(burst.data):
                self.reads.remove(burst)
                self.read_ids.discard(burst.ident)
                self.active = None
        if seen.get("aw"):
            self.aw_queue.append(seen["aw"])
            self.aw_count += 1
        if seen.get("w"):
            data, strb, last = seen["w"]
            self.w_current.append((data, strb, last))
            if last:
                self.w_bursts.append(self.w_current)
                self.w_current = []
        if seen.get("b"):
            burst = self.b_active
            self.b_active = None
            self.writes.remove(burst)
            address = burst.addr
            for data, strb, _ in burst.beats:
                self.memory.write(address, data, strb)
                address += LINE_BYTES
        while self.aw_queue and self.w_bursts:
            ident, addr, length = self.aw_queue.popleft()
            beats = self.w_bursts.popleft()
            if len(beats) != length + 1:
                self.error(f"write id {ident:#x} addr {addr:#x}: {len(beats)} W beats for "
                           f"awlen {length}")
            due = cycle + self.rng.randint(*self.b_latency)
            due = max(due, self.id_due.get(("w", ident), 0) + 1)
            self.id_due[("w", ident)] = due
            self.writes.append(_WriteBurst(ident, addr, beats, due))
            for observer in self.observers:
                observer.write(cycle, addr, beats)

    def _accept_read(self, cycle, ident, addr, length):
        self.ar_count += 1
        for observer in self.observers:
            observer.read(cycle, addr, length)
        if self.log_ar:
            self.ar_log.append((cycle, ident, addr, length))
        if ident in self.read_ids:
            self.error(f"read id {ident} reused while in flight")
        self.read_ids.add(ident)
        self.max_reads_in_flight = max(self.max_reads_in_flight, len(self.read_ids))
        if len(self.read_ids) > READ_IDS:
            self.error(f"{len(self.read_ids)} reads in flight")
        # data is taken at the AR handshake, the earliest point AXI allows
        data = [self.memory.line(addr + LINE_BYTES * beat) for beat in range(length + 1)]
        due = cycle + self.latency + (self.rng.randint(0, self.jitter) if self.jitter else 0)
        due = max(due, self.id_due.get(("r", ident), 0) + 1)
        self.id_due[("r", ident)] = due
        self.reads.append(_ReadBurst(ident, addr, data, due))

    def _check_burst(self, kind, ident, addr, length, size, burst):
        if size != 6 or burst != 1 or length > 3:
            self.error(f"{kind} {addr:#x}: size {size} burst {burst} len {length}")
        if addr % LINE_BYTES or (addr % BLOCK_BYTES) + LINE_BYTES * (length + 1) > BLOCK_BYTES:
            self.error(f"{kind} {addr:#x} len {length} leaves its block or is unaligned")
        if self.port is not None and port_of(addr) != self.port:
            self.error(f"{kind} {addr:#x} on port {self.port}, its block maps to the other port")
        if kind == "ar" and ident >= READ_IDS:
            self.error(f"read id {ident:#x} outside 0..127")
        if kind == "aw":
            from .mem_model import write_id
            if ident != write_id(addr):
                self.error(f"write {addr:#x} with id {ident:#x}, expected {write_id(addr):#x}")

    def _heads(self, items, cycle):
        first = {}
        for item in items:
            if item.ident not in first or item.due < first[item.ident].due:
                first[item.ident] = item
        return [item for item in first.values() if item.due <= cycle]

    def _drive(self, cycle):
        sig = self.sig
        rng = self.rng
        self.arready = int(rng.random() < self.ar_rate)
        self.awready = int(rng.random() < self.aw_rate)
        self.wready = int(rng.random() < self.w_rate)
        sig["arready"].value = self.arready
        sig["awready"].value = self.awready
        sig["wready"].value = self.wready

        # one read burst at a time, never interleaved
        if not self.rvalid:
            if self.active is None:
                ready = self._heads(self.reads, cycle)
                if ready:
                    self.active = ready[rng.randrange(len(ready))] if len(ready) > 1 else ready[0]
            if self.active is not None and (self.r_rate >= 1.0 or rng.random() < self.r_rate):
                burst = self.active
                sig["rid"].value = burst.ident
                sig["rdata"].value = burst.data[burst.sent]
                sig["rlast"].value = int(burst.sent == len(burst.data) - 1)
                self.rvalid = 1
            sig["rvalid"].value = self.rvalid

        if not self.bvalid:
            if self.b_active is None:
                ready = self._heads(self.writes, cycle)
                if ready and (self.b_rate >= 1.0 or rng.random() < self.b_rate):
                    self.b_active = ready[rng.randrange(len(ready))]
            if self.b_active is not None:
                sig["bid"].value = self.b_active.ident
                self.bvalid = 1
            sig["bvalid"].value = self.bvalid

    def sample(self):
        sig = self.sig
        seen = {}
        if self.arready and int(sig["arvalid"].value):
            ident = int(sig["arid"].value)
            addr = int(sig["araddr"].value)
            length = int(sig["arlen"].value)
            self._check_burst("ar", ident, addr, length, int(sig["arsize"].value),
                              int(sig["arburst"].value))
            seen["ar"] = (ident, addr, length)
        if self.awready and int(sig["awvalid"].value):
            ident = int(sig["awid"].value)
            addr = int(sig["awaddr"].value)
            length = int(sig["awlen"].value)
            self._check_burst("aw", ident, addr, length, int(sig["awsize"].value),
                              int(sig["awburst"].value))
            seen["aw"] = (ident, addr, length)
        if self.wready and int(sig["wvalid"].value):
            if not self.w_current and self.w_started >= self.aw_count + ("aw" in seen):
                self.error("W beat before its AW")
            if not self.w_current:
                self.w_started += 1
            seen["w"] = (int(sig["wdata"].value), int(sig["wstrb"].value),
                         int(sig["wlast"].value))
        if self.rvalid:
            if int(sig["rready"].value):
                seen["r"] = True
                self.rvalid = 0
            else:
                self.r_stalls += 1
                if self.ready_always:
                    self.error("rready low outside reset")
        if self.bvalid:
            if int(sig["bready"].value):
                seen["b"] = True
                self.bvalid = 0
            elif self.ready_always:
                self.error("bready low outside reset")
        self.sampled = seen

    def idle(self):
        return not (self.reads or self.writes or self.aw_queue or self.w_bursts or self.w_current)

    def start(self, clk, rst_n):
        return cocotb.start_soon(self._run(clk, rst_n))

    async def _run(self, clk, rst_n):
        cycle = 0
        while True:
            await RisingEdge(clk)
            cycle += 1
            self.edge(cycle, not int(rst_n.value))
            await ReadOnly()
            if int(rst_n.value):
                self.sample()


class ClientDram:

    def __init__(self, dut, prefix, memory, seed, latency=120, jitter=0, rd_rate=1.0,
                 wr_rate=1.0, ack_latency=(20, 60)):
        self.memory = memory
        self.rng = random.Random(seed)
        self.latency = latency
        self.jitter = jitter
        self.rd_rate = rd_rate
        self.wr_rate = wr_rate
        self.ack_latency = ack_latency
        self.errors = []
        names = ("rd_req_valid rd_req_ready rd_req_addr rd_req_beats rd_req_tag rd_rsp_valid "
                 "rd_rsp_data rd_rsp_tag rd_rsp_last wr_req_valid wr_req_ready wr_req_addr "
                 "wr_req_data wr_req_strb wr_req_ack wr_req_tag wr_rsp_valid wr_rsp_tag").split()
        self.sig = {name: getattr(dut, prefix + name) for name in names}
        self.read_log = []
        self.write_log = []
        self.reads_issued = 0
        self.max_reads_in_flight = 0
        self.reset_state()
        self._drive_idle()

    def reset_state(self):
        self.reads = []
        self.active = None
        self.acks = []
        self.rd_ready = 0
        self.wr_ready = 0
        self.rsp_valid = 0
        self.ack_valid = 0
        self.sampled = None

    def _drive_idle(self):
        for name in ("rd_req_ready", "rd_rsp_valid", "rd_rsp_last", "wr_req_ready",
                     "wr_rsp_valid"):
            self.sig[name].value = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"client dram: {text}")

    def edge(self, cycle, in_reset):
        seen = self.sampled
        self.sampled = None
        if in_reset:
            self.reset_state()
            self._drive_idle()
            return
        if seen:
            # a write and a read in one cycle: the read sees the write
            if "wr" in seen:
                addr, data, strb, ack, tag = seen["wr"]
                self.memory.write(addr, data, strb)
                self.write_log.append((cycle, addr, data, strb))
                if ack:
                    self.acks.append((cycle + self.rng.randint(*self.ack_latency), tag))
            if "rd" in seen:
                addr, beats, tag = seen["rd"]
                if addr % LINE_BYTES or (addr % BLOCK_BYTES) + LINE_BYTES * (beats + 1) > BLOCK_BYTES:
                    self.error(f"read {addr:#x} beats {beats + 1} leaves its block")
                data = [self.memory.line(addr + LINE_BYTES * beat) for beat in range(beats + 1)]
                due = cycle + self.latency + (self.rng.randint(0, self.jitter) if self.jitter else 0)
                self.reads.append([due, tag, data, 0])
                self.read_log.append((cycle, addr, beats, tag))
                self.reads_issued += 1
                self.max_reads_in_flight = max(self.max_reads_in_flight, len(self.reads))
        self._drive(cycle)

    def _drive(self, cycle):
        sig = self.sig
        rng = self.rng
        self.rd_ready = int(rng.random() < self.rd_rate)
        self.wr_ready = int(rng.random() < self.wr_rate)
        sig["rd_req_ready"].value = self.rd_ready
        sig["wr_req_ready"].value = self.wr_ready

        if self.active is None:
            ready = [read for read in self.reads if read[0] <= cycle]
            if ready:
                self.active = ready[rng.randrange(len(ready))]
        if self.active is not None:
            _, tag, data, sent = self.active
            sig["rd_rsp_valid"].value = 1
            sig["rd_rsp_tag"].value = tag
            sig["rd_rsp_data"].value = data[sent]
            sig["rd_rsp_last"].value = int(sent == len(data) - 1)
            self.active[3] += 1
            if self.active[3] == len(data):
                self.reads.remove(self.active)
                self.active = None
        else:
            sig["rd_rsp_valid"].value = 0
            sig["rd_rsp_last"].value = 0

        due = [entry for entry in self.acks if entry[0] <= cycle]
        if due:
            entry = due[0]
            self.acks.remove(entry)
            sig["wr_rsp_valid"].value = 1
            sig["wr_rsp_tag"].value = entry[1]
        else:
            sig["wr_rsp_valid"].value = 0

    def sample(self):
        sig = self.sig
        seen = {}
        if self.rd_ready and int(sig["rd_req_valid"].value):
            seen["rd"] = (int(sig["rd_req_addr"].value), int(sig["rd_req_beats"].value),
                          int(sig["rd_req_tag"].value))
        if self.wr_ready and int(sig["wr_req_valid"].value):
            seen["wr"] = (int(sig["wr_req_addr"].value), int(sig["wr_req_data"].value),
                          int(sig["wr_req_strb"].value), int(sig["wr_req_ack"].value),
                          int(sig["wr_req_tag"].value))
        self.sampled = seen

    def idle(self):
        return not self.reads and not self.acks and self.active is None
