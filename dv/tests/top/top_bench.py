import ipaddress
import logging
import os
import random
import shutil
import subprocess
from collections import Counter, defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSource

from cro_model import layout as L
from cro_model.dram import AxiDram, Memory
from cro_model.invariants import ACCEPTED_REASONS, check_delivery, observed_runs
from cro_model.ownership import OwnershipShadow
from cro_model.parse_model import parse_frame
from cro_model.scanner_model import ScannerLane
from cro_model.streams import compare_runs
from cro_model.top_model import FIRST_INTEGRATION, PARSER_REASONS, TopModel, key_tuple

import cro_sim
import top_cover

CLOCK_PS = 2604

# register offsets
ID = 0x0000
CTRL = 0x0004
STATUS = 0x0008
SCAN = 0x000C
INT_STATUS = 0x0010
INT_MASK = 0x0014
INT_CLEAR = 0x0018
TABLE_SIZE = 0x0040
SEG_ARRAYS = 0x0044
POOL_BLOCKS = 0x0048
HANDLE_COUNT = 0x004C
NODE_COUNT = 0x0050
HASH_KEY1 = 0x0100
HASH_KEY2 = 0x0120
INDEX_KEY = 0x0140
DIGEST_KEY = 0x0160
TICK_CYCLES = 0x0200
IDLE_TIMEOUT = 0x0204
HALF_OPEN_TIMEOUT = 0x0208
CLOSE_TIMEOUT = 0x020C
SWEEP_INTERVAL = 0x0214
EMIT_QUANTUM = 0x0218
DIR_QUOTA = 0x021C
LOW_WATERMARK = 0x0220
HIGH_WATERMARK = 0x0224
POLICY_DEFAULT = 0x0300
POLICY_TABLE = 0x0400
EVENT_POP = 0x0600
EVENT_SEQ = 0x0604
EVENT_FLOW = 0x0608
EVENT_INFO = 0x060C
EVENT_COUNT = 0x0610
EVENT_THRESHOLD = 0x0614
STATS = 0x1000

STATUS_READY = 1
STATUS_CLEARING = 2
STATUS_LOCKED = 4
INT_EVENT = 1
INT_READY = 8

STAT_INDEX = {
    "rx_packets0": 32, "rx_packets1": 33, "rx_bytes0": 34, "rx_bytes1": 35,
    "cut_bytes0": 36, "cut_bytes1": 37, "delivered_bytes0": 38, "delivered_bytes1": 39,
    "fcache_hits": 40, "fcache_misses": 41, "stash_occupancy": 42, "flows_created": 43,
    "flows_deleted": 44, "backpressure0": 45, "backpressure1": 46, "event_overflows": 47,
    "free_blocks": 48, "free_nodes": 49, "free_seg_arrays": 50, "gap_bytes0": 51,
    "gap_bytes1": 52, "axi_errors0": 53, "axi_errors1": 54,
}
STAT_INDEX.update({f"reason{code}": code for code in range(18)})

# region name, offset of its base pair, size in bytes for the sizes used here
REGION_OFFSETS = {
    "flow_table": 0x80, "block_pool": 0x88, "link_table": 0x90, "block_stack": 0x98,
    "seg_array": 0xA0, "seg_stack": 0xA8, "handle_stack": 0xB0, "context": 0xB8,
    "frag": 0xC0, "node_stack": 0xC8,
}
REGION_BASE = 0x12_0000_0000


def region_sizes(table_log2, seg_log2, pool_blocks, handles, nodes):
    return {
        "flow_table": 256 << table_log2, "block_pool": 256 * pool_blocks,
        "link_table": 256 * nodes, "block_stack": 4 * pool_blocks,
        "seg_array": 256 << seg_log2, "seg_stack": 4 << seg_log2,
        "handle_stack": 8 * handles, "context": 128 * handles, "frag": 2 << 20,
        "node_stack": 4 * nodes,
    }


class _Ports:
    """The dut seen by the scanner model, with stand-ins for signals the top does not have."""

    class _Stub:
        def __init__(self):
            self.value = 0

    def __init__(self, dut):
        self._dut = dut

    def __getattr__(self, name):
        try:
            return getattr(self._dut, name)
        except AttributeError:
            stub = self._Stub()
            setattr(self, name, stub)
            return stub


# known-issue checks of the last finished case, read by their own cocotb test
KNOWN = {}
KNOWN_CAUSES = {"rst": "rst_abort", "expiry": "expiry_abort", "sweep": "sweep_abort"}


def flow_id_of(word):
    return word & ((1 << 32) - 1)


