import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from cro_model import layout as L
from cro_model.dram import ClientDram, Memory
from cro_model.emit_model import DrainRun, EmitModel, Packet, flow_id_word, slot_address
from cro_model.scanner_model import ScannerLane, keep_bytes
from drain_side import BASE_BLOCK_POOL, BASE_LINK_TABLE, Chain, DrainPort, Pool

CLOCK_PS = 2604
BASE_CONTEXT = 0x40_0000_0000
HEADER_BYTES = 54
WIRE_OVERHEAD = 20
CYCLES_PER_WIRE_BYTE = 8 * 384e6 / 100e9
REPORT_LIMIT = 12
STATS = 10
CACHE_ENTRIES = 256
CLOCK_TASK = None


def frame_gap(frame_bytes):
    return (frame_bytes + WIRE_OVERHEAD) * CYCLES_PER_WIRE_BYTE


class LaneSource:
    def __init__(self, dut, lane):
        self.lane = lane
        self.cut = {name: getattr(dut, f"cut{lane}_{name}")
                    for name in ("valid", "ready", "data", "keep", "last", "meta")}
        self.notice = {name: getattr(dut, f"notice{lane}_{name}")
                       for name in ("valid", "flow_id", "dir", "ctx_valid", "end_of_stream",
                                    "abort")}
        self.stall_cycles = 0
        self.reset_state()

    def reset_state(self):
        self.current = None
        self.beats = None
        self.index = 0
        self.valid = 0
        self.noticed = deque()
        self.unnoticed = deque()
        self.cut["valid"].value = 0
        self.notice["valid"].value = 0

    def add(self, packet):
        self.unnoticed.append(packet)


async def new_bench(dut, name, **options):
    # leave the read-only phase of the previous bench before driving anything
    await Timer(1, unit="ps")
    return EmitBench(dut, name, **options)


class EmitBench:
    def __init__(self, dut, name, replay_mode=0, replay_length=64, quantum=1024, ctx_latency=20,
                 scan_ready=1.0, mem_ready=0.8, dram_latency=120, notice_lead=(0, 6),
                 drain_latency=120, drain_rd_rate=1.0, drain_free_rate=1.0, done_rate=1.0):
        self.dut = dut
        self.name = name
        self.rng = random.Random(name)
        self.cycle = 0
        self.errors = []
        self.rst_n = 0
        self.reset_cycles = 0
        self.reset_edges = 0
        self.first_cycle = None
        self.notice_lead = notice_lead
        self.packet_count = 0
        self.sent = []
        self.epoch = {}
        self.stats = [0] * STATS
        self.delivered = []
        self.mode_changes = []
        self.initial_mode = replay_mode
        self.notices = [0, 0]
        self.gap_bytes = [0, 0]

        self.cfg = {"enable": 1, "replay_mode": replay_mode, "replay_length": replay_length,
                    "quantum_bytes": quantum, "base_context": BASE_CONTEXT,
                    "base_block_pool": BASE_BLOCK_POOL, "base_link_table": BASE_LINK_TABLE,
                    "policy_table": []}
        self.cfg_changed = True
        self.model = EmitModel()
        self.scanners = [ScannerLane(dut, lane, f"{name}:scan{lane}", ready_rate=scan_ready,
                                     ctx_latency=ctx_latency) for lane in range(2)]
        for scanner in self.scanners:
            scanner.on_burst = self._burst
            scanner.on_data = self._data
        self.memory = Memory()
        self.dram = ClientDram(dut, "mem_", self.memory, f"{name}:dram", latency=dram_latency,
                               rd_rate=mem_ready, wr_rate=mem_ready)
        self.lanes = [LaneSource(dut, lane) for lane in range(2)]
        self.drains = [DrainPort(dut, lane, self.memory, f"{name}:drain{lane}",
                                 latency=drain_latency, rd_rate=drain_rd_rate,
                                 free_rate=drain_free_rate, done_rate=done_rate)
                       for lane in range(2)]
        self.seen = None
        dut.rst_n.value = 0

    def write_cfg(self):
        self.dut.cfg.value = L.cfg_t.pack(self.cfg)

    def set_mode(self, replay_mode):
        # applied at the next edge, never in the read-only phase
        self.cfg["replay_mode"] = replay_mode
        self.cfg_changed = True

    def error(self, text):
        if len(self.errors) < 40:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def check(self):
        problems = list(self.errors) + self.model.errors + self.dram.errors
        for scanner in self.scanners:
            problems += scanner.errors
        for port in self.drains:
            problems += port.errors
        assert not problems, "\n".join(problems[:REPORT_LIMIT])

    # stimulus

    def direction(self, used=None):
        while True:
            key = (flow_id_word(self.rng.getrandbits(10), self.rng.getrandbits(22)),
                   self.rng.getrandbits(1))
            if used is None or key not in used:
                if used is not None:
                    used.add(key)
                return key

    def packet(self, lane, key, offset, length, arrival, **flags):
        payload = self.rng.randbytes(length)
        packet = Packet(self.packet_count, lane, key[0], key[1], offset, payload, **flags)
        packet.arrival = arrival
        packet.lead = self.rng.randint(*self.notice_lead)
        self.packet_count += 1
        self.lanes[lane].add(packet)
        self.sent.append(packet)
        return packet

    # per-cycle step

    def epoch_of(self, burst):
        # the burst's mode tells which side of a nearby change its claim fell on
        mode = int(burst.mode == "replay")
        epoch = 0 if mode == self.initial_mode else None
        for index, (cycle, value) in enumerate(self.mode_changes, start=1):
            if value == mode and cycle <= burst.start:
                epoch = index
        return epoch

    def _burst(self, burst):
        self.model.burst(burst, self.cfg["replay_length"], self.epoch_of(burst))

    def _data(self, lane, key, beat, offset, count):
        self.delivered.append((beat.cycle, lane, key, offset))

    def _edge(self):
        self.cycle += 1
        cycle = self.cycle
        in_reset = not self.rst_n
        for scanner in self.scanners:
            scanner.edge(cycle, in_reset)
        self.dram.edge(cycle, in_reset)
        for port in self.drains:
            port.edge(cycle, in_reset)
        seen = self.seen
        self.seen = None
        if in_reset:
            self.reset_edges += 1
            if self.reset_edges == 1:
                for lane in self.lanes:
                    lane.reset_state()
                for port in self.drains:
                    port.forget()
                self.model.forget()
                self.notices = [0, 0]
        elif seen is not None:
            self._apply(seen)

        if self.reset_cycles:
            self.reset_cycles -= 1
            self.rst_n = 0
        elif not self.rst_n:
            self.rst_n = 1
            self.first_cycle = cycle
        self.dut.rst_n.value = self.rst_n
        if self.cfg_changed:
            if self.mode_changes is not None and self.first_cycle is not None:
                modes = [value for _, value in self.mode_changes] or [self.initial_mode]
                if self.cfg["replay_mode"] != modes[-1]:
                    self.mode_changes.append((cycle, self.cfg["replay_mode"]))
            self.write_cfg()
            self.cfg_changed = False

        for lane in self.lanes:
            self._drive(lane, cycle)

    def _apply(self, ready):
        for lane in self.lanes:
            if lane.valid and ready[lane.lane]:
                lane.index += 1
                if lane.index == 1:
                    lane.current.accepted = self.cycle - 1
                if lane.index == len(lane.beats):
                    lane.current = None

    def _drive(self, lane, cycle):
        notice = lane.notice
        sent = 0
        if lane.unnoticed:
            packet = lane.unnoticed[0]
            if packet.arrival - packet.lead <= cycle and len(lane.noticed) < 8:
                lane.unnoticed.popleft()
                mode = self.cfg["replay_mode"]
                packet.ctx_valid = int(self.epoch.get(packet.key) == mode)
                self.epoch[packet.key] = mode
                packet.notice_cycle = cycle
                self.notices[lane.lane] += 1
                packet.notice_count = self.notices[lane.lane]
                notice["flow_id"].value = packet.flow_id
                notice["dir"].value = packet.dir
                notice["ctx_valid"].value = packet.ctx_valid
                notice["end_of_stream"].value = int(packet.end_of_stream)
                notice["abort"].value = int(packet.abort)
                lane.noticed.append(packet)
                self.model.add(packet)
                sent = 1
        notice["valid"].value = sent

        if lane.current is None and lane.noticed and lane.noticed[0].arrival <= cycle:
            lane.current = lane.noticed.popleft()
            lane.beats = lane.current.beats()
            lane.index = 0
            lane.meta = lane.current.meta()
            lane.cut["meta"].value = lane.meta
        if lane.current is not None:
            data, keep, last = lane.beats[lane.index]
            lane.cut["data"].value = data
            lane.cut["keep"].value = keep
            lane.cut["last"].value = last
            lane.valid = 1
        else:
            lane.valid = 0
        lane.cut["valid"].value = lane.valid

    def _sample(self):
        dut = self.dut
        ready = [int(lane.cut["ready"].value) for lane in self.lanes]
        if not self.rst_n:
            if any(ready) or int(dut.s0_ctx_tready.value) or int(dut.s1_ctx_tready.value):
                self.error("cut or ctx ready in reset")
            if self.reset_edges and (int(dut.m0_scan_tvalid.value) or
                                     int(dut.m1_scan_tvalid.value) or
                                     int(dut.mem_rd_req_valid.value) or
                                     int(dut.mem_wr_req_valid.value)):
                self.error("scan or mem request valid in reset")
            return
        for lane in self.lanes:
            if lane.valid and not ready[lane.lane]:
                lane.stall_cycles += 1
        if int(dut.event_valid.value):
            self.error("event raised")
        stat_inc = int(dut.stat_inc.value)
        stat_amount = int(dut.stat_amount.value) if stat_inc else 0
        for scanner in self.scanners:
            scanner.sample(self.cycle)
        self.dram.sample()
        for port in self.drains:
            port.sample()
        self.seen = ready
        if stat_inc:
            for index in range(STATS):
                if stat_inc >> index & 1:
                    self.stats[index] += (stat_amount >> (16 * index)) & 0xFFFF

    async def step(self, count=1):
        clk = self.dut.clk
        for _ in range(count):
            await RisingEdge(clk)
            self._edge()
            await ReadOnly()
            self._sample()

    async def start(self, reset_cycles=4):
        global CLOCK_TASK
        if CLOCK_TASK is None or CLOCK_TASK.done():
            CLOCK_TASK = Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        self.reset(reset_cycles)
        await self.step(reset_cycles + 2)

    def reset(self, cycles):
        self.reset_cycles = cycles
        self.reset_edges = 0

    def busy(self):
        return any(lane.current or lane.noticed or lane.unnoticed for lane in self.lanes) or \
            bool(self.model.outstanding()) or \
            not all(scanner.idle() for scanner in self.scanners) or \
            not all(port.idle() for port in self.drains)

    async def drain(self, limit=20000):
        waited = 0
        while self.busy():
            await self.step()
            waited += 1
            if waited > limit:
                left = self.model.outstanding()
                self.error(f"not drained after {limit} cycles: {len(left)} directions hold "
                           f"{sum(left.values())} beats")
                return
        await self.step(20)

    def check_stats(self):
        for lane in range(2):
            scanner = self.scanners[lane]
            cut = sum(len(packet.payload) for packet in self.sent if packet.lane == lane)
            if self.stats[lane] != cut or self.stats[2 + lane] != scanner.data_bytes:
                self.error(f"lane {lane}: byte counters {self.stats[lane]} and "
                           f"{self.stats[2 + lane]}, expected {cut} cut through and "
                           f"{scanner.data_bytes} seen by the scanner")
            if self.stats[4 + lane] != len(scanner.bursts):
                self.error(f"lane {lane}: burst counter {self.stats[4 + lane]}, scanner saw "
                           f"{len(scanner.bursts)} bursts")
            # cut-through payload carries no gap length, so only drains count
            if self.stats[8 + lane] != self.gap_bytes[lane]:
                self.error(f"lane {lane}: gap byte counter {self.stats[8 + lane]}, the drains "
                           f"skipped {self.gap_bytes[lane]} bytes")


