import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from cro_model import layout as L
from cro_model.age_model import (BUCKET_BYTES, Tracker, bucket_address, flush_for, probe_for,
                                 sweep_order)
from cro_model.tcpst_model import MASK24

CLOCK_PS = 2604
REPORT_LIMIT = 12
FROZEN_TICK = 0xFFFFFFFF
BASE = 0x12_3456_7000
CLASSES = ("idle", "half_open", "close_reset", "close_fins")


def make_cfg(bucket_log2=10, interval=4, idle=5000, half_open=300, close=100, tick=1):
    cfg = L.cfg_t.zero()
    cfg.update(enable=1, bucket_log2=bucket_log2, sweep_interval=interval, idle_timeout=idle,
               half_open_timeout=half_open, close_timeout=close, frag_timeout=1000,
               tick_cycles=tick, base_flow_table=BASE)
    return cfg


def timeout_of_class(cfg, kind):
    if kind == "idle":
        return cfg["idle_timeout"]
    if kind == "half_open":
        return cfg["half_open_timeout"]
    return cfg["close_timeout"]


def make_record(rng, now, cfg, kind=None, age=None, valid=None):
    fields = L.flow_fields_t.zero()
    kind = kind or rng.choice(CLASSES)
    timeout = timeout_of_class(cfg, kind)
    if age is None:
        age = rng.choice([0, 1, timeout - 1, timeout, timeout + 1, 2 * timeout + 3,
                          0xFFFFFF, rng.getrandbits(24), rng.randrange(0, 64)]) & MASK24
    states = {"idle": (rng.choice([L.TCP_OPEN, L.TCP_PICKED]),
                       rng.choice([L.TCP_NONE, L.TCP_SYN, L.TCP_OPEN, L.TCP_CLOSED])),
              "half_open": (rng.choice([L.TCP_NONE, L.TCP_SYN]),
                            rng.choice([L.TCP_NONE, L.TCP_SYN, L.TCP_CLOSED])),
              "close_reset": (rng.choice([L.TCP_RESET, L.TCP_OPEN]), L.TCP_RESET),
              "close_fins": (L.TCP_CLOSED, L.TCP_CLOSED)}[kind]
    if rng.getrandbits(1):
        states = states[::-1]
    fields["valid"] = int(rng.random() < 0.85) if valid is None else valid
    fields["reset_seen"] = int(kind == "close_reset")
    fields["picked_up"] = rng.getrandbits(1)
    fields["initiator"] = rng.getrandbits(1)
    fields["key"].update(is_ipv6=rng.getrandbits(1), addr_pair=rng.getrandbits(128),
                         port_a=rng.getrandbits(16), port_b=rng.getrandbits(16))
    fields["flow_id"].update(gen=rng.getrandbits(10), handle=rng.getrandbits(22))
    fields["last_seen"] = (now - age) & MASK24
    for index, state in enumerate(states):
        direction = fields[f"dir{index}"]
        direction.update(state=state, next_seq=rng.getrandbits(32), isn=rng.getrandbits(32),
                         window=rng.getrandbits(16), seg_valid=rng.getrandbits(1),
                         lane=rng.getrandbits(1), lane_valid=rng.getrandbits(1))
    return fields


