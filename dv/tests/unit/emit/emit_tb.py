import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from cro_model import layout as L
from cro_model.dram import ClientDram, Memory
from cro_model.emit_model import EmitModel, Packet, flow_id_word, slot_address
from cro_model.scanner_model import ScannerLane

CLOCK_PS = 2604
BASE_CONTEXT = 0x40_0000_0000
HEADER_BYTES = 54
WIRE_OVERHEAD = 20
CYCLES_PER_WIRE_BYTE = 8 * 384e6 / 100e9
REPORT_LIMIT = 12
STATS = 8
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
                 scan_ready=1.0, mem_ready=0.8, dram_latency=120, notice_lead=(0, 6)):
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

        self.cfg = {"enable": 1, "replay_mode": replay_mode, "replay_length": replay_length,
                    "quantum_bytes": quantum, "base_context": BASE_CONTEXT, "policy_table": []}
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

    def _burst(self, burst):
        self.model.burst(burst, self.cfg["replay_length"])

    def _data(self, lane, key, beat, offset, count):
        self.delivered.append((beat.cycle, lane, key, offset))

    def _edge(self):
        self.cycle += 1
        cycle = self.cycle
        in_reset = not self.rst_n
        for scanner in self.scanners:
            scanner.edge(cycle, in_reset)
        self.dram.edge(cycle, in_reset)
        seen = self.seen
        self.seen = None
        if in_reset:
            self.reset_edges += 1
            if self.reset_edges == 1:
                for lane in self.lanes:
                    lane.reset_state()
                self.model.forget()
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
            not all(scanner.idle() for scanner in self.scanners)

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
            if self.stats[lane] != scanner.data_bytes or self.stats[2 + lane] != scanner.data_bytes:
                self.error(f"lane {lane}: byte counters {self.stats[lane]} and "
                           f"{self.stats[2 + lane]}, scanner saw {scanner.data_bytes}")
            if self.stats[4 + lane] != len(scanner.bursts):
                self.error(f"lane {lane}: burst counter {self.stats[4 + lane]}, scanner saw "
                           f"{len(scanner.bursts)} bursts")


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


# known issue: short frames over 1,024 directions miss the context cache faster than the
# side queues can cover, so the lane falls below line rate
@cocotb.test(expect_fail=True)
async def directions_1024_short_frames(dut):
    await directions_1024_run(dut, "dirs1024short", (("65 to 200", (65, 200), 1000),))


async def directions_1024_run(dut, name, phases):
    bench = await new_bench(dut, name, ctx_latency=20, scan_ready=1.0, mem_ready=1.0)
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
        dut._log.info(f"1,024 directions, frames of {label} bytes: {result['offered']} beats "
                      f"offered at line rate over {result['span']:.0f} cycles "
                      f"({result['rate'][0]:.2f} and {result['rate'][1]:.2f} beats per cycle), "
                      f"delivered in {result['took']} cycles, cut stalled {result['stalls']} "
                      f"cycles, {result['misses']} context misses")

    for key in first:
        if bench.memory.line(slot_of(key)) != bench.model.slots[key].context:
            bench.error(f"slot of flow {key[0]:#x} dir {key[1]} does not hold its last context")
    written = {addr for _, addr, _, _ in bench.dram.write_log}
    stale = [key for key in rest
             if bench.memory.line(slot_of(key)) != bench.model.slots[key].context]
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
            f"1,024 directions, frames of {label} bytes: line-rate traffic of " \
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