class Bench:
    def __init__(self, dut, seed=1, features=FIRST_INTEGRATION, scan_ready=1.0, pt_ready=1.0,
                 ctx_latency=20, dram_latency=120, dram_ready=1.0, name="top", known=(),
                 scan_pauses=None):
        self.dut = dut
        self.known = {category: [] for category in known}
        self.name = name
        self.rng = random.Random(seed)
        self.seed = seed
        self.features = features
        self.pt_ready_rate = pt_ready
        self.model = TopModel(features)
        self.memory = Memory()
        self.drams = [AxiDram(dut, f"m{port}_axi_", self.memory, seed * 10 + port, port=port,
                              latency=dram_latency, ar_rate=dram_ready, aw_rate=dram_ready,
                              w_rate=dram_ready)
                      for port in (0, 1)]
        self.shadow = OwnershipShadow()
        for dram in self.drams:
            dram.observers.append(self.shadow)
        ports = _Ports(dut)
        self.lanes = [ScannerLane(ports, lane, seed * 10 + 5 + lane, ready_rate=scan_ready,
                                  ctx_latency=ctx_latency, pauses=scan_pauses)
                      for lane in (0, 1)]
        for lane in self.lanes:
            lane.on_data = self._on_data
            lane.on_burst = self._on_burst
            lane.mode_flips = self._mode_flips
        self.sources = [AxiStreamSource(AxiStreamBus.from_prefix(dut, f"s{port}_rx"), dut.clk,
                                         dut.rst_n, reset_active_level=False) for port in (0, 1)]
        self.csr = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_csr"), dut.clk, dut.rst_n,
                                 reset_active_level=False)
        for quiet in [self.csr.write_if, self.csr.read_if] + self.sources:
            quiet.log.setLevel(logging.WARNING)
        self.cycle = 0
        self.errors = []
        self.archive = []
        self.scan_mode = (0, 64)
        self.mode_changes = []
        self.tick_cycles = 384000
        self.ready_cycles = None
        self.measuring = False
        self.backpressure = [0, 0]
        self.offered = [0, 0]
        self.accepted_beats = [0, 0]
        self.walked = 0
        self.hash_keys = None
        # cleared where stash records the engine cannot move keep it reading buckets
        self.dram_quiet = True
        self._reset_tracking()
        top_cover.register(self)

        dut.rst_n.value = 0
        for port in (0, 1):
            getattr(dut, f"m{port}_pt_tready").value = 0

    def _reset_tracking(self):
        self.expected_pt = [defaultdict(deque), defaultdict(deque)]
        self.pt_current = [[], []]
        self.binding = {}
        self.bound = {}
        self.outcomes = []
        self.items = []
        self.sent_per_port = [0, 0]
        self.rx_last = [[], []]
        self.first_data = {}
        self.replay_state = {}
        self.pt_frames = 0
        self.pcap = []

    def error(self, text):
        if len(self.errors) < 60:
            self.errors.append(text)
        cocotb.log.error(text)

    def known_error(self, category, text):
        # a category the case did not declare is an ordinary error
        if category not in self.known:
            self.error(text)
            return
        self.known[category].append(text)
        cocotb.log.warning(f"known issue {category}: {text}")

    # clock, reset and the per-cycle loop

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(self._loop())
        await self.reset()

    async def reset(self, cycles=10):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self._archive()
        self.model.reset()
        self.shadow.reset()
        self._reset_tracking()
        self.dut.rst_n.value = 1

    def _archive(self):
        # traffic cut by a reset is checked as a prefix of the model's streams
        self.archive.append((self.model, [lane.streams for lane in self.lanes],
                             dict(self.binding)))
        for lane in self.lanes:
            lane.streams = {}
        self.model = TopModel(self.features, **self.model.cfg)

    async def _loop(self):
        dut = self.dut
        pt = [{name: getattr(dut, f"m{port}_pt_{name}")
               for name in ("tdata", "tkeep", "tlast", "tuser", "tvalid", "tready")}
              for port in (0, 1)]
        rx = [{name: getattr(dut, f"s{port}_rx_{name}") for name in ("tvalid", "tready", "tlast")}
              for port in (0, 1)]
        pt_ready = [0, 0]
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            in_reset = not int(dut.rst_n.value)
            for dram in self.drams:
                dram.edge(self.cycle, in_reset)
            for lane in self.lanes:
                lane.edge(self.cycle, in_reset)
            for port in (0, 1):
                ready = 0 if in_reset else int(self.pt_ready_rate >= 1.0
                                               or self.rng.random() < self.pt_ready_rate)
                pt_ready[port] = ready
                pt[port]["tready"].value = ready
            await ReadOnly()
            if in_reset:
                continue
            for dram in self.drams:
                dram.sample()
            for lane in self.lanes:
                lane.sample(self.cycle)
            for port in (0, 1):
                signals = pt[port]
                if pt_ready[port] and int(signals["tvalid"].value):
                    self._pt_beat(port, signals)
                valid = int(rx[port]["tvalid"].value)
                ready = int(rx[port]["tready"].value)
                if valid and ready:
                    self.accepted_beats[port] += 1
                    if int(rx[port]["tlast"].value):
                        self.rx_last[port].append(self.cycle)
                if self.measuring and valid:
                    self.offered[port] += 1
                    if not ready:
                        self.backpressure[port] += 1

    # pass-through

    def _pt_beat(self, port, signals):
        keep = int(signals["tkeep"].value)
        count = bin(keep).count("1")
        data = int(signals["tdata"].value).to_bytes(64, "little")[:count]
        user = int(signals["tuser"].value)
        current = self.pt_current[port]
        if current and current[0][1] != user:
            self.error(f"pt{port}: tuser changes inside a frame ({current[0][1]:#x} to {user:#x})")
        current.append((data, user))
        if int(signals["tlast"].value):
            frame = b"".join(part for part, _ in current)
            self.pt_current[port] = []
            self._pt_frame(port, frame, current[0][1])

    def _order_class(self, data, reason):
        if reason in PARSER_REASONS:
            return "bypass"
        result = parse_frame(data, False, self.model.cfg, 0)
        return key_tuple(result.desc["key"]) if result.kind == "tcp" else "bypass"

    def _pt_frame(self, port, data, word):
        user = L.pt_user_t.unpack(word)
        self.pt_frames += 1
        order_class = self._order_class(data, user["reason"])
        queue = self.expected_pt[port].get(order_class)
        if not queue:
            self.error(f"pt{port}: unexpected frame of {len(data)} bytes, reason "
                       f"{user['reason']}, class {order_class}")
            return
        outcome, item = queue.popleft()
        if item.conversation is not None:
            item.conversation.outstanding[port] -= 1
        where = f"pt{port} {item}"
        if data != outcome.data:
            self.error(f"{where}: bytes differ from the frame sent")
        if user["reason"] != outcome.reason:
            self.error(f"{where}: reason expected {outcome.reason}, seen {user['reason']}")
        flow_id = (user["flow_id"]["gen"] << 22) | user["flow_id"]["handle"]
        if user["flow_valid"] != outcome.flow_valid:
            self.error(f"{where}: flow_valid expected {outcome.flow_valid}, seen "
                       f"{user['flow_valid']}")
        elif outcome.flow is None:
            if flow_id or user["dir"]:
                self.error(f"{where}: flow_id {flow_id:#x} dir {user['dir']} without a flow")
        else:
            if user["dir"] != outcome.dir:
                self.error(f"{where}: dir expected {outcome.dir}, seen {user['dir']}")
            self._bind(outcome.flow, flow_id, where)

    def _bind(self, flow, flow_id, where):
        known = self.binding.get(flow.number)
        if known is None:
            other = self.bound.get(flow_id)
            if other is not None:
                self.error(f"{where}: flow_id {flow_id:#x} already names {other}")
            self.binding[flow.number] = flow_id
            self.bound[flow_id] = flow
        elif known != flow_id:
            self.error(f"{where}: flow_id {flow_id:#x}, earlier frames of {flow} had {known:#x}")

    # scanner hooks

    def _on_data(self, lane, key, beat, offset, count):
        self.first_data.setdefault((lane, key, offset), beat.cycle)

    def _mode_at(self, cycle):
        modes = {self.scan_mode}
        for when, before in self.mode_changes:
            if cycle - when < 64:
                modes.add(before)
        return modes

    def _mode_flips(self):
        """Cycles at which SCAN.MODE changed, each taken when its write completed."""
        flips = []
        for position, (when, before) in enumerate(self.mode_changes):
            after = (self.mode_changes[position + 1][1] if position + 1 < len(self.mode_changes)
                     else self.scan_mode)
            if before[0] != after[0]:
                flips.append(when)
        return flips

    def _on_burst(self, burst):
        # replay length and fresh contexts follow the mode history of each direction
        key = burst.key
        state = self.replay_state.setdefault(key, {"mode": None, "count": 0, "flips": 0})
        modes = self._mode_at(burst.start)
        mode = burst.mode
        allowed_modes = {"replay" if m[0] else "context" for m in modes}
        if mode not in allowed_modes:
            self.error(f"lane {burst.lane} flow {key[0]:#x} dir {key[1]}: {mode} burst while "
                       f"SCAN.MODE gives {sorted(allowed_modes)}")

        # a change of SCAN.MODE takes effect at the direction's next burst, also when the
        # direction had no burst in the other mode, and a burst that starts within 64 cycles
        # of the write may still have been decided under the old mode
        flips = [when for when in self._mode_flips() if when <= burst.start]
        pending = flips[state["flips"]:]
        definite = possible = False
        if state["mode"] is not None and state["mode"] == mode and pending:
            definite = any(when <= burst.start - 64 for when in pending)
            possible = not definite
        applied = True

        first = burst.beats[0] if burst.beats else None
        if first is not None and first.user["gap"]:
            state["count"] = 0
        if mode == "context":
            fresh = burst.header.user["fresh"]
            if (state["mode"] == "replay" or definite) and not fresh:
                self.error(f"flow {key[0]:#x} dir {key[1]}: first context burst after a change "
                           f"of SCAN.MODE is not fresh")
            applied = fresh or not possible
            state["count"] = 0
        else:
            if state["mode"] == "context" or definite:
                state["count"] = 0
            held = 0
            if burst.header is not None:
                held = bin(burst.header.keep).count("1")
            lengths = {m[1] for m in modes if m[0]}
            kept = {min(length, 64, state["count"]) for length in lengths}
            cleared = {0}
            allowed = kept | cleared if possible else kept
            if held not in allowed:
                self.error(f"flow {key[0]:#x} dir {key[1]}: replay of {held} bytes, expected "
                           f"{sorted(allowed)}")
            if possible:
                applied = held in cleared
                if applied:
                    state["count"] = 0
            for beat in burst.beats:
                if beat.user["gap"]:
                    state["count"] = 0
                state["count"] += bin(beat.keep).count("1")
        if applied:
            state["flips"] = len(flips)
        state["mode"] = mode

    # configuration

    async def write(self, address, value, expect_error=False):
        response = await self.csr.write(address, int(value).to_bytes(4, "little"))
        failed = int(response.resp) != 0
        if failed != expect_error:
            self.error(f"csr write {address:#06x} = {value:#x}: response {int(response.resp)}")

    async def read(self, address, expect_error=False):
        response = await self.csr.read(address, 4)
        if (int(response.resp) != 0) != expect_error:
            self.error(f"csr read {address:#06x}: response {int(response.resp)}")
        return int.from_bytes(response.data, "little")

    async def write_key(self, offset, value, words):
        for word in range(words):
            await self.write(offset + 4 * word, (value >> (32 * word)) & 0xFFFFFFFF)

    async def bring_up(self, table_log2=10, handles=4096, pool=4096, nodes=4096, seg_log2=10,
                       midstream=0, replay=0, replay_length=64, tick_cycles=384000,
                       timeouts=None, sweep_interval=0, wait=True, hash_keys=None,
                       table=False):
        rng = self.rng
        await self.write(TABLE_SIZE, table_log2)
        await self.write(SEG_ARRAYS, seg_log2)
        await self.write(POOL_BLOCKS, pool)
        await self.write(HANDLE_COUNT, handles)
        await self.write(NODE_COUNT, nodes)
        address = REGION_BASE
        regions = {}
        for name, size in region_sizes(table_log2, seg_log2, pool, handles, nodes).items():
            offset = REGION_OFFSETS[name]
            await self.write(offset, address & 0xFFFFF000)
            await self.write(offset + 4, address >> 32)
            regions[name] = (address, size)
            address += (size + 0xFFFF) & ~0xFFFF
        self.shadow.configure(regions, {"block": pool, "node": nodes, "array": 1 << seg_log2})
        digest_key = rng.getrandbits(L.DIGEST_KEY_W)
        if hash_keys is None:
            hash_keys = tuple(rng.getrandbits(L.HASH_KEY_W) for _ in range(3))
        self.hash_keys = tuple(hash_keys)
        for offset, value in zip((HASH_KEY1, HASH_KEY2, INDEX_KEY), self.hash_keys):
            await self.write_key(offset, value, 6)
        await self.write_key(DIGEST_KEY, digest_key, 12)
        await self.write(TICK_CYCLES, tick_cycles)
        timeouts = timeouts or {}
        for offset, name in ((IDLE_TIMEOUT, "idle_timeout"),
                             (HALF_OPEN_TIMEOUT, "half_open_timeout"),
                             (CLOSE_TIMEOUT, "close_timeout")):
            if name in timeouts:
                await self.write(offset, timeouts[name])
        # the sweep's own reads would keep quiesce() from ever seeing the memory idle
        await self.write(SWEEP_INTERVAL, sweep_interval)
        await self.set_scan(replay, replay_length)
        self.model.configure(digest_key=digest_key, handle_count=handles,
                             midstream_pickup=midstream, pool_blocks=pool, node_count=nodes,
                             seg_arrays=1 << seg_log2, **timeouts)
        if table:
            self.model.configure(hash_keys=self.hash_keys, bucket_log2=table_log2)
        self.tick_cycles = max(tick_cycles, 1)
        await self.write(CTRL, 1 | (midstream << 1))
        if wait:
            await self.wait_ready()

    async def wait_ready(self, limit=40000):
        start = self.cycle
        while True:
            status = await self.read(STATUS)
            if status & STATUS_READY:
                break
            if self.cycle - start > limit:
                self.error(f"STATUS.READY not set {limit} cycles after enable "
                           f"(STATUS {status:#x})")
                return
        self.ready_cycles = self.cycle - start

    async def set_scan(self, replay, replay_length=64):
        before = self.scan_mode
        await self.write(SCAN, (replay & 1) | (replay_length << 8))
        self.scan_mode = (replay, replay_length)
        for lane in self.lanes:
            lane.replay_bytes = min(replay_length, 64)
        if before != self.scan_mode:
            self.mode_changes.append((self.cycle, before))

    async def set_quota(self, blocks):
        await self.write(DIR_QUOTA, blocks)
        self.model.configure(dir_quota_blocks=blocks)

    async def set_policy(self, index, address, length, last_wins, ipv6=False):
        """One overlap-policy entry for a destination prefix, written in the safe order."""
        entry = POLICY_TABLE + 32 * index
        value = int(ipaddress.ip_address(address))
        await self.write(entry + 0x10, 0)
        for word in range(4):
            await self.write(entry + 4 * word, (value >> (32 * word)) & 0xFFFFFFFF)
        control = length | (int(last_wins) << 8) | (int(ipv6) << 30) | (1 << 31)
        await self.write(entry + 0x10, control)
        table = self.model.cfg["policy_table"]
        table[index] = {"valid": 1, "is_ipv6": int(ipv6), "prefix": value,
                        "prefix_len": length, "policy": int(last_wins)}

    async def set_policy_default(self, last_wins):
        await self.write(POLICY_DEFAULT, int(last_wins))
        self.model.configure(default_policy=int(last_wins))

    async def set_midstream(self, on):
        await self.quiesce()
        await self.write(CTRL, 1 | (int(on) << 1))
        self.model.configure(midstream_pickup=int(on))

    # traffic

    def now(self):
        return self.cycle // self.tick_cycles

    def send(self, item, now=None):
        outcome = self.model.receive(item.port, item.data, item.mac_error,
                                     self.now() if now is None else now)
        item.outcome = outcome
        item.index = self.sent_per_port[item.port]
        self.sent_per_port[item.port] += 1
        self.items.append(item)
        self.pcap.append(item.data)
        if not outcome.dropped:
            self.expected_pt[item.port][outcome.order_class].append((outcome, item))
            if item.conversation is not None:
                item.conversation.outstanding[item.port] += 1
        self.sources[item.port].send_nowait(AxiStreamFrame(item.data, tuser=int(item.mac_error)))
        return outcome

    def ready_to_send(self, item, depth):
        if self.sources[item.port].queue_occupancy_frames >= depth:
            return False
        conversation = item.conversation
        if conversation is None:
            return True
        return all(count == 0 for port, count in conversation.outstanding.items()
                   if port != item.port)

    async def run(self, scripts, depth=4, limit=400000):
        """Sends the scripts interleaved, holding a frame while its flow has frames in flight
        on the other port, so that the model sees the processing order."""
        queues = [deque(script) for script in scripts if script]
        start = self.cycle
        while queues:
            sent_ports = set()
            for queue in self.rng.sample(queues, len(queues)):
                item = queue[0]
                if item.port in sent_ports or not self.ready_to_send(item, depth):
                    continue
                self.send(item)
                sent_ports.add(item.port)
                queue.popleft()
                if len(sent_ports) == 2:
                    break
            queues = [queue for queue in queues if queue]
            if self.cycle - start > limit:
                self.error(f"traffic stuck: {sum(len(q) for q in queues)} frames not sent")
                return
            await RisingEdge(self.dut.clk)

    async def wait_verdicts(self, limit):
        """True once every frame sent has left on pass-through, False after limit cycles."""
        start = self.cycle
        while self.pending_pt() or any(source.queue_occupancy_frames or source.active
                                       for source in self.sources):
            if self.cycle - start > limit:
                return False
            await RisingEdge(self.dut.clk)
        return True

    def pending_pt(self):
        return sum(len(queue) for port in (0, 1) for queue in self.expected_pt[port].values())

    def dram_activity(self):
        return sum(dram.ar_count + dram.aw_count for dram in self.drams)

    async def quiesce(self, quiet=400, limit=200000):
        start = self.cycle
        last_activity = self.cycle
        seen = None
        while True:
            await RisingEdge(self.dut.clk)
            activity = (self.pt_frames, sum(lane.beats for lane in self.lanes),
                        sum(lane.returns for lane in self.lanes),
                        self.dram_activity() if self.dram_quiet else 0)
            if activity != seen:
                seen = activity
                last_activity = self.cycle
            busy = (self.pending_pt() or any(source.queue_occupancy_frames or source.active
                                             for source in self.sources)
                    or not all(lane.idle() for lane in self.lanes))
            if not busy and self.cycle - last_activity >= quiet:
                return True
            if self.cycle - start > limit:
                self.error(f"no quiescence after {limit} cycles: {self.pending_pt()} frames "
                           f"owed on pass-through, lanes idle "
                           f"{[lane.idle() for lane in self.lanes]}")
                self.report_pending()
                return False

    def report_pending(self):
        for port in (0, 1):
            for queue in self.expected_pt[port].values():
                for outcome, item in list(queue)[:3]:
                    self.error(f"pt{port}: still owed {item} (expected reason {outcome.reason})")

    # checks

    def check_streams(self):
        model = self.model
        matched = set()
        for flow, index, stream in model.streams():
            flow_id = self.binding.get(flow.number)
            label = f"{flow} dir {index}"
            if flow_id is None:
                if stream.runs:
                    self.error(f"{label}: has a stream but never appeared on pass-through")
                continue
            key = (flow_id, index)
            label = f"{label} (flow_id {flow_id:#x})"
            seen = self.lanes[stream.lane].streams.get(key)
            other = self.lanes[stream.lane ^ 1].streams.get(key)
            if other is not None:
                self.error(f"{label}: beats on lane {stream.lane ^ 1}, its lane is {stream.lane}")
                matched.add((stream.lane ^ 1, key))
            if seen is None:
                if stream.runs or stream.ended:
                    self.error(f"{label}: nothing on lane {stream.lane}, expected "
                               f"{stream.summary()}")
                continue
            matched.add((stream.lane, key))
            runs = observed_runs(seen.runs)
            difference = compare_runs(stream.runs, runs)
            if difference:
                self.error(f"{label}: {difference}")
            if seen.closed != stream.end:
                text = f"{label}: stream end expected {stream.end}, seen {seen.closed}"
                if seen.closed is None and stream.cause in KNOWN_CAUSES:
                    self.known_error(KNOWN_CAUSES[stream.cause], text)
                else:
                    self.error(text)
            elif stream.ended and seen.end is not None and seen.end != stream.end_offset:
                self.error(f"{label}: stream ends at {seen.end}, expected {stream.end_offset}")
            accepted = self.accepted_ranges(flow, index)
            buffered = [(segment.start, segment.end)
                        for segment in flow.sides[index].array.segments]
            for problem in check_delivery(accepted, runs, stream.ended,
                                          self.features.out_of_order_buffer, buffered):
                self.error(f"{label}: {problem}")
        for lane in self.lanes:
            for key, seen in lane.streams.items():
                if (lane.lane, key) not in matched:
                    self.error(f"lane {lane.lane}: stream of flow_id {key[0]:#x} dir {key[1]} "
                               f"that the model does not deliver ({len(seen.runs)} runs)")
        for lane in self.lanes:
            for text in lane.errors:
                self.error(text)
            lane.errors = []
        for dram in self.drams:
            for text in dram.errors:
                self.error(text)
            dram.errors = []
        for text in self.shadow.errors:
            self.error(text)
        self.shadow.errors = []

    def check_arrays(self):
        """Segments of the arrays whose DRAM copy is current, walked to their blocks and
        compared with the model's segments, their placement and their bytes."""
        if not self.features.out_of_order_buffer:
            return
        arrays = defaultdict(list)
        for flow_id, index, start, length, listed, data in self.shadow.walk(self.memory):
            arrays[(flow_id, index)].append((start, length, listed, data))
        for (flow_id, index), entries in arrays.items():
            flow = self.bound.get(flow_id)
            label = f"segment array of flow_id {flow_id:#x} dir {index}"
            if flow is None:
                self.error(f"{label}: flow never seen on pass-through")
                continue
            held = {segment.start: segment for segment in flow.sides[index].array.segments}
            offsets = [flow.offset_of(index, start) for start, _, _, _ in entries]
            if sorted(offsets) != sorted(held):
                self.error(f"{label}: segments at offsets {offsets} in DRAM, the model holds "
                           f"{sorted(held)}")
            for offset, (start, length, listed, data) in zip(offsets, entries):
                segment = held.get(offset)
                if segment is None:
                    continue
                where = f"{label}: segment at offset {offset}"
                if length != len(segment.data):
                    self.error(f"{where}: {length} bytes, the model holds {len(segment.data)}")
                    continue
                placement = [[first, size] for _, first, size in listed]
                if placement != segment.blocks:
                    self.error(f"{where}: blocks placed {placement[:6]}..., the placement rules "
                               f"give {segment.blocks[:6]}...")
                leaves = self.shadow.leaf_counts.get((flow_id, index, start))
                if leaves != segment.leaves:
                    self.error(f"{where}: leaves of {leaves} entries, the packing rules give "
                               f"{segment.leaves}")
                if data != bytes(segment.data):
                    wrong = next(position for position, (a, b) in
                                 enumerate(zip(data, segment.data)) if a != b) \
                        if len(data) == len(segment.data) else min(len(data), len(segment.data))
                    self.error(f"{where}: block bytes differ from the payload from byte {wrong}")
        walked = sum(len(entries) for entries in arrays.values())
        if walked:
            cocotb.log.info(f"segment walk: {walked} segments of {len(arrays)} arrays in DRAM")
        self.walked += walked
        for text in self.shadow.errors:
            self.error(text)
        self.shadow.errors = []

    def accepted_ranges(self, flow, index):
        # without the store path a packet on the other lane is passed through undelivered
        accepted = ACCEPTED_REASONS if self.features.out_of_order_buffer else (L.REASON_NONE,)
        ranges = []
        for item in self.items:
            outcome = item.outcome
            if (outcome.flow is flow and outcome.dir == index
                    and outcome.reason in accepted and outcome.desc is not None
                    and outcome.desc["payload_len"]):
                offset = flow.offset_of(index, outcome.desc["seq"] + outcome.desc["flags"]["syn"])
                if offset >= 1 << 31:
                    continue
                ranges.append((offset, outcome.desc["payload_len"]))
        return ranges

    def check_archive(self):
        # streams cut by a reset must still match the model as far as they got
        for model, lane_streams, binding in self.archive:
            for flow, index, stream in model.streams():
                flow_id = binding.get(flow.number)
                if flow_id is None:
                    continue
                seen = lane_streams[stream.lane].get((flow_id, index))
                if seen is None:
                    continue
                for run in observed_runs(seen.runs):
                    for position in range(run.offset, run.end, 97):
                        if stream.byte_at(position) != run.data[position - run.offset]:
                            self.error(f"before reset, {flow} dir {index}: byte {position} "
                                       f"differs from the model")
                            break

    async def read_counter(self, name):
        index = STAT_INDEX[name]
        low = await self.read(STATS + 8 * index)
        high = await self.read(STATS + 8 * index + 4)
        return (high << 32) | low

    async def check_counters(self):
        await self.check_counter_values()
        if self.features.out_of_order_buffer:
            await self.check_gauges()

    async def check_counter_values(self):
        expected = self.model.expected_counters()
        for name, value in expected.items():
            seen = await self.read_counter(name)
            if seen != value:
                self.error(f"counter {name}: expected {value}, seen {seen}")
        hits = await self.read_counter("fcache_hits")
        misses = await self.read_counter("fcache_misses")
        if hits + misses != self.model.lookups:
            self.error(f"record cache hits {hits} + misses {misses} != {self.model.lookups} "
                       f"lookups")
        for name in ("axi_errors0", "axi_errors1", "event_overflows"):
            seen = await self.read_counter(name)
            if seen:
                self.error(f"counter {name}: {seen}")

    async def check_gauges(self):
        for name, value in self.model.expected_gauges().items():
            seen = await self.read_counter(name)
            if seen != value:
                self.error(f"gauge {name}: expected {value} at quiescence, seen {seen}")

    async def pop_events(self):
        events = []
        while True:
            pop = await self.read(EVENT_POP)
            if not pop >> 31:
                break
            seq = await self.read(EVENT_SEQ)
            flow = await self.read(EVENT_FLOW)
            info = await self.read(EVENT_INFO)
            events.append((info >> 27, flow, (info >> 26) & 1, seq, info & 0x3FFFFFF))
            if len(events) > 300:
                self.error("event queue does not empty")
                break
        return events

    async def check_events(self, popped=None):
        # a test that inspects events itself pops them first and passes them here
        seen = Counter(await self.pop_events() if popped is None else popped)
        expected = Counter()
        for event in self.model.events:
            flow_id = 0 if event.flow is None else self.binding.get(event.flow.number, -1)
            expected[(event.kind, flow_id, event.dir, event.seq, event.detail)] += 1
        self._queued_blocks(expected, seen)
        for event, count in (expected - seen).items():
            self.error(f"event missing: kind {event[0]} flow {event[1]:#x} dir {event[2]} "
                       f"seq {event[3]:#x} detail {event[4]:#x} (x{count})")
        for event, count in (seen - expected).items():
            self.error(f"event not expected: kind {event[0]} flow {event[1]:#x} dir {event[2]} "
                       f"seq {event[3]:#x} detail {event[4]:#x} (x{count})")

    def _queued_blocks(self, expected, seen):
        """A quota flush that counts more blocks than the model, with the same cause, is the
        known error queued_blocks where a case declares it. The model takes drains as
        instantaneous, so it leaves out the tail leaf of a drain still running at the flush."""
        if "queued_blocks" not in self.known:
            return
        missing = expected - seen
        extra = seen - expected
        for event in list(missing.elements()):
            if event[0] != L.EVENT_QUOTA_FLUSH:
                continue
            match = next((other for other in extra.elements() if other[:4] == event[:4]
                          and other[4] >> 24 == event[4] >> 24
                          and other[4] & 0xFFFFFF > event[4] & 0xFFFFFF), None)
            if match is None:
                continue
            extra[match] -= 1
            extra += Counter()
            expected[event] -= 1
            seen[match] -= 1
            self.known_error("queued_blocks", f"EVENT_QUOTA_FLUSH of flow {event[1]:#x} dir "
                             f"{event[2]} seq {event[3]:#x} carries {match[4] & 0xFFFFFF} "
                             f"blocks, the model gives {event[4] & 0xFFFFFF}")

    def check_tshark(self, conversations, limit=48):
        """tshark's follow-TCP as an independent view of each clean conversation."""
        chosen = [conversation for conversation in conversations if conversation.clean][:limit]
        if not chosen:
            return
        if shutil.which("tshark") is None:
            self.error("tshark is not installed, the follow-TCP check cannot run")
            return
        from scapy.utils import wrpcap
        from scapy.layers.l2 import Ether
        folder = cro_sim.BUILD / "sim" / "top_pcap"
        folder.mkdir(parents=True, exist_ok=True)
        path = folder / f"{self.name}_{self.seed}.pcap"
        wrpcap(str(path), [Ether(data) for data in self.pcap])
        wanted = {self.endpoint_pair(conversation): conversation for conversation in chosen}
        streams = parse_follow(run_tshark(path, stream_indices(self.pcap, wanted)))
        found = 0
        for (node0, node1), (data0, data1) in streams.items():
            conversation = wanted.get((node0, node1))
            if conversation is None:
                continue
            found += 1
            for index, data in ((0, data0), (1, data1)):
                delivered = self.delivered_bytes(conversation, index)
                if delivered is not None and delivered != data:
                    self.error(f"{conversation.name} dir {index}: scanner stream of "
                               f"{len(delivered)} bytes differs from tshark's {len(data)}")
        if found < len(wanted):
            self.error(f"tshark followed {found} of {len(wanted)} clean conversations")
        cocotb.log.info(f"tshark follow-TCP: {found} of {len(wanted)} clean conversations "
                        f"compared")

    def endpoint_pair(self, conversation):
        return tuple(f"{address}:{port}" for address, port in conversation.endpoints)

    def delivered_bytes(self, conversation, index):
        flow = getattr(conversation, "flow", None)
        if flow is None:
            for item in self.items:
                if item.conversation is conversation and item.outcome.flow is not None:
                    flow = conversation.flow = item.outcome.flow
                    break
        if flow is None:
            return None
        flow_id = self.binding.get(flow.number)
        stream = flow.sides[index].stream
        if flow_id is None or stream is None:
            return b""
        seen = self.lanes[stream.lane].streams.get((flow_id, index))
        if seen is None:
            return b""
        return b"".join(bytes(data) for _, data in seen.runs)

    async def settle(self):
        await self.quiesce(quiet=300)
        self.check_arrays()

    async def finish(self, conversations=(), counters=True, events=True):
        await self.quiesce()
        self.check_arrays()
        if self.features.out_of_order_buffer:
            cocotb.log.info(f"segments walked from DRAM to their blocks: {self.walked}, "
                            f"segment arrays checked at write-back: "
                            f"{self.shadow.counts['arrays_checked']}")
        if self.model.segment_cases:
            cases = ", ".join(f"{name} {count}" for name, count in
                              sorted(self.model.segment_cases.items()))
            cocotb.log.info(f"segment operations in the model: {cases}")
        self.check_streams()
        self.check_archive()
        if counters:
            await self.check_counters()
        if events:
            await self.check_events()
        if conversations:
            self.check_tshark(conversations)
        KNOWN.update(self.known)
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: " + "; ".join(self.errors[:8]))