class AgeBench:
    def __init__(self, dut, name, seed):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.cycle = 0
        self.failures = []
        self.cfg = None
        self.table_ready = 1
        self.pressure = 0
        self.in_reset = False

        # dram side
        self.latency = (10, 30)
        self.rd_ready_rate = 1.0
        self.records = {}
        self.record_source = None
        self.pending = []
        self.burst = deque()
        self.reads = []
        self.beats = []

        # request slots
        self.probe_ready_rate = 1.0
        self.flush_ready_rate = 1.0
        self.probes = []
        self.expected_probes = []
        self.flush_shown = None
        self.flushes = []
        # cycles at which a taken flush leaves dispatch, a few cycles after the slot took it
        self.flush_done_at = []

        # tracker reports, each with the cycle it was presented
        self.report_queue = deque()
        self.reports = []

        self.stats = {"buckets": 0, "probes": 0, "flushes": 0}

    def fail(self, text):
        if len(self.failures) < REPORT_LIMIT:
            self.failures.append(f"cycle {self.cycle}: {text}")

    def set_cfg(self, cfg):
        self.cfg = cfg
        self.dut.cfg.value = L.cfg_t.pack(cfg)

    def now(self):
        return int(self.dut.now.value)

    def bucket_records(self, bucket):
        if bucket not in self.records:
            self.records[bucket] = self.record_source(bucket)
        return self.records[bucket]

    # drive one cycle's inputs, sample at the end of it, then step the clock
    async def step(self):
        dut = self.dut
        rng = self.rng
        dut.table_ready.value = self.table_ready
        dut.pressure.value = self.pressure
        dut.rd_req_ready.value = int(rng.random() < self.rd_ready_rate)
        dut.probe_ready.value = int(rng.random() < self.probe_ready_rate)
        dut.flush_ready.value = int(rng.random() < self.flush_ready_rate)
        done = not self.in_reset and self.cycle in self.flush_done_at
        dut.flush_done.value = int(done)
        if done:
            self.flush_done_at.remove(self.cycle)

        # read data, one burst at a time and due bursts in random order
        if not self.burst and not self.in_reset:
            due = [read for read in self.pending if read[0] <= self.cycle]
            if due:
                read = rng.choice(due)
                self.pending.remove(read)
                _, tag, bucket = read
                for way, fields in enumerate(self.bucket_records(bucket)):
                    self.burst.append((tag, way == 3, fields))
        if self.burst and not self.in_reset:
            tag, last, fields = self.burst.popleft()
            record = {"spare": rng.getrandbits(L.RECORD_W - L.flow_fields_t.width),
                      "fields": fields}
            dut.rd_rsp_valid.value = 1
            dut.rd_rsp_data.value = L.flow_record_t.pack(record)
            dut.rd_rsp_tag.value = tag
            dut.rd_rsp_last.value = int(last)
            self.beats.append(fields)
        else:
            dut.rd_rsp_valid.value = 0
            dut.rd_rsp_last.value = 0
            dut.rd_rsp_data.value = rng.getrandbits(L.DATA_W)

        # tracker reports, a store's with its key and others with a random one
        if self.report_queue and not self.in_reset:
            flow_id, direction, blocks, keyed = self.report_queue.popleft()
            dut.track_valid.value = 1
            dut.track_flow_id.value = flow_id
            dut.track_dir.value = direction
            dut.track_blocks.value = blocks
            dut.track_keyed.value = int(keyed)
            dut.track_key.value = key_of(flow_id, direction) if keyed else \
                rng.getrandbits(L.flow_key_t.width)
            self.reports.append((self.cycle, flow_id, direction, blocks, keyed))
        else:
            dut.track_valid.value = 0
            dut.track_blocks.value = rng.getrandbits(L.BLOCK_PTR_W + 1)
            dut.track_keyed.value = rng.getrandbits(1)
            dut.track_key.value = rng.getrandbits(L.flow_key_t.width)

        await ReadOnly()
        self.sample()
        await RisingEdge(dut.clk)
        self.cycle += 1

    def sample(self):
        dut = self.dut
        if int(dut.rd_req_valid.value) and int(dut.rd_req_ready.value):
            addr = int(dut.rd_req_addr.value)
            tag = int(dut.rd_req_tag.value)
            if int(dut.rd_req_beats.value) != 3:
                self.fail(f"read of {int(dut.rd_req_beats.value) + 1} beats")
            bucket = (addr - self.cfg["base_flow_table"]) // BUCKET_BYTES
            if bucket_address(self.cfg, bucket) != addr or bucket >> self.cfg["bucket_log2"]:
                self.fail(f"read address {addr:#x} is not a bucket of the table")
            low, high = self.latency
            self.pending.append((self.cycle + self.rng.randint(low, high), tag, bucket))
            self.reads.append((self.cycle, bucket))

        if int(dut.probe_valid.value) and int(dut.probe_ready.value):
            self.probes.append(L.ctl_req_t.unpack(int(dut.probe_req.value)))

        if int(dut.flush_valid.value):
            if self.flush_shown is None:
                self.flush_shown = self.cycle
            if int(dut.flush_ready.value):
                self.flushes.append((self.flush_shown,
                                     L.ctl_req_t.unpack(int(dut.flush_req.value))))
                self.flush_shown = None
                self.flush_done_at.append(self.cycle + self.rng.randint(1, 6))

        for name in self.stats:
            self.stats[name] += int(getattr(dut, f"stat_{name}").value)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def reset(self, length=3):
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(length):
            await self.step()

        # nothing in flight survives a reset
        self.pending.clear()
        self.burst.clear()
        self.flush_shown = None
        self.flush_done_at.clear()
        self.dut.rst_n.value = 1
        self.in_reset = False

    # expected probes of every beat sent, at the frozen time base
    def predict_probes(self, now):
        expected = []
        for fields in self.beats:
            probe = probe_for(fields, now, self.cfg)
            if probe is not None:
                expected.append(probe)
        return expected

    def check_probes(self, expected, label):
        if len(self.probes) != len(expected):
            self.fail(f"{label}: {len(self.probes)} probes, expected {len(expected)}")
        for index, (seen, want) in enumerate(zip(self.probes, expected)):
            if seen != want:
                self.fail(f"{label}: probe {index} is {seen['key']} {seen['flow_id']}, "
                          f"expected {want['key']} {want['flow_id']}")
                break

    def finish(self):
        path = Path(os.environ.get("CRO_BUILD", ".")) / f"age_{self.name}_failures.txt"
        path.unlink(missing_ok=True)
        if self.failures:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text("\n".join(self.failures) + "\n")
        self.dut._log.info("%s: %d reads, %d beats, %d probes, %d flushes", self.name,
                           len(self.reads), len(self.beats), len(self.probes),
                           len(self.flushes))
        assert not self.failures, "\n".join(self.failures)