def mixed_traffic(bench, keys, count, sizes=(1, 1500), start=20, rate=1.0, gaps=False,
                  ends=False, offsets=None, lanes=None):
    rng = bench.rng
    offsets = offsets or {key: 0 for key in keys}
    lanes = lanes or {key: rng.randrange(2) for key in keys}
    time = [float(start), float(start)]
    live = list(keys)
    sent = []
    for _ in range(count):
        if not live:
            break
        key = rng.choice(live)
        lane = lanes[key]
        length = rng.randint(*sizes)
        gap = gaps and offsets[key] and rng.random() < 0.08
        offset = offsets[key] + (rng.randint(1, 3000) if gap else 0)
        arrival = int(time[lane])
        time[lane] += frame_gap(length + HEADER_BYTES) / rate
        sent.append(bench.packet(lane, key, offset, length, arrival, gap=bool(gap)))
        offsets[key] = offset + length
        if ends and rng.random() < 0.03:
            kind = rng.choice(["end_of_stream", "abort"])
            if rng.random() < 0.5:
                sent[-1].__setattr__(kind, True)
            else:
                sent.append(bench.packet(lane, key, offsets[key], 0, int(time[lane]),
                                         **{kind: True}))
            live.remove(key)
    return sent


async def finish(bench, stats=True):
    await bench.drain()
    left = bench.model.outstanding()
    if left:
        bench.error(f"{len(left)} directions not delivered")
    if stats:
        # skipped bytes reach the counter at up to 65,535 a cycle
        await bench.step(max(bench.gap_bytes) // 0xFFFF + 4)
        bench.check_stats()
    bench.check()


@cocotb.test()
async def context_mode(dut):
    bench = await new_bench(dut, "context", scan_ready=0.7, ctx_latency=20)
    await bench.start()
    keys = set()
    for _ in range(12):
        bench.direction(keys)
    mixed_traffic(bench, sorted(keys), 300, gaps=True, ends=True)
    await bench.step(200)
    await finish(bench)
    dut._log.info(f"context mode: {bench.model.bursts} bursts, stats {bench.stats}")
    bench.model.check_slot_writes(bench.dram.write_log, BASE_CONTEXT, keys)
    bench.check()


@cocotb.test()
async def replay_mode(dut):
    failures = []
    for length in (17, 64, 100):
        bench = await new_bench(dut, f"replay{length}", replay_mode=1, replay_length=length,
                                scan_ready=0.7)
        await bench.start()
        keys = set()
        for _ in range(10):
            bench.direction(keys)
        mixed_traffic(bench, sorted(keys), 160, sizes=(1, 300), gaps=True, ends=True)
        await bench.drain()
        bench.check_stats()
        if bench.model.outstanding():
            bench.error("payload left undelivered")
        if bench.scanners[0].returns + bench.scanners[1].returns:
            bench.error("context returned in replay mode")
        replays = sum(1 for scanner in bench.scanners for burst in scanner.bursts
                      if burst.header is not None)
        dut._log.info(f"replay length {length}: {bench.model.bursts} bursts, {replays} with a "
                      f"replay beat, {len(bench.model.errors)} disagreements")
        try:
            bench.check()
        except AssertionError as failure:
            failures.append(f"replay length {length}: {failure}")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def mode_change(dut):
    bench = await new_bench(dut, "mode_change", scan_ready=0.8, ctx_latency=30)
    await bench.start()
    keys = set()
    for _ in range(8):
        bench.direction(keys)
    mixed_traffic(bench, sorted(keys), 700, sizes=(1, 400))
    changes = []
    for mode in (1, 0, 1):
        await bench.step(600)
        changes.append((bench.cycle, mode))
        bench.set_mode(mode)
    await bench.drain()

    # claims of a lane are in output order, so its modes follow the changes
    for lane, log in bench.model.mode_log.items():
        modes = [mode for _, mode in log]
        flips = sum(1 for before, after in zip(modes, modes[1:]) if before != after)
        dut._log.info(f"lane {lane}: {len(modes)} bursts, {flips} mode flips for changes at "
                      f"{[cycle for cycle, _ in changes]}")
        for start, mode in log:
            if start < changes[0][0] and mode != "context":
                bench.error(f"lane {lane}: burst at {start} in {mode} mode before the change")
        if flips != len(changes):
            bench.error(f"lane {lane}: {flips} mode flips for {len(changes)} changes")
    await finish(bench)


async def train(dut, name, frame, latency, count, back_to_back=False):
    bench = await new_bench(dut, name, ctx_latency=latency, scan_ready=1.0)
    await bench.start()
    key = bench.direction()
    offset = 0
    time = 20.0
    payload = frame if back_to_back else frame - HEADER_BYTES
    for _ in range(count):
        bench.packet(0, key, offset, payload, int(time))
        offset += payload
        time += (payload + 63) // 64 if back_to_back else frame_gap(frame)
    await finish(bench)
    scanner = bench.scanners[0]
    span = scanner.bursts[-1].end - scanner.bursts[0].start + 1
    dut._log.info(f"{name}: {count} packets of {payload} bytes, {len(scanner.bursts)} bursts, "
                  f"{bench.lanes[0].stall_cycles} cut stall cycles, {span} cycles at the scanner")
    return bench


@cocotb.test()
async def single_direction_trains(dut):
    failures = []
    for frame in (65, 600):
        for latency in (20, 100):
            bench = await train(dut, f"train{frame}_{latency}", frame, latency, 300)
            if bench.lanes[0].stall_cycles:
                failures.append(f"{frame}-byte frames, return latency {latency}: cut stalled "
                                f"{bench.lanes[0].stall_cycles} cycles")
    for payload in (65, 600):
        bench = await train(dut, f"packed{payload}", payload, 100, 150, back_to_back=True)
        dut._log.info(f"back to back {payload}-byte payloads: {bench.lanes[0].stall_cycles} "
                      f"stall cycles")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def open_burst_continuation(dut):
    bench = await new_bench(dut, "continuation", ctx_latency=40, scan_ready=1.0)
    await bench.start()
    key = bench.direction()

    # queued together: one burst, one context beat
    offset = 0
    for _ in range(10):
        bench.packet(0, key, offset, 100, 20)
        offset += 100
    await bench.drain()
    together = len(bench.scanners[0].bursts)

    # spaced wider than the return latency: a burst each, contexts chained
    for index in range(6):
        bench.packet(0, key, offset, 100, bench.cycle + 10 + 150 * index)
        offset += 100
    await finish(bench)
    bursts = bench.scanners[0].bursts
    dut._log.info(f"continuation: {together} burst for a queued train, {len(bursts)} in all")
    assert together == 1, f"a queued train of one direction took {together} bursts"
    assert len(bursts) == 7, f"{len(bursts)} bursts, expected 7"
    assert [burst.header.user["fresh"] for burst in bursts] == [1] + [0] * 6


@cocotb.test()
async def side_queue(dut):
    bench = await new_bench(dut, "side_queue", ctx_latency=100, scan_ready=0.9)
    await bench.start()
    keys = set()
    slow = bench.direction(keys)
    others = [bench.direction(keys) for _ in range(6)]
    offsets = {key: 0 for key in keys}
    time = 20
    for _ in range(30):
        for key in [slow] + others:
            if key is slow or bench.rng.random() < 0.5:
                bench.packet(0, key, offsets[key], 80, time)
                offsets[key] += 80
                time += 3
        time += 8
    await finish(bench)

    # packets of other directions delivered ahead of an earlier packet of the slow one
    delivered = {}
    for cycle, _, key, offset in bench.delivered:
        delivered.setdefault((key, offset), cycle)
    slow_packets = [packet for packet in bench.sent if packet.key == slow]
    passes = 0
    for packet in bench.sent:
        if packet.key == slow:
            continue
        if any(earlier.accepted < packet.accepted and
               delivered[(slow, earlier.offset)] > delivered[(packet.key, packet.offset)]
               for earlier in slow_packets):
            passes += 1
    dut._log.info(f"side queue: {len(bench.scanners[0].bursts)} bursts, {passes} packets of "
                  f"other directions passed the slow one, {bench.stats[6]} context misses")
    assert passes, "no packet of another direction passed a direction waiting for its context"


def slot_of(key):
    return slot_address(BASE_CONTEXT, key[0] & ((1 << L.HANDLE_W) - 1), key[1])


async def line_rate_phase(bench, keys, lanes, offsets, packets, frames):
    rng = bench.rng
    time = [float(bench.cycle + 10)] * 2
    begin = bench.cycle
    offered = [0, 0]
    for _ in range(packets):
        key = rng.choice(keys)
        lane = lanes[key]
        frame = rng.randint(*frames)
        length = frame - HEADER_BYTES
        bench.packet(lane, key, offsets[key], length, int(time[lane]))
        offsets[key] += length
        time[lane] += frame_gap(frame)
        offered[lane] += (length + 63) // 64
    stalls = [lane.stall_cycles for lane in bench.lanes]
    misses = bench.stats[6] + bench.stats[7]
    await bench.drain(limit=80000)
    span = max(time) - begin
    took = bench.cycle - 20 - begin
    stalls = [lane.stall_cycles - before for lane, before in zip(bench.lanes, stalls)]
    misses = bench.stats[6] + bench.stats[7] - misses
    return {"span": span, "took": took, "stalls": stalls, "offered": offered, "misses": misses,
            "rate": [beats / span for beats in offered]}


@cocotb.test()
async def directions_1024(dut):
    await directions_1024_run(dut, "dirs1024", (("65 to 1,518", (65, 1518), 1400),))


@cocotb.test()
async def directions_1024_short_frames(dut):
    await directions_1024_run(dut, "dirs1024short", (("65 to 200", (65, 200), 1000),))


@cocotb.test()
async def directions_1024_65_byte_frames(dut):
    failures = []
    for replay_mode, phases in ((0, (("65", (65, 65), 1500),)),
                                (1, (("65", (65, 65), 1500), ("65 to 200", (65, 200), 1000)))):
        try:
            await directions_1024_run(dut, f"dirs1024_65_{replay_mode}", phases,
                                      replay_mode=replay_mode)
        except AssertionError as failure:
            failures.append(f"replay mode {replay_mode}: {failure}")
    assert not failures, "\n".join(failures)


async def directions_1024_run(dut, name, phases, replay_mode=0):
    bench = await new_bench(dut, name, ctx_latency=20, scan_ready=1.0, mem_ready=1.0,
                            replay_mode=replay_mode)
    await bench.start()
    rng = bench.rng
    keys = set()

    # a first wave that the later traffic pushes out of the cache
    first = [bench.direction(keys) for _ in range(32)]
    for index, key in enumerate(first):
        bench.packet(index & 1, key, 0, 200, 20 + 3 * index)
    await bench.drain()

    # every direction gets one burst, so later packets carry ctx_valid
    rest = [bench.direction(keys) for _ in range(1024 - len(first))]
    lanes = {key: rng.randrange(2) for key in rest}
    offsets = {key: 0 for key in rest}
    time = [float(bench.cycle + 10)] * 2
    for key in rest:
        bench.packet(lanes[key], key, 0, 11, int(time[lanes[key]]))
        offsets[key] = 11
        time[lanes[key]] += frame_gap(65)
    await bench.drain(limit=40000)

    results = {}
    for label, frames, packets in phases:
        result = await line_rate_phase(bench, rest, lanes, offsets, packets, frames)
        results[label] = result
        dut._log.info(f"1,024 directions, {'replay' if replay_mode else 'context'} mode, frames "
                      f"of {label} bytes: {result['offered']} beats "
                      f"offered at line rate over {result['span']:.0f} cycles "
                      f"({result['rate'][0]:.2f} and {result['rate'][1]:.2f} beats per cycle), "
                      f"delivered in {result['took']} cycles, cut stalled {result['stalls']} "
                      f"cycles, {result['misses']} context misses")

    for key in first if not replay_mode else ():
        if bench.memory.line(slot_of(key)) != bench.model.slots[key].context:
            bench.error(f"slot of flow {key[0]:#x} dir {key[1]} does not hold its last context")
    written = {addr for _, addr, _, _ in bench.dram.write_log}
    stale = [key for key in rest if not replay_mode and
             bench.memory.line(slot_of(key)) != bench.model.slots[key].context]
    never = sum(1 for key in stale if slot_of(key) not in written)
    dut._log.info(f"{len(rest) - len(stale)} of {len(rest)} slots in DRAM hold their last "
                  f"context, {len(stale)} do not ({never} never written), "
                  f"{bench.dram.reads_issued} slot reads, {len(bench.dram.write_log)} slot writes")

    # at most the 256 cache entries may hold a context newer than DRAM
    if len(stale) > CACHE_ENTRIES:
        bench.error(f"{len(stale)} directions lack their last context in DRAM, more than the "
                    f"{CACHE_ENTRIES} entries the cache can hold")
    bench.model.check_slot_writes(bench.dram.write_log, BASE_CONTEXT, keys)
    await finish(bench)
    for label, result in results.items():
        assert result["took"] <= result["span"] * 1.05 + 300 and not any(result["stalls"]), \
            f"1,024 directions, {'replay' if replay_mode else 'context'} mode, frames of {label} " \
            f"bytes: line-rate traffic of " \
            f"{result['span']:.0f} cycles took {result['took']} cycles, cut stalled " \
            f"{result['stalls']} cycles"


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = await new_bench(dut, "reset", scan_ready=0.8, ctx_latency=50)
    await bench.start()
    keys = set()
    for _ in range(8):
        bench.direction(keys)
    mixed_traffic(bench, sorted(keys), 120, sizes=(1, 700))
    await bench.step(700)
    bench.reset(5)
    await bench.step(3)

    # notice and first beat in the first cycle after reset, new flows only
    after = set()
    fresh = [bench.direction(after) for _ in range(4)]
    first_cycle = bench.cycle + 3
    packets = [bench.packet(index & 1, key, 0, 150, first_cycle) for index, key in
               enumerate(fresh)]
    for packet in packets:
        packet.lead = 0
    await bench.step(3)
    assert bench.first_cycle == first_cycle
    mixed_traffic(bench, fresh, 80, sizes=(1, 700), start=bench.cycle + 10,
                  offsets={key: 150 for key in fresh},
                  lanes={key: index & 1 for index, key in enumerate(fresh)})
    for packet in packets[:2]:
        if packet.notice_cycle != first_cycle:
            bench.error(f"packet {packet.index} noticed in cycle {packet.notice_cycle}")
    await finish(bench, stats=False)
    dut._log.info(f"after reset: first beats accepted in cycles "
                  f"{[packet.accepted for packet in packets]}, first cycle {first_cycle}")


# drains


def flow_fields(flow_id):
    return {"gen": flow_id >> L.HANDLE_W, "handle": flow_id & ((1 << L.HANDLE_W) - 1)}


class DrainJob:
    """One drain of a direction, followed from pop to finish."""

    def __init__(self, bench, lane, key, chain, offset, start_byte=0, gap=False, end=None,
                 cut_count=None, ctx_valid=None, finish_delay=(2, 12), gap_bytes=0):
        self.bench = bench
        self.lane = lane
        self.key = key
        self.chain = chain
        self.offset = offset
        self.start_byte = start_byte
        self.end = end
        self.finish_delay = finish_delay
        self.extending = False
        self.finished = None
        self.dones = []
        self.ignored = 0
        self.index = len(bench.jobs)
        bench.jobs.append(self)
        leaf, word, skip = chain.position(start_byte)
        self.start_seq = (chain.start_seq + start_byte) & 0xFFFFFFFF
        self.stop_seq = chain.end_seq
        if ctx_valid is None:
            ctx_valid = int(bench.epoch.get(key) == bench.cfg["replay_mode"])
        bench.epoch[key] = bench.cfg["replay_mode"]
        self.drain = {
            "flow_id": flow_fields(key[0]), "dir": key[1], "seg_ptr": 0, "leaf": leaf,
            "entry": word, "skip": skip, "start": self.start_seq, "stop": self.stop_seq,
            "offset": offset, "cut_count": bench.notices[lane] if cut_count is None else cut_count,
            "gap": int(gap), "gap_bytes": gap_bytes if gap else 0,
            "end_of_stream": int(end == "end_of_stream"),
            "abort": int(end == "abort"), "dying": 0, "ctx_valid": ctx_valid,
        }
        if gap:
            bench.gap_bytes[lane] += gap_bytes
        self.run = bench.model.add_drain(DrainRun(self.index, key[0], key[1], offset,
                                                  chain.data[start_byte:], gap, ctx_valid))
        if end:
            bench.model.end_drain(key, end, offset + len(chain.data) - start_byte, self.index)

    def stop_offset(self):
        return self.offset + ((self.stop_seq - self.start_seq) & 0xFFFFFFFF)

    def extend(self, payload, delay=0, end=None):
        """Append bytes to the chain and publish the new stop."""
        old = self.stop_offset()
        self.chain.append(payload)
        self.stop_seq = self.chain.end_seq
        if payload:
            self.bench.model.add_drain(DrainRun(self.index, self.key[0], self.key[1], old,
                                                payload, False, 0))
        if end:
            self.end = end
            self.bench.model.end_drain(self.key, end, self.stop_offset(), self.index)
        port = self.bench.drains[self.lane]
        port.extend(self.bench.cycle + delay, self.key[0], self.key[1], self.stop_seq,
                    int(end == "end_of_stream"), int(end == "abort"))

    def on_done(self, cycle, seq):
        self.dones.append((cycle, seq))
        if seq != self.stop_seq or self.extending:
            self.ignored += 1
            return
        self.finished = cycle + self.bench.rng.randint(*self.finish_delay)
        self.bench.drains[self.lane].finish(self.finished, self.key[0], self.key[1])


def attach_jobs(bench):
    bench.jobs = []

    def on_done(port, cycle, source, flow_id, direction, seq):
        if source != L.SOURCE_DRAIN:
            bench.error(f"drain-done with source {source}")
        live = [job for job in bench.jobs if job.lane == port.lane and
                job.key == (flow_id, direction) and job.finished is None]
        if len(live) != 1:
            bench.error(f"drain-done for flow {flow_id:#x} dir {direction} matches {len(live)} "
                        f"drains")
            return
        live[0].on_done(cycle, seq)

    for port in bench.drains:
        port.on_done = on_done


def check_frees(bench, jobs):
    """Every block and leaf of a finished drain freed once, the tail only after the finish."""
    for lane in range(2):
        port = bench.drains[lane]
        seen = {}
        for cycle, kind, ptr in port.free_log:
            seen.setdefault((kind, ptr), []).append(cycle)
        owned = set()
        for job in (job for job in jobs if job.lane == lane):
            owned.update(("block", block) for block in job.chain.blocks)
            owned.update(("node", node) for node in job.chain.nodes)
            first_block = job.chain.position(job.start_byte)
            if job.finished is None:
                bench.error(f"drain {job.index}: never finished")
                continue
            tail_block = job.chain.leaves[-1][1][-1][0]
            tail_leaf = job.chain.nodes[-1]
            skipped = set()
            done = 0
            for node, entries in job.chain.leaves:
                for block, _, count in entries:
                    if done + count <= job.start_byte:
                        skipped.add(block)
                    done += count
            for block in job.chain.blocks:
                if block in skipped:
                    continue
                cycles = seen.get((0, block), [])
                if len(cycles) != 1:
                    bench.error(f"drain {job.index}: block {block} freed {len(cycles)} times")
                    continue
                if block == tail_block and cycles[0] < job.finished:
                    bench.error(f"drain {job.index}: tail block {block} freed in cycle "
                                f"{cycles[0]}, before the finish in {job.finished}")
                returns = port.return_log.get(BASE_BLOCK_POOL + block * 256, [])
                if not returns or max(returns) >= cycles[0]:
                    bench.error(f"drain {job.index}: block {block} freed in cycle {cycles[0]} "
                                f"before its data returned ({returns[-1:] or 'never read'})")
            first_leaf = first_block[0]
            live = False
            for node in job.chain.nodes:
                live = live or node == first_leaf
                if not live:
                    continue
                cycles = seen.get((1, node), [])
                if len(cycles) != 1:
                    bench.error(f"drain {job.index}: leaf {node} freed {len(cycles)} times")
                elif node == tail_leaf and cycles[0] < job.finished:
                    bench.error(f"drain {job.index}: tail leaf {node} freed before the finish")
        kinds = {0: "block", 1: "node"}
        for (kind, ptr), cycles in seen.items():
            if (kinds.get(kind), ptr) not in owned:
                bench.error(f"lane {lane}: free of {kinds.get(kind, kind)} {ptr} that no drain "
                            f"owns")


def drain_span(bench, key):
    cycles = [cycle for cycle, _, seen, _ in bench.delivered if seen == key]
    return (min(cycles), max(cycles)) if cycles else (None, None)


async def run_jobs(bench, limit=60000):
    await bench.drain(limit=limit)
    left = bench.model.outstanding()
    if left:
        bench.error(f"{len(left)} directions not delivered: {left}")


def chain_for(bench, pool, length, seq=None, first_byte=0, fill=256):
    seq = bench.rng.getrandbits(32) if seq is None else seq
    chain = Chain(bench.memory, pool, seq, first_byte=first_byte, fill=fill)
    chain.append(bench.rng.randbytes(length))
    return chain


@cocotb.test()
async def drain_single(dut):
    rates = []
    failures = []
    for scattered, shuffle, size in ((False, False, 64), (True, False, 64), (True, True, 64),
                                     (True, False, 1024)):
        name = ("scattered" if scattered else "consecutive") + (", any order" if shuffle else "") \
            + f", {size} KiB"
        bench = await new_bench(dut, f"drain_{name}", scan_ready=1.0)
        bench.drains[0].shuffle = shuffle
        attach_jobs(bench)
        await bench.start()
        pool = Pool(bench.rng, scattered=scattered)
        key = bench.direction()
        chain = chain_for(bench, pool, size * 1024)
        job = DrainJob(bench, 0, key, chain, 0, end="end_of_stream")
        bench.drains[0].offer(job.drain)
        await run_jobs(bench, limit=80000)
        await bench.step(40)
        check_frees(bench, [job])
        first, last = drain_span(bench, key)
        rate = len(chain.data) / 64 / (last - first + 1)
        rates.append(rate)
        port = bench.drains[0]
        dut._log.info(f"{name} blocks: {len(chain.data)} bytes in {last - first + 1} cycles at the "
                      f"scanner, {rate:.3f} of the lane rate, {port.reads_issued} reads, up to "
                      f"{port.max_in_flight} in flight, {len(bench.scanners[0].bursts)} bursts")
        bench.check()
        # the lane rate, with the tolerance of the line-rate cases; a DRAM that returns due reads
        # in any order is reported only
        beats = len(chain.data) // 64
        if not shuffle and last - first + 1 > beats * 1.05 + 300:
            failures.append(f"{name} blocks: {beats} beats took {last - first + 1} cycles")
    assert not failures, "\n".join(failures)


async def noticed(bench, limit=20000):
    waited = 0
    while any(lane.unnoticed for lane in bench.lanes):
        await bench.step()
        waited += 1
        if waited > limit:
            bench.error(f"notices still waiting after {limit} cycles")
            bench.check()


def cut_train(bench, lane, key, offset, count, start, sizes=(1, 300)):
    time = float(start)
    for _ in range(count):
        length = bench.rng.randint(*sizes)
        bench.packet(lane, key, offset, length, int(time))
        offset += length
        time += frame_gap(length + HEADER_BYTES)
    return offset


@cocotb.test()
async def drain_skip_gap(dut):
    failures = []
    for mode in (0, 1):
        bench = await new_bench(dut, f"drain_skip_gap{mode}", replay_mode=mode, replay_length=40,
                                scan_ready=0.8)
        attach_jobs(bench)
        await bench.start()
        rng = bench.rng
        pool = Pool(rng, scattered=bool(mode))
        keys = [bench.direction() for _ in range(8)]
        offsets = {}
        for index, key in enumerate(keys):
            offsets[key] = cut_train(bench, index & 1, key, 0, rng.randint(0, 4), 20 + 7 * index)
        await noticed(bench)
        jobs = []
        for index, key in enumerate(keys):
            gap = index % 3 == 1
            chain = chain_for(bench, pool, rng.randint(1, 3000), first_byte=rng.randrange(0, 200),
                              fill=rng.choice((256, 256, 130, 64)))
            start_byte = rng.choice((0, 0, rng.randrange(len(chain.data))))
            # gaps wider than one counter increment are paid out over several cycles
            skipped = rng.choice((rng.randint(1, 500), rng.randint(65536, 200000), 1 << 24))
            offset = offsets[key] + (skipped if gap else 0)
            job = DrainJob(bench, index & 1, key, chain, offset, start_byte=start_byte, gap=gap,
                           gap_bytes=offset - offsets[key])
            bench.drains[index & 1].offer(job.drain, bench.cycle + rng.randint(0, 30))
            offsets[key] = job.stop_offset()
            jobs.append(job)
        # more cut-through traffic of the same directions after their drains
        await run_jobs(bench)
        check_frees(bench, jobs)
        await finish(bench)
        dut._log.info(f"mode {mode}: {len(jobs)} drains, {bench.model.bursts} bursts, "
                      f"{sum(len(job.chain.data) - job.start_byte for job in jobs)} drained bytes")
        try:
            bench.check()
        except AssertionError as failure:
            failures.append(f"mode {mode}: {failure}")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def drain_extend(dut):
    bench = await new_bench(dut, "drain_extend", scan_ready=0.9, done_rate=0.7)
    attach_jobs(bench)
    await bench.start()
    rng = bench.rng
    pool = Pool(rng, scattered=True)

    # extended while running
    running = DrainJob(bench, 0, bench.direction(), chain_for(bench, pool, 20000), 0)
    bench.drains[0].offer(running.drain)
    for _ in range(3):
        await bench.step(rng.randint(60, 150))
        running.extend(rng.randbytes(rng.randint(1, 5000)))

    # extended while its done report waits, so cro_seg ignores the report
    waiting = DrainJob(bench, 1, bench.direction(), chain_for(bench, pool, 3000, fill=200), 0)
    waiting.rounds = 2

    # done report accepted and ignored, extension sent some cycles later
    ignored = DrainJob(bench, 1, bench.direction(), chain_for(bench, pool, 700), 0)
    ignored.rounds = 2

    # extension that only adds the end of the stream
    ending = DrainJob(bench, 0, bench.direction(), chain_for(bench, pool, 900), 0)
    ending.rounds = 1

    def extend_on_done(job, delay, end=None, size=(1, 2000)):
        plain = job.on_done

        def on_done(cycle, seq):
            if job.rounds and seq == job.stop_seq:
                job.rounds -= 1
                job.dones.append((cycle, seq))
                job.ignored += 1
                job.extend(b"" if end else rng.randbytes(rng.randint(*size)),
                           delay=delay, end=end if not job.rounds else None)
                return
            plain(cycle, seq)
        job.on_done = on_done

    extend_on_done(waiting, 0)
    extend_on_done(ignored, 40)
    ending.rounds = 1
    plain_ending = ending.on_done

    def end_on_done(cycle, seq):
        if ending.rounds and seq == ending.stop_seq:
            ending.rounds = 0
            ending.ignored += 1
            ending.extend(b"", delay=5, end="end_of_stream")
            return
        plain_ending(cycle, seq)
    ending.on_done = end_on_done

    for job in (waiting, ignored, ending):
        bench.drains[job.lane].offer(job.drain, bench.cycle + 5)
    await run_jobs(bench)
    await bench.step(40)
    jobs = [running, waiting, ignored, ending]
    check_frees(bench, jobs)
    for job in jobs:
        dut._log.info(f"drain {job.index}: {len(job.chain.data)} bytes, done reports "
                      f"{[seq - job.start_seq & 0xFFFFFFFF for _, seq in job.dones]}, "
                      f"{job.ignored} ignored")
    if running.ignored:
        bench.error("the drain extended while running reported done before its final stop")
    for job in (waiting, ignored, ending):
        if not job.ignored:
            bench.error(f"drain {job.index}: no done report was ignored")
    bench.check()


@cocotb.test()
async def drain_end(dut):
    bench = await new_bench(dut, "drain_end", scan_ready=0.85)
    attach_jobs(bench)
    await bench.start()
    rng = bench.rng
    pool = Pool(rng)
    jobs = []
    for lane, end in ((0, "end_of_stream"), (1, "abort"), (0, "abort"), (1, "end_of_stream")):
        chain = chain_for(bench, pool, rng.randint(100, 1500))
        job = DrainJob(bench, lane, bench.direction(), chain, 0, end=end)
        jobs.append(job)
    # nothing left to deliver, only the end of the stream
    for lane, end in ((0, "end_of_stream"), (1, "abort")):
        chain = chain_for(bench, pool, 300)
        job = DrainJob(bench, lane, bench.direction(), chain, 0, start_byte=300, end=end)
        jobs.append(job)
    for job in jobs:
        bench.drains[job.lane].offer(job.drain, bench.cycle + rng.randint(0, 40))
    await run_jobs(bench)
    await bench.step(40)
    check_frees(bench, jobs)
    for scanner in bench.scanners:
        closed = {key: stream.closed for key, stream in scanner.streams.items() if stream.closed}
        dut._log.info(f"lane {scanner.lane}: streams ended {sorted(closed.values())}")
    ends = sum(1 for scanner in bench.scanners for stream in scanner.streams.values()
               if stream.closed)
    if ends != len(jobs):
        bench.error(f"{ends} streams ended, expected {len(jobs)}")
    bench.check()


@cocotb.test()
async def drain_barrier(dut):
    bench = await new_bench(dut, "drain_barrier", ctx_latency=150, scan_ready=1.0)
    attach_jobs(bench)
    await bench.start()
    rng = bench.rng
    pool = Pool(rng)

    # the direction's last packet is still queued behind other traffic when its drain arrives
    queued = bench.direction()
    others = [bench.direction() for _ in range(4)]
    time = 30
    for index in range(6):
        for other in others:
            bench.packet(0, other, index * 1400, 1400, time)
            time += 8
    bench.packet(0, queued, 0, 500, time)
    await noticed(bench)
    late = DrainJob(bench, 0, queued, chain_for(bench, pool, 2000), 500)
    bench.drains[0].offer(late.drain)
    await run_jobs(bench)
    await bench.step(40)
    check_frees(bench, [late])
    cut_done = max(cycle for cycle, _, key, offset in bench.delivered
                   if key == queued and offset < 500)
    drain_first = min(cycle for cycle, _, key, offset in bench.delivered
                      if key == queued and offset >= 500)
    dut._log.info(f"queued direction: last cut-through beat in cycle {cut_done}, first drain "
                  f"beat in {drain_first}")
    if drain_first <= cut_done:
        bench.error("a drain overtook cut-through data of its direction")
    bench.check()

    # packets wait in side queues for their contexts while later ones pass them
    bench = await new_bench(dut, "drain_barrier_side", ctx_latency=700, scan_ready=1.0)
    attach_jobs(bench)
    await bench.start()
    pool = Pool(bench.rng)
    jobs = []
    aside_all = []
    for _ in range(6):
        aside = [bench.direction() for _ in range(4)]
        aside_all += aside
        start = bench.cycle + 20
        for index, key in enumerate(aside):
            bench.packet(1, key, 0, 100, start + 3 * index)
            bench.packet(1, key, 100, 100, start + 40 + 3 * index)
        passing = [bench.direction() for _ in range(8)]
        for index, key in enumerate(passing):
            bench.packet(1, key, 0, 200, start + 60 + 10 * index)
        await noticed(bench)
        for key in aside:
            job = DrainJob(bench, 1, key, chain_for(bench, pool, 1000), 200)
            bench.drains[1].offer(job.drain)
            jobs.append(job)
        # later packets lift the delivered count past the drains' counts
        later = [bench.direction() for _ in range(8)]
        for index, key in enumerate(later):
            bench.packet(1, key, 0, 200, bench.cycle + 10 + 10 * index)
        await bench.step(bench.rng.randint(200, 900))
    aside = aside_all
    await run_jobs(bench)
    await bench.step(40)
    check_frees(bench, jobs)
    for key in aside:
        cut_done = max(cycle for cycle, _, seen, offset in bench.delivered
                       if seen == key and offset < 200)
        drain_first = min(cycle for cycle, _, seen, offset in bench.delivered
                          if seen == key and offset >= 200)
        if drain_first <= cut_done:
            bench.error(f"flow {key[0]:#x}: drain overtook its side-queued packet")
    dut._log.info(f"side-queued directions: drains started after their packets, "
                  f"{len(bench.scanners[1].bursts)} bursts")
    bench.check()


@cocotb.test()
async def drain_rotation(dut):
    bench = await new_bench(dut, "drain_rotation", ctx_latency=20, scan_ready=1.0)
    attach_jobs(bench)
    await bench.start()
    rng = bench.rng
    pool = Pool(rng, scattered=True)
    big = DrainJob(bench, 0, bench.direction(), chain_for(bench, pool, 1 << 20), 0)
    bench.drains[0].offer(big.drain, bench.cycle + 5)
    keys = [bench.direction() for _ in range(16)]
    offsets = {key: 0 for key in keys}
    time = float(bench.cycle + 300)
    packets = []
    while time < bench.cycle + 15000:
        key = rng.choice(keys)
        length = rng.randint(1, 600)
        packets.append(bench.packet(0, key, offsets[key], length, int(time)))
        offsets[key] += length
        time += frame_gap(length + HEADER_BYTES) * 4
    # short drains of other directions popped while the long one runs
    short = []
    for index in range(8):
        job = DrainJob(bench, 0, bench.direction(), chain_for(bench, pool, rng.randint(64, 3000)),
                       0)
        job.offered = bench.cycle + 1000 + 1500 * index
        bench.drains[0].offer(job.drain, job.offered)
        short.append(job)
    await run_jobs(bench, limit=80000)
    await bench.step(40)
    check_frees(bench, [big] + short)
    first_seen = {}
    for cycle, _, key, offset in bench.delivered:
        first_seen.setdefault((key, offset), cycle)
    start, end = drain_span(bench, big.key)
    waits = [first_seen[(packet.key, packet.offset)] - packet.accepted for packet in packets
             if start <= packet.accepted <= end]
    scanner = bench.scanners[0]
    drain_bursts = [burst for burst in scanner.bursts if burst.key == big.key]
    longest = max(sum(bin(beat.keep).count("1") for beat in burst.beats)
                  for burst in drain_bursts)
    dut._log.info(f"1 MiB drain over {end - start + 1} cycles "
                  f"({(1 << 20) / 64 / (end - start + 1):.3f} of the lane rate) with "
                  f"{len(waits)} cut-through packets: worst in-order latency {max(waits)} cycles, "
                  f"mean {sum(waits) / len(waits):.1f}; {len(drain_bursts)} drain bursts, the "
                  f"longest {longest} bytes")
    popped = {drain["flow_id"]["handle"]: cycle for cycle, drain in bench.drains[0].pop_log}
    short_waits = [drain_span(bench, job.key)[0] - popped[job.key[0] & ((1 << L.HANDLE_W) - 1)]
                   for job in short]
    dut._log.info(f"{len(short)} short drains popped during the long one: first beat "
                  f"{min(short_waits)} to {max(short_waits)} cycles after the pop")
    if max(short_waits) > 1000:
        bench.error(f"a short drain waited {max(short_waits)} cycles for its first beat")
    starved = [packet.index for packet in packets if start <= packet.accepted <= end and
               first_seen[(packet.key, packet.offset)] > end]
    if starved:
        bench.error(f"cut-through packets {starved[:8]} waited for the end of the drain")
    bench.check()


@cocotb.test()
async def drain_backpressure(dut):
    bench = await new_bench(dut, "drain_backpressure", scan_ready=0.5, ctx_latency=30,
                            drain_rd_rate=0.6, drain_free_rate=0.4, done_rate=0.5)
    for port in bench.drains:
        port.jitter = 40
        port.shuffle = True
    attach_jobs(bench)
    await bench.start()
    rng = bench.rng
    pool = Pool(rng, scattered=True)
    keys = [bench.direction() for _ in range(12)]
    lanes = {key: index & 1 for index, key in enumerate(keys)}
    mixed_traffic(bench, keys, 60, sizes=(1, 400), lanes=lanes)
    await noticed(bench)
    jobs = []
    offsets = {key: sum(len(packet.payload) for packet in bench.sent if packet.key == key)
               for key in keys}
    # more drains than slots, so pops wait
    for index in range(40):
        key = bench.direction()
        lane = index & 1
        chain = chain_for(bench, pool, rng.randint(1, 6000), first_byte=rng.randrange(256),
                          fill=rng.choice((256, 200)))
        job = DrainJob(bench, lane, key, chain, 0, end=rng.choice((None, "end_of_stream")))
        bench.drains[lane].offer(job.drain)
        jobs.append(job)
    mixed_traffic(bench, keys, 80, sizes=(1, 400), start=bench.cycle + 100, lanes=lanes,
                  offsets=offsets)
    await run_jobs(bench, limit=120000)
    await bench.step(60)
    check_frees(bench, jobs)
    dut._log.info(f"{len(jobs)} drains under backpressure, {bench.model.bursts} bursts, "
                  f"{sum(port.reads_issued for port in bench.drains)} reads")
    await finish(bench)


@cocotb.test()
async def drain_reset(dut):
    bench = await new_bench(dut, "drain_reset", scan_ready=0.8)
    attach_jobs(bench)
    await bench.start()
    rng = bench.rng
    pool = Pool(rng, scattered=True)
    for index in range(6):
        job = DrainJob(bench, index & 1, bench.direction(), chain_for(bench, pool, 20000), 0)
        bench.drains[index & 1].offer(job.drain)
    await bench.step(rng.randint(300, 600))
    bench.reset(5)
    await bench.step(8)
    for port in bench.drains:
        port.free_log.clear()
        port.return_log.clear()
        if not int(port.sig["pop_ready"].value):
            bench.error(f"lane {port.lane}: no free drain slot after reset")
    bench.jobs.clear()
    jobs = []
    for index in range(6):
        job = DrainJob(bench, index & 1, bench.direction(), chain_for(bench, pool, 5000), 0,
                       end="end_of_stream")
        bench.drains[index & 1].offer(job.drain)
        jobs.append(job)
    await run_jobs(bench)
    await bench.step(40)
    check_frees(bench, jobs)
    dut._log.info(f"after reset: {len(jobs)} drains delivered, {bench.model.bursts} bursts")
    bench.check()


@cocotb.test()
async def drain_context_chain(dut):
    # cut-through trains and drains of one direction take turns, each drain offered once the
    # train before it is noticed, each train sent once the drain before it has finished
    failures = []
    for latency, scan_ready in ((20, 1.0), (60, 0.8), (150, 1.0)):
        bench = await new_bench(dut, f"drain_context_chain{latency}", ctx_latency=latency,
                                scan_ready=scan_ready, drain_latency=40)
        attach_jobs(bench)
        await bench.start()
        rng = bench.rng
        pool = Pool(rng, scattered=True)
        keys = [bench.direction() for _ in range(6)]
        state = {key: {"offset": 0, "phase": 0, "job": None, "train": [], "next": 20 + 9 * index}
                 for index, key in enumerate(keys)}
        rounds = 6
        waited = 0
        while any(entry["phase"] < rounds for entry in state.values()):
            await bench.step()
            waited += 1
            if waited > 60000:
                bench.error("the chain of trains and drains did not finish")
                break
            for key, entry in state.items():
                if entry["phase"] >= rounds or bench.cycle < entry["next"]:
                    continue
                job = entry["job"]
                if job is not None:
                    if job.finished is None or bench.cycle < job.finished:
                        continue
                    entry["job"] = None
                    entry["phase"] += 1
                    entry["next"] = bench.cycle + rng.randint(0, 30)
                    continue
                if not entry["train"]:
                    count = rng.randint(0, 3)
                    entry["offset"] = cut_train(bench, 0, key, entry["offset"], count,
                                                bench.cycle + 2, sizes=(1, 200))
                    entry["train"] = [packet for packet in bench.sent if packet.key == key and
                                      packet.notice_cycle is None] or ["none"]
                    continue
                if any(packet != "none" and packet.notice_cycle is None
                       for packet in entry["train"]):
                    continue
                entry["train"] = []
                chain = chain_for(bench, pool, rng.randint(1, 1500))
                job = DrainJob(bench, 0, key, chain, entry["offset"])
                bench.drains[0].offer(job.drain, bench.cycle + rng.randint(0, 4))
                entry["offset"] = job.stop_offset()
                entry["job"] = job
        await run_jobs(bench)
        await bench.step(40)
        check_frees(bench, bench.jobs)
        scanner = bench.scanners[0]
        drained = sum(1 for burst in scanner.bursts if burst.header is not None)
        dut._log.info(f"return latency {latency}: {len(bench.jobs)} drains, "
                      f"{len(scanner.bursts)} bursts, {drained} with a context beat")
        try:
            await finish(bench)
        except AssertionError as failure:
            failures.append(f"return latency {latency}: {failure}")
    assert not failures, "\n".join(failures)


CLOCK_HZ = 384e6
# one drain start per 26 cycles, 14.7 million a second, covers 10% out of order at 65-byte frames
START_RATE_TARGET = 14.7e6


@cocotb.test()
async def drain_start_rate(dut):
    # many one-block drains of new directions queued at once on both lanes
    bench = await new_bench(dut, "drain_start_rate", scan_ready=1.0, drain_latency=120)
    attach_jobs(bench)
    await bench.start()
    rng = bench.rng
    pool = Pool(rng, scattered=True)
    jobs = []
    for index in range(400):
        lane = index & 1
        chain = chain_for(bench, pool, 11, first_byte=rng.randrange(0, 240))
        job = DrainJob(bench, lane, bench.direction(), chain, 0, ctx_valid=0)
        bench.drains[lane].offer(job.drain)
        jobs.append(job)
    await run_jobs(bench)
    await bench.step(40)
    check_frees(bench, jobs)
    failures = []
    for lane in range(2):
        cycles = [cycle for cycle, seen, _, _ in bench.delivered if seen == lane]
        count = sum(1 for job in jobs if job.lane == lane)
        span = max(cycles) - min(cycles) + 1
        rate = count / span * CLOCK_HZ
        dut._log.info(f"lane {lane}: {count} one-block drains in {span} cycles, one every "
                      f"{span / count:.1f} cycles, {rate / 1e6:.1f} million a second at 384 MHz, "
                      f"{bench.drains[lane].reads_issued} reads")
        if rate < START_RATE_TARGET:
            failures.append(f"lane {lane}: {rate / 1e6:.1f} million drain starts a second, "
                            f"{START_RATE_TARGET / 1e6} million needed")
    bench.check()
    assert not failures, "\n".join(failures)


@cocotb.test()
async def drain_quantum_rotation(dut):
    # four long drains of one lane share the fetch engine a quantum at a time
    failures = []
    for quantum in (1024, 3000):
        bench = await new_bench(dut, f"drain_quantum{quantum}", quantum=quantum, scan_ready=1.0)
        attach_jobs(bench)
        await bench.start()
        pool = Pool(bench.rng, scattered=True)
        jobs = []
        for _ in range(4):
            job = DrainJob(bench, 0, bench.direction(), chain_for(bench, pool, 32 * 1024), 0)
            bench.drains[0].offer(job.drain)
            jobs.append(job)
        await run_jobs(bench)
        await bench.step(40)
        check_frees(bench, jobs)
        first_done = min(drain_span(bench, job.key)[1] for job in jobs)
        contested = [burst for burst in bench.scanners[0].bursts if burst.end < first_done]
        sizes = [sum(keep_bytes(beat.keep)[0] for beat in burst.beats) for burst in contested]
        starts = sorted(drain_span(bench, job.key)[0] for job in jobs)
        dut._log.info(f"quantum {quantum}: {len(contested)} bursts while all four drains ran, "
                      f"{min(sizes)} to {max(sizes)} bytes, first beats of the drains in cycles "
                      f"{starts}, first drain done in cycle {first_done}")
        # a turn ends with the block that reaches the quantum
        if max(sizes) > quantum + 256:
            failures.append(f"quantum {quantum}: a burst of {max(sizes)} bytes while other "
                            f"drains waited")
        if starts[-1] > starts[0] + 4 * (quantum + 256) // 64 + 200:
            failures.append(f"quantum {quantum}: the last drain started in cycle {starts[-1]}, "
                            f"the first in {starts[0]}")
        bench.check()
    assert not failures, "\n".join(failures)


@cocotb.test()
async def drain_extend_paused(dut):
    # extensions while the scanner holds the lane, so stop pieces of one slot pile up in the ring
    bench = await new_bench(dut, "drain_extend_paused", scan_ready=1.0)
    attach_jobs(bench)
    await bench.start()
    rng = bench.rng
    pool = Pool(rng, scattered=True)
    job = DrainJob(bench, 0, bench.direction(), chain_for(bench, pool, 300), 0)
    bench.drains[0].offer(job.drain)
    await bench.step(260)
    scanner = bench.scanners[0]
    scanner.ready_rate = 0.0
    for _ in range(8):
        job.extend(rng.randbytes(rng.randint(1, 100)))
        await bench.step(150)
    scanner.ready_rate = 1.0
    await run_jobs(bench)
    await bench.step(40)
    check_frees(bench, [job])
    dut._log.info(f"8 extensions while the scanner held the lane: done reports at "
                  f"{[seq - job.start_seq & 0xFFFFFFFF for _, seq in job.dones]}")
    bench.check()


@cocotb.test()
async def drain_stale_next_leaf(dut):
    # extensions land at many points of a turn that reads a second leaf ahead while the
    # published stop still lies in the first
    failures = []
    for delay in range(110, 400, 6):
        bench = await new_bench(dut, f"drain_stale_next_leaf{delay}", scan_ready=1.0,
                                drain_rd_rate=0.3)
        attach_jobs(bench)
        await bench.start()
        pool = Pool(bench.rng, scattered=True)
        chain = chain_for(bench, pool, 40 * 256 - 100)
        first = 20 * 256 + 17
        job = DrainJob(bench, 0, bench.direction(), chain, 0)
        rest = bytes(job.run.data[first:])
        del job.run.data[first:]
        job.stop_seq = (chain.start_seq + first) & 0xFFFFFFFF
        job.drain["stop"] = job.stop_seq
        # a report at the first stop is ignored, as cro_seg ignores it once it has moved on
        job.extending = True
        bench.drains[0].offer(job.drain)
        await bench.step(delay)
        job.extending = False
        job.stop_seq = chain.end_seq
        bench.model.add_drain(DrainRun(job.index, job.key[0], job.key[1], first, rest))
        bench.drains[0].extend(bench.cycle, job.key[0], job.key[1], job.stop_seq)
        await run_jobs(bench)
        await bench.step(40)
        check_frees(bench, [job])
        try:
            bench.check()
        except AssertionError as failure:
            failures.append(f"stop moved {delay} cycles after the pop: {failure}")
    assert not failures, "\n".join(failures[:4])