def stream_indices(frames, wanted):
    """tshark numbers TCP streams in order of first appearance."""
    from scapy.layers.inet import TCP
    from scapy.layers.l2 import Ether
    numbers = {}
    chosen = []
    for data in frames:
        packet = Ether(data)
        if not packet.haslayer(TCP):
            continue
        network = packet[TCP].underlayer
        ends = tuple(sorted(((network.src, packet[TCP].sport), (network.dst, packet[TCP].dport))))
        if ends not in numbers:
            numbers[ends] = len(numbers)
            pair = (f"{network.src}:{packet[TCP].sport}", f"{network.dst}:{packet[TCP].dport}")
            if pair in wanted:
                chosen.append(numbers[ends])
    return chosen


def run_tshark(path, indices):
    if isinstance(indices, int):
        indices = range(indices)
    options = []
    for index in indices:
        options += ["-z", f"follow,tcp,raw,{index}"]
    result = subprocess.run(["tshark", "-r", str(path), "-q"] + options, capture_output=True,
                            text=True, timeout=300)
    return result.stdout


def parse_follow(text):
    streams = {}
    for block in text.split("=" * 67):
        lines = [line for line in block.splitlines() if line.strip()]
        nodes = [line.split(": ", 1)[1].strip() for line in lines if line.startswith("Node ")]
        if len(nodes) != 2:
            continue
        data = [bytearray(), bytearray()]
        for line in lines:
            if line.startswith(("Follow", "Filter", "Node")):
                continue
            side = 1 if line.startswith("\t") else 0
            data[side] += bytes.fromhex(line.strip())
        pair = tuple(normalize_node(node) for node in nodes)
        streams[pair] = (bytes(data[0]), bytes(data[1]))
    return streams


def normalize_node(text):
    address, _, port = text.rpartition(":")
    return f"{address.strip('[]')}:{port}"


def check_known(category):
    if category not in KNOWN:
        raise RuntimeError(f"the {category} check did not run, its case ended early")
    found = KNOWN[category]
    if found:
        raise AssertionError(f"{len(found)} errors, first: " + "; ".join(found[:8]))


def rerun_command(test):
    stimulus = os.environ.get("CRO_STIMULUS_SEED")
    seeds = f"CRO_SEED={os.environ.get('CRO_SEED', '12345')}"
    if stimulus is not None:
        seeds += f" CRO_STIMULUS_SEED={stimulus}"
    return (f"command: cd {cro_sim.REPO} && CRO_BUILD={cro_sim.BUILD} {seeds} python3 -m pytest "
            f"-q dv/tests/top/test_top.py::{test}")


def results_file(name):
    folder = Path(cro_sim.BUILD) / "results"
    folder.mkdir(parents=True, exist_ok=True)
    return folder / name