async def start(dut, name, cfg, seed=1):
    Clock(dut.clk, CLOCK_PS, unit="ps").start()
    bench = AgeBench(dut, name, seed)
    bench.set_cfg(cfg)
    dut.rst_n.value = 0
    for signal in ("table_ready", "pressure", "rd_req_ready", "rd_rsp_valid", "rd_rsp_last",
                   "probe_ready", "flush_ready", "track_valid", "track_dir", "track_flow_id",
                   "track_blocks", "track_keyed", "track_key", "rd_rsp_tag", "rd_rsp_data"):
        getattr(dut, signal).value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    return bench


# let the time base run to a value, then hold it there
async def freeze_time(bench, ticks):
    cfg = dict(bench.cfg)
    cfg["tick_cycles"] = 1
    bench.set_cfg(cfg)
    while bench.now() < ticks:
        await bench.step()
    cfg = dict(bench.cfg)
    cfg["tick_cycles"] = FROZEN_TICK
    bench.set_cfg(cfg)
    for _ in range(3):
        await bench.step()
    return bench.now()


async def stop_sweep(bench, settle=200):
    cfg = dict(bench.cfg)
    cfg["sweep_interval"] = 0
    bench.set_cfg(cfg)
    for _ in range(settle):
        await bench.step()


def check_order(bench, start_bucket=0):
    order = sweep_order(bench.cfg, start_bucket)
    for cycle, bucket in bench.reads:
        expected = next(order)
        if bucket != expected:
            bench.fail(f"read at cycle {cycle} of bucket {bucket}, expected {expected}")
            return


