from collections import deque

CLIENTS = 3
LINE_BYTES = 64


class ClientsDram:
    """The three cro_mem clients of the harness on one plain memory, with random ready,
    latency and write acknowledgements."""

    def __init__(self, bench, memory, rate=0.7, latency=(6, 40), ack=(4, 30)):
        self.bench = bench
        self.dut = bench.dut
        self.memory = memory
        self.rng = bench.rng
        self.rate = rate
        self.latency = latency
        self.ack = ack
        self.errors = []
        self.reset()

    def reset(self):
        self.reads = [deque() for _ in range(CLIENTS)]
        self.beats = [deque() for _ in range(CLIENTS)]
        self.acks = [deque() for _ in range(CLIENTS)]
        self.rd_ready = 0
        self.wr_ready = 0
        self.log = []

    def idle(self):
        return not any(self.reads) and not any(self.beats) and not any(self.acks)

    def drive(self, cycle):
        dut = self.dut
        self.rd_ready = sum(int(self.rng.random() < self.rate) << c for c in range(CLIENTS))
        self.wr_ready = sum(int(self.rng.random() < self.rate) << c for c in range(CLIENTS))
        dut.rd_req_ready.value = self.rd_ready
        dut.wr_req_ready.value = self.wr_ready
        valid = data = tags = last = 0
        for client in range(CLIENTS):
            while self.reads[client] and self.reads[client][0][0] <= cycle:
                _, addr, beats, tag = self.reads[client].popleft()
                for beat in range(beats + 1):
                    self.beats[client].append((addr + LINE_BYTES * beat, tag, beat == beats))
            if self.beats[client]:
                addr, tag, final = self.beats[client].popleft()
                valid |= 1 << client
                data |= self.memory.line(addr) << (512 * client)
                tags |= tag << (8 * client)
                last |= int(final) << client
        dut.rd_rsp_valid.value = valid
        dut.rd_rsp_data.value = data
        dut.rd_rsp_tag.value = tags
        dut.rd_rsp_last.value = last
        valid = tags = 0
        for client in range(CLIENTS):
            if self.acks[client] and self.acks[client][0][0] <= cycle:
                _, tag = self.acks[client].popleft()
                valid |= 1 << client
                tags |= tag << (8 * client)
        dut.wr_rsp_valid.value = valid
        dut.wr_rsp_tag.value = tags

    def sample(self):
        dut = self.dut
        seen = []
        reads = int(dut.rd_req_valid.value) & self.rd_ready
        writes = int(dut.wr_req_valid.value) & self.wr_ready
        if reads:
            addr = int(dut.rd_req_addr.value)
            beats = int(dut.rd_req_beats.value)
            tag = int(dut.rd_req_tag.value)
            for client in range(CLIENTS):
                if reads >> client & 1:
                    seen.append(("rd", client, (addr >> (40 * client)) & ((1 << 40) - 1),
                                 (beats >> (2 * client)) & 3, (tag >> (8 * client)) & 0xFF))
        if writes:
            addr = int(dut.wr_req_addr.value)
            data = int(dut.wr_req_data.value)
            strb = int(dut.wr_req_strb.value)
            ack = int(dut.wr_req_ack.value)
            tag = int(dut.wr_req_tag.value)
            for client in range(CLIENTS):
                if writes >> client & 1:
                    seen.append(("wr", client, (addr >> (40 * client)) & ((1 << 40) - 1),
                                 (data >> (512 * client)) & ((1 << 512) - 1),
                                 (strb >> (64 * client)) & ((1 << 64) - 1),
                                 ack >> client & 1, (tag >> (8 * client)) & 0xFF))
        return seen

    def apply(self, cycle, seen):
        """Writes land before reads of the same cycle."""
        written = []
        for item in seen:
            if item[0] == "wr":
                _, client, addr, data, strb, ack, tag = item
                if addr % LINE_BYTES:
                    self.errors.append(f"cycle {cycle}: client {client} write at {addr:#x}")
                self.memory.write(addr & ~(LINE_BYTES - 1), data, strb)
                written.append((client, addr))
                if ack:
                    self.acks[client].append((cycle + self.rng.randint(*self.ack), tag))
        for item in seen:
            if item[0] == "rd":
                _, client, addr, beats, tag = item
                if addr % LINE_BYTES or (addr % 256) + LINE_BYTES * (beats + 1) > 256:
                    self.errors.append(f"cycle {cycle}: client {client} read {addr:#x} "
                                       f"beats {beats + 1} leaves its 256-byte unit")
                due = cycle + self.rng.randint(*self.latency)
                if self.reads[client] and self.reads[client][-1][0] > due:
                    due = self.reads[client][-1][0]
                self.reads[client].append((due, addr, beats, tag))
        return written