@cocotb.test()
async def sweep_rate_and_coverage(dut):
    cfg = make_cfg(bucket_log2=10, interval=5, tick=FROZEN_TICK)
    bench = await start(dut, "rate", cfg, seed=11)
    bench.record_source = lambda bucket: [make_record(bench.rng, 0, cfg, valid=0)
                                          for _ in range(4)]

    # the table is not ready yet, so nothing is read
    bench.table_ready = 0
    await bench.run(50)
    assert not bench.reads, "sweep read before the table was ready"
    bench.table_ready = 1

    # two passes at interval 5, then one at interval 37 over a smaller stretch
    await bench.run(2 * 1024 * 5 + 40)
    check_order(bench)
    gaps = [b[0] - a[0] for a, b in zip(bench.reads, bench.reads[1:])]
    if set(gaps) != {5}:
        bench.fail(f"gaps between reads at interval 5: {sorted(set(gaps))}")
    buckets = [bucket for _, bucket in bench.reads]
    if sorted(set(buckets[:1024])) != list(range(1024)):
        bench.fail("first pass does not cover every bucket")
    if buckets[1024] != 0 or buckets[1023] != 1023:
        bench.fail("sweep does not wrap after the last bucket")

    first = len(bench.reads)
    cfg = dict(cfg)
    cfg["sweep_interval"] = 37
    bench.set_cfg(cfg)
    await bench.run(37 * 60)
    later = bench.reads[first + 1:]
    gaps = [b[0] - a[0] for a, b in zip(later, later[1:])]
    if set(gaps) != {37}:
        bench.fail(f"gaps between reads at interval 37: {sorted(set(gaps))}")

    # read backpressure only delays reads, and a zero interval stops the sweep
    bench.rd_ready_rate = 0.3
    first = len(bench.reads)
    await bench.run(37 * 60)
    later = bench.reads[first:]
    gaps = [b[0] - a[0] for a, b in zip(later, later[1:])]
    if not later or min(gaps) < 37:
        bench.fail(f"read sooner than the interval under backpressure: {min(gaps)}")
    check_order(bench)

    # a read held by the memory still goes out after the sweep is stopped, and nothing after it
    bench.rd_ready_rate = 0.0
    await bench.run(60)
    count = len(bench.reads)
    cfg = dict(cfg)
    cfg["sweep_interval"] = 0
    bench.set_cfg(cfg)
    await bench.run(20)
    bench.rd_ready_rate = 1.0
    await bench.run(300)
    if len(bench.reads) != count + 1:
        bench.fail(f"{len(bench.reads) - count} reads after the stop, expected the held one")
    if bench.stats["buckets"] != len(bench.reads) or bench.probes:
        bench.fail(f"bucket counter {bench.stats['buckets']} for {len(bench.reads)} reads")
    bench.finish()


@cocotb.test()
async def expiry_classes_across_wrap(dut):
    cfg = make_cfg(bucket_log2=10, interval=3, idle=5000, half_open=300, close=100)
    bench = await start(dut, "expiry", cfg, seed=12)
    bench.table_ready = 0
    now = await freeze_time(bench, 40)

    # every class at and around its timeout, most of them with last_seen across the wrap
    rng = random.Random(5)
    combos = [(kind, age) for kind in CLASSES
              for age in (0, 39, 40, 41)
              + tuple(timeout_of_class(cfg, kind) + delta for delta in (-1, 0, 1))
              + (0xFFFFFF, 0x800000)]

    def source(bucket):
        records = []
        for way in range(4):
            if bucket * 4 + way < len(combos):
                kind, age = combos[bucket * 4 + way]
                records.append(make_record(rng, now, bench.cfg, kind, age, valid=1))
            else:
                records.append(make_record(rng, now, bench.cfg))
        return records

    bench.record_source = source
    bench.table_ready = 1
    await bench.run(1024 * 3 + 100)
    await stop_sweep(bench)
    expected = bench.predict_probes(now)
    bench.check_probes(expected, "timeouts 5000/300/100")
    expired = len(expected)
    if not 0 < expired < len(bench.beats):
        bench.fail(f"{expired} of {len(bench.beats)} records expired, the mix is too narrow")
    seen_last = {fields["last_seen"] > now for fields in bench.beats if fields["valid"]}
    if seen_last != {True, False}:
        bench.fail("no record with last_seen across the 2^24 wrap")

    # a zero timeout never expires, so the half-open timeout is the shortest and applies to
    # every class of record
    bench.probes.clear()
    bench.beats.clear()
    cfg = dict(bench.cfg)
    cfg.update(sweep_interval=3, idle_timeout=0, close_timeout=0)
    bench.set_cfg(cfg)
    await bench.run(1024 * 3 + 100)
    await stop_sweep(bench)
    expected = bench.predict_probes(now)
    bench.check_probes(expected, "idle and close timeouts off")
    probed = [fields for fields in bench.beats if probe_for(fields, now, bench.cfg) is not None]
    if any(((now - fields["last_seen"]) & MASK24) <= cfg["half_open_timeout"] for fields in probed):
        bench.fail("a record younger than the half-open timeout was probed")
    if not any(fields["reset_seen"] for fields in probed):
        bench.fail("no record of the close class was probed under the half-open timeout")

    # with every timeout off nothing is probed
    bench.probes.clear()
    bench.beats.clear()
    cfg.update(half_open_timeout=0)
    bench.set_cfg(cfg)
    await bench.run(1024 * 3 + 100)
    await stop_sweep(bench)
    if bench.probes or not bench.beats:
        bench.fail(f"{len(bench.probes)} probes of {len(bench.beats)} records with every "
                   f"timeout off")
    bench.finish()


@cocotb.test()
async def time_base_wrap(dut):
    cfg = make_cfg(bucket_log2=10, interval=2, idle=5000, half_open=300, close=100)
    bench = await start(dut, "wrap", cfg, seed=17)
    bench.table_ready = 0
    await bench.run(4)

    # the time base runs free to just below 2^24 without the bench stepping each cycle
    start_now = bench.now()
    target = (1 << 24) - 0x30
    await Timer((target - start_now) * CLOCK_PS, unit="ps")
    await RisingEdge(dut.clk)
    await ReadOnly()
    reached = bench.now()
    if not target - 2 <= reached <= target + 2:
        bench.fail(f"time base at {reached:#x} after {target - start_now} cycles, "
                   f"expected about {target:#x}")
    await RisingEdge(dut.clk)
    frozen = dict(bench.cfg)
    frozen["tick_cycles"] = FROZEN_TICK
    bench.set_cfg(frozen)
    await bench.run(3)
    before = bench.now()

    # records last seen shortly before the wrap, swept once before it and once after it
    rng = random.Random(10)
    after = (before + 0x40) & MASK24
    records = {}
    for bucket in range(16):
        records[bucket] = []
        for way in range(4):
            kind = CLASSES[(bucket + way) % 4]
            timeout = timeout_of_class(frozen, kind)
            age_after = rng.choice([timeout - 1, timeout, timeout + 1, rng.randrange(timeout)])
            fields = make_record(rng, after, frozen, kind, age_after, valid=1)
            records[bucket].append(fields)
    bench.record_source = lambda bucket: records.get(bucket) or [
        make_record(rng, 0, frozen, valid=0) for _ in range(4)]
    bench.table_ready = 1
    await bench.run(1024 * 4 + 200)
    await stop_sweep(bench)
    bench.check_probes(bench.predict_probes(before), "before the wrap")

    # let the time base pass 2^24 - 1 and sweep again
    bench.probes.clear()
    bench.beats.clear()
    ticking = dict(frozen)
    ticking["tick_cycles"] = 1
    bench.set_cfg(ticking)
    for _ in range(0x100):
        if bench.now() == after:
            break
        await bench.step()
    resumed = dict(frozen)
    resumed["sweep_interval"] = 2
    bench.set_cfg(resumed)
    await bench.run(2)
    now = bench.now()
    if now >= before:
        bench.fail(f"time base at {now:#x} did not wrap")
    await bench.run(1024 * 4 + 200)
    await stop_sweep(bench)
    expected = bench.predict_probes(now)
    bench.check_probes(expected, "after the wrap")
    swept = [fields for fields in bench.beats if fields["valid"]]
    if not swept or not any(fields["last_seen"] > now for fields in swept) or not expected:
        bench.fail("no record last seen before the wrap was swept after it")
    bench.finish()


@cocotb.test()
async def probe_backpressure(dut):
    cfg = make_cfg(bucket_log2=10, interval=1, idle=50, half_open=50, close=50)
    bench = await start(dut, "backpressure", cfg, seed=13)
    bench.table_ready = 0
    now = await freeze_time(bench, 500)
    rng = random.Random(6)
    bench.record_source = lambda bucket: [make_record(rng, now, bench.cfg) for _ in range(4)]
    bench.table_ready = 1
    bench.latency = (20, 120)
    for probe_rate, read_rate in ((0.3, 1.0), (0.05, 0.5), (0.9, 0.7), (0.0, 1.0), (1.0, 1.0)):
        bench.probe_ready_rate = probe_rate
        bench.rd_ready_rate = read_rate
        await bench.run(1500)
    await stop_sweep(bench, settle=400)
    expected = bench.predict_probes(now)
    bench.check_probes(expected, "backpressure")
    check_order(bench)
    if bench.stats["probes"] != len(bench.probes):
        bench.fail(f"probe counter {bench.stats['probes']} for {len(bench.probes)} probes")
    if bench.stats["buckets"] != len(bench.reads):
        bench.fail(f"bucket counter {bench.stats['buckets']} for {len(bench.reads)} reads")
    if len(bench.probes) < 500:
        bench.fail(f"only {len(bench.probes)} probes, the test is too light")
    bench.finish()


def flow_number(index):
    return (index * 0x9E3779B1) & 0xFFFFFFFF


# the flow key that the store of a direction reports, different for every direction
def key_of(flow_id, direction):
    value = (flow_id * 0x100000001B3 + direction * 0x9E3779B97F4A7C15 + 1) * 0xC2B2AE3D27D4EB4F
    return value & ((1 << L.flow_key_t.width) - 1)


def keyed_flush(flow_id, direction, blocks):
    return flush_for(flow_id, direction, blocks, key_of(flow_id, direction))


@cocotb.test()
async def tracker_choice(dut):
    cfg = make_cfg(interval=0)
    bench = await start(dut, "tracker", cfg, seed=14)
    rng = random.Random(7)
    model = Tracker()

    # spaced reports: inserts, updates, removals and min-replacement with a full table, a
    # quarter of them without a key
    directions = [(flow_number(i), i & 1) for i in range(40)]
    script = []
    for _ in range(300):
        flow_id, direction = rng.choice(directions)
        blocks = rng.choice([0, rng.randrange(1, 50), rng.randrange(1, 1 << 24), 777])
        script.append((flow_id, direction, blocks, rng.random() < 0.75))
    for flow_id, direction, blocks, keyed in script:
        bench.report_queue.append((flow_id, direction, blocks, keyed))
        model.report(flow_id, direction, blocks, key_of(flow_id, direction) if keyed else None)
        await bench.run(5)
    await bench.run(5)

    # pressure flushes the tracked directions largest first, each once
    expected = []
    while True:
        chosen = model.select()
        if chosen is None:
            break
        expected.append(flush_for(*chosen))
    bench.flush_ready_rate = 0.4
    bench.pressure = 1
    await bench.run(40 * len(expected) + 50)
    bench.pressure = 0
    await bench.run(20)
    seen = [request for _, request in bench.flushes]
    if seen != expected:
        differ = [i for i, (a, b) in enumerate(zip(seen, expected)) if a != b]
        bench.fail(f"flush order differs: {len(seen)} seen, {len(expected)} expected, first "
                   f"difference at {differ[0] if differ else min(len(seen), len(expected))}")
    if bench.stats["flushes"] != len(bench.flushes):
        bench.fail(f"flush counter {bench.stats['flushes']} for {len(bench.flushes)} flushes")

    # pressure low: a report is tracked but not flushed, and one without a key is not tracked
    bench.report_queue.append((flow_number(98), 1, 9000, False))
    await bench.run(5)
    bench.report_queue.append((flow_number(99), 0, 5000, True))
    await bench.run(30)
    count = len(bench.flushes)
    if count != len(expected):
        bench.fail("flush without pressure")
    bench.pressure = 1
    await bench.run(20)
    if [request for _, request in bench.flushes[count:]] != [keyed_flush(flow_number(99), 0, 5000)]:
        bench.fail("the report made without pressure was not flushed once pressure rose")
    bench.pressure = 0
    await bench.run(10)
    bench.finish()


@cocotb.test()
async def tracker_random(dut):
    cfg = make_cfg(interval=0)
    bench = await start(dut, "tracker_random", cfg, seed=15)
    rng = random.Random(8)
    directions = [(flow_number(i), rng.getrandbits(1)) for i in range(48)]
    bench.flush_ready_rate = 0.6
    for phase in range(40):
        bench.pressure = phase & 1
        for _ in range(150):
            if rng.random() < 0.8:
                flow_id, direction = rng.choice(directions)
                blocks = 0 if rng.random() < 0.1 else rng.randrange(1, 1 << 20)
                bench.report_queue.append((flow_id, direction, blocks, rng.random() < 0.7))
            await bench.step()
    bench.pressure = 0
    await bench.run(20)
    check_flush_rules(bench)
    if len(bench.flushes) < 200:
        bench.fail(f"only {len(bench.flushes)} flushes")
    bench.finish()


# every flush follows a keyed report of its direction that no earlier flush covered, and carries
# the direction's key and the blocks of the last report the tracker could have taken before the
# selection
def check_flush_rules(bench):
    reports = {}
    for cycle, flow_id, direction, blocks, keyed in bench.reports:
        reports.setdefault((flow_id, direction), []).append((cycle, blocks, keyed))
    covered = {}
    for shown, request in bench.flushes:
        flow_id = L.flow_id_t.pack(request["flow_id"])
        direction = (flow_id, request["dir"])
        selected = shown - 1
        history = [entry for entry in reports.get(direction, []) if entry[0] <= selected - 2]
        if not any(blocks and keyed for _, blocks, keyed in history):
            bench.fail(f"flush at {shown} of a direction never reported with its key")
            continue
        if history[-1][1] == 0 or request["detail"] != history[-1][1]:
            bench.fail(f"flush at {shown} carries {request['detail']}, last report "
                       f"{history[-1][1]} at {history[-1][0]}")
        if L.flow_key_t.pack(request["key"]) != key_of(*direction):
            bench.fail(f"flush at {shown} carries the key of another direction")
        since = covered.get(direction)
        if since is not None and not any(since <= cycle <= selected - 2 and blocks and keyed
                                         for cycle, blocks, keyed in history):
            bench.fail(f"direction flushed again at {shown} without a new keyed report")
        covered[direction] = selected


@cocotb.test()
async def reset_mid_sweep(dut):
    cfg = make_cfg(bucket_log2=10, interval=2, idle=20, half_open=20, close=20)
    bench = await start(dut, "reset", cfg, seed=16)
    bench.table_ready = 0
    now = await freeze_time(bench, 300)
    rng = random.Random(9)
    bench.record_source = lambda bucket: [make_record(rng, now, bench.cfg) for _ in range(4)]
    bench.table_ready = 1
    bench.latency = (30, 80)
    bench.probe_ready_rate = 0.2
    for index in range(20):
        bench.report_queue.append((flow_number(index), 0, 100 + index, True))
    await bench.run(900)

    # the probes handed out before the reset are a prefix of the prediction
    expected = bench.predict_probes(now)
    bench.check_probes(expected[:len(bench.probes)], "before reset")
    if bench.pending == [] or len(bench.probes) >= len(expected):
        bench.fail("reset came with no reads or probes outstanding")
    reads_before = len(bench.reads)

    # reset, then a report and pressure in the first cycle after it
    await bench.reset(3)
    bench.probes.clear()
    bench.beats.clear()
    bench.reports.clear()
    bench.flushes.clear()
    if int(dut.now.value) != 0:
        bench.fail("time base not cleared by reset")
    bench.report_queue.append((flow_number(77), 1, 4321, True))
    bench.pressure = 1
    bench.probe_ready_rate = 1.0
    reset_cycle = bench.cycle
    await bench.run(400)
    bench.pressure = 0
    first = bench.reads[reads_before]
    if first[1] != 0 or first[0] != reset_cycle:
        bench.fail(f"first read after reset at cycle {first[0]} of bucket {first[1]}, "
                   f"expected bucket 0 at {reset_cycle}")
    if [request for _, request in bench.flushes] != [keyed_flush(flow_number(77), 1, 4321)]:
        bench.fail(f"flushes after reset: {bench.flushes}")

    # the time base restarted, so the prediction uses the time the beats saw
    await stop_sweep(bench)
    bench.check_probes(bench.predict_probes(int(dut.now.value)), "after reset")
    bench.finish()
