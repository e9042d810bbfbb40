import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from cro_model import layout as L
from cro_model import parse_model as P
import parse_frames as F

CLOCK_PS = 2604
BEAT_BYTES = L.DATA_W // 8
REREAD_LATENCY = 2
REPORT_LIMIT = 12
PORT = int(os.environ.get("CRO_PARSE_PORT", "0"))

# a descriptor counts as waiting this many cycles after its frame's last beat
SEND_SLACK = 32
SEND_WAIT_LIMIT = 32
SEND_OVERTAKE_LIMIT = 4


class Packet:
    def __init__(self, index, data, mac_error, result, label):
        self.index = index
        self.data = data
        self.mac_error = mac_error
        self.result = result
        self.label = label
        self.verdict = None
        self.slot = None
        self.ready_cycle = 0
        self.flow = None

    def name(self):
        return f"#{self.index} {self.label} ({len(self.data)} bytes)"


class ParseBench:
    def __init__(self, dut, name, cfg=None):
        self.dut = dut
        self.name = name
        self.rng = random.Random(name)
        self.cfg = cfg or F.make_cfg()
        self.cycle = 0
        self.errors = []
        self.in_reset = False
        self.packets = []

        # handshake rates and verdict behaviour
        self.desc_rate = 1.0
        self.frag_rate = 1.0
        self.frag_pay_rate = 1.0
        self.cut_rate = 1.0
        self.store_rate = 1.0
        self.reread_rate = 0.0
        self.verdict_delay = (0, 0)
        self.verdict_shuffle = False
        self.verdict_hold = set()
        self.action_weights = (1, 3, 2)
        self.verdict_rate = 1.0

        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_rx"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_pt"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.source.log.setLevel("WARNING")
        self.sink.log.setLevel("WARNING")
        self.clear()

        self.backpressure_cycles = 0
        self.watch_tready = False
        self.tready_drops = 0
        self.accepted_beats = 0
        self.accepted_frames = 0
        self.pt_frames = 0
        self.pt_log = []
        self.counts = {"desc": 0, "frag": 0, "cut": 0, "store": 0, "reread": 0, "frag_pay": 0}

        # statistics, events and descriptor send progress
        self.accepted_bytes = 0
        self.stat_totals = [0] * P.STAT_COUNT
        self.events = []
        self.last_beats = []
        self.watch_sends = False
        self.send_wait = {"desc": 0, "frag": 0}
        self.send_wait_max = {"desc": 0, "frag": 0}
        self.overtakes = {"desc": 0, "frag": 0}
        self.overtakes_max = {"desc": 0, "frag": 0}

    def clear(self):
        self.desc_queue = deque()
        self.frag_queue = deque()
        self.frag_pay_queue = deque()
        self.frag_pay_beats = []
        self.bypass_queue = deque()
        self.pending = {}
        self.verdict_order = deque()
        self.expect = {"cut": deque(), "store": deque()}
        self.partial = {"cut": [], "store": []}
        self.rereads = deque()
        self.presented = None
        self.reread_slot = None

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    # stimulus

    async def send(self, data, mac_error=0, label=""):
        result = P.parse_frame(data, mac_error, self.cfg, PORT)
        packet = Packet(len(self.packets), bytes(data), mac_error, result, label)
        self.packets.append(packet)
        if result.kind == "tcp":
            self.desc_queue.append(packet)
            key = result.desc["key"]
            packet.flow = (key["is_ipv6"], key["addr_pair"], key["port_a"], key["port_b"])
        elif result.kind == "frag":
            self.frag_queue.append(packet)
            self.frag_pay_queue.append(packet)
            self.bypass_queue.append(packet)
        elif result.kind == "bypass":
            self.bypass_queue.append(packet)
        user = [0] * (len(data) - 1) + [mac_error]
        await self.source.send(AxiStreamFrame(bytes(data), tuser=user))
        return packet

    # verdict model

    def make_verdict(self, packet):
        rng = self.rng
        payload_len = packet.result.desc["payload_len"]
        action = rng.choices([L.ACTION_NONE, L.ACTION_CUT, L.ACTION_STORE],
                             self.action_weights)[0]
        verdict = L.verdict_t.zero()
        verdict.update(slot=packet.slot, flow_valid=int(rng.random() < 0.9),
                       flow_id={"gen": rng.getrandbits(10), "handle": rng.getrandbits(22)},
                       dir=rng.getrandbits(1), action=action, lane=rng.getrandbits(1),
                       offset=rng.getrandbits(32), plan=rng.getrandbits(8))
        verdict["reason"] = L.REASON_NONE if rng.random() < 0.8 else rng.choice(
            [L.REASON_NO_FLOW, L.REASON_OUT_OF_WINDOW, L.REASON_PAWS, L.REASON_OLD_DATA,
             L.REASON_FLOW_RESET, L.REASON_TABLE_FULL])
        if action != L.ACTION_NONE:
            trim = 0 if rng.random() < 0.6 else rng.randint(0, payload_len)
            rest = payload_len - trim
            length = rest if rng.random() < 0.7 else rng.randint(0, rest)
            verdict.update(trim=trim, length=length, end_of_stream=int(rng.random() < 0.15),
                           abort=int(rng.random() < 0.05))
        return verdict

    def choose_verdict(self):
        candidates = []
        oldest = {}
        for slot, packet in self.pending.items():
            if packet.flow not in oldest or packet.index < oldest[packet.flow].index:
                oldest[packet.flow] = packet
        for packet in oldest.values():
            if packet.ready_cycle <= self.cycle and packet.index not in self.verdict_hold:
                candidates.append(packet)
        if not candidates:
            return None
        if self.verdict_shuffle:
            return self.rng.choice(candidates)
        return min(candidates, key=lambda packet: packet.index)

    # per-cycle port driver and monitor

    async def port_loop(self):
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                self.drive_idle()
            else:
                dut.desc_ready.value = int(rng.random() < self.desc_rate)
                dut.frag_ready.value = int(rng.random() < self.frag_rate)
                dut.frag_pay_ready.value = int(rng.random() < self.frag_pay_rate)
                dut.cut_ready.value = int(rng.random() < self.cut_rate)
                dut.store_ready.value = int(rng.random() < self.store_rate)
                if self.presented is None and rng.random() < self.verdict_rate:
                    packet = self.choose_verdict()
                    if packet is not None:
                        packet.verdict = self.make_verdict(packet)
                        self.presented = packet
                if self.presented is not None:
                    dut.verdict_valid.value = 1
                    dut.verdict.value = L.verdict_t.pack(self.presented.verdict)
                else:
                    dut.verdict_valid.value = 0
                if self.reread_slot is None and rng.random() < self.reread_rate:
                    slots = [slot for slot in self.pending
                             if self.presented is None or slot != self.presented.slot]
                    if slots:
                        self.reread_slot = rng.choice(slots)
                dut.reread_valid.value = int(self.reread_slot is not None)
                dut.reread_slot.value = self.reread_slot or 0
            await ReadOnly()
            if self.in_reset:
                self.check_reset_outputs()
            else:
                self.sample()

    def drive_idle(self):
        dut = self.dut
        for signal in ("desc_ready", "frag_ready", "frag_pay_ready", "cut_ready", "store_ready",
                       "verdict_valid", "reread_valid"):
            getattr(dut, signal).value = 0
        dut.verdict.value = 0
        dut.reread_slot.value = 0

    def check_reset_outputs(self):
        dut = self.dut
        if self.reset_cycles > 0:
            for signal in ("s_rx_tready", "desc_valid", "frag_valid", "frag_pay_valid",
                           "cut_valid", "store_valid", "m_pt_tvalid", "reread_rsp_valid"):
                if int(getattr(dut, signal).value):
                    self.fail(f"{signal} high during reset")
        self.reset_cycles += 1

    def sample(self):
        dut = self.dut

        # ingress accounting
        tvalid = int(dut.s_rx_tvalid.value)
        tready = int(dut.s_rx_tready.value)
        if tvalid and tready:
            self.accepted_beats += 1
            self.accepted_bytes += bin(int(dut.s_rx_tkeep.value)).count("1")
            if int(dut.s_rx_tlast.value):
                self.accepted_frames += 1
                self.last_beats.append(self.cycle)
        if tvalid and not tready:
            # a pause with cfg.enable low is not counted as backpressure
            if self.cfg["enable"]:
                self.backpressure_cycles += 1
            if self.watch_tready:
                self.tready_drops += 1

        self.sample_stats()
        if self.watch_sends:
            self.track_sends()

        if int(dut.desc_valid.value) and int(dut.desc_ready.value):
            self.take_desc(L.desc_t.unpack(int(dut.desc.value)))
        if int(dut.frag_valid.value) and int(dut.frag_ready.value):
            self.take_frag(L.desc_t.unpack(int(dut.frag_desc.value)))
        if int(dut.verdict_valid.value) and int(dut.verdict_ready.value):
            self.take_verdict()
        if int(dut.frag_pay_valid.value) and int(dut.frag_pay_ready.value):
            self.take_frag_payload()
        for name in ("cut", "store"):
            valid = int(getattr(dut, f"{name}_valid").value)
            if valid and int(getattr(dut, f"{name}_ready").value):
                self.take_payload(name)

        # slot re-reads
        if self.rereads and self.rereads[0][0] == self.cycle:
            _, slot, expected = self.rereads.popleft()
            self.counts["reread"] += 1
            if not int(dut.reread_rsp_valid.value):
                self.fail(f"no re-read response for slot {slot} {REREAD_LATENCY} cycles after "
                          "the request")
            else:
                seen = L.desc_t.unpack(int(dut.reread_rsp_desc.value))
                if seen != expected:
                    self.fail(f"re-read of slot {slot} returned another descriptor")
        elif int(dut.reread_rsp_valid.value):
            self.fail("re-read response with no request due")
        if self.reread_slot is not None and int(dut.reread_ready.value):
            packet = self.pending.get(self.reread_slot)
            if packet is not None:
                self.rereads.append((self.cycle + REREAD_LATENCY, self.reread_slot,
                                     packet.seen_desc))
            self.reread_slot = None

    def sample_stats(self):
        dut = self.dut
        inc = int(dut.stat_inc.value)
        if inc:
            amounts = int(dut.stat_amount.value)
            for index in range(P.STAT_COUNT):
                if not (inc >> index) & 1:
                    continue
                amount = (amounts >> (16 * index)) & 0xFFFF
                if index != P.STAT_BYTES and amount != 1:
                    self.fail(f"stat_inc[{index}] with amount {amount}")
                self.stat_totals[index] += amount
        if int(dut.event_valid.value):
            self.events.append((self.cycle, L.event_t.unpack(int(dut.event_data.value))))

    # cycles and sends of the other kind that pass a due descriptor whose port is ready
    def track_sends(self):
        dut = self.dut
        sent = {}
        waiting = {}
        for name, queue in (("desc", self.desc_queue), ("frag", self.frag_queue)):
            ready = int(getattr(dut, f"{name}_ready").value)
            sent[name] = ready and int(getattr(dut, f"{name}_valid").value)
            due = False
            if queue and queue[0].index < len(self.last_beats):
                due = self.cycle >= self.last_beats[queue[0].index] + SEND_SLACK
            waiting[name] = ready and due and not sent[name]
        for name, other in (("desc", "frag"), ("frag", "desc")):
            if sent[name]:
                self.send_wait[name] = 0
                self.overtakes[name] = 0
            elif waiting[name]:
                self.send_wait[name] += 1
                self.overtakes[name] += int(bool(sent[other]))
            self.send_wait_max[name] = max(self.send_wait_max[name], self.send_wait[name])
            self.overtakes_max[name] = max(self.overtakes_max[name], self.overtakes[name])

    async def check_statistics(self):
        for _ in range(30):
            await RisingEdge(self.dut.clk)
        expected = [0] * P.STAT_COUNT
        expected[P.STAT_FRAMES] = self.accepted_frames
        expected[P.STAT_BYTES] = self.accepted_bytes
        expected[P.STAT_BACKPRESSURE] = self.backpressure_cycles
        events = []
        for packet in self.packets:
            index = P.reason_stat(packet.result)
            if index is not None:
                expected[index] += 1
            if packet.result.kind == "drop":
                events.append((packet, P.oversize_event(len(packet.data), PORT)))
        if self.accepted_frames != len(self.packets):
            self.fail(f"{self.accepted_frames} frames accepted of {len(self.packets)} sent")
        for index, (wanted, seen) in enumerate(zip(expected, self.stat_totals)):
            if wanted != seen:
                self.fail(f"stat index {index}: total {seen}, expected {wanted}")
        if len(self.events) != len(events):
            self.fail(f"{len(self.events)} events, expected {len(events)} for oversize frames")
        for (cycle, seen), (packet, wanted) in zip(self.events, events):
            if seen != wanted:
                self.fail(f"event at cycle {cycle} for {packet.name()}: seen "
                          f"{P.format_value(seen)}, expected {P.format_value(wanted)}")

    def take_desc(self, seen):
        if not self.desc_queue:
            self.fail(f"unexpected descriptor for slot {seen['slot']}")
            return
        packet = self.desc_queue.popleft()
        self.counts["desc"] += 1
        errors = P.desc_mismatches(packet.result.desc, seen, packet.result.unchecked)
        if errors:
            self.fail(f"descriptor of {packet.name()}:\n  " + "\n  ".join(errors))
        if seen["slot"] in self.pending:
            self.fail(f"slot {seen['slot']} issued twice")
        packet.slot = seen["slot"]
        packet.seen_desc = seen
        low, high = self.verdict_delay
        packet.ready_cycle = self.cycle + self.rng.randint(low, high)
        self.pending[packet.slot] = packet

    def take_frag(self, seen):
        if not self.frag_queue:
            self.fail("unexpected fragment descriptor")
            return
        packet = self.frag_queue.popleft()
        self.counts["frag"] += 1
        errors = P.desc_mismatches(packet.result.desc, seen, packet.result.unchecked)
        if errors:
            self.fail(f"fragment descriptor of {packet.name()}:\n  " + "\n  ".join(errors))
        packet.frag_slot = seen["slot"]
        if getattr(packet, "pay_plan", None) is not None and packet.pay_plan != seen["slot"]:
            self.fail(f"fragment payload of {packet.name()} names slot {packet.pay_plan}, its "
                      f"descriptor slot {seen['slot']}")

    # fragment payload: the ip packet from its first header byte, naming its slot in plan
    def take_frag_payload(self):
        dut = self.dut
        data = int(dut.frag_pay_data.value).to_bytes(BEAT_BYTES, "little")
        keep = int(dut.frag_pay_keep.value)
        count = bin(keep).count("1")
        if keep != (1 << count) - 1:
            self.fail(f"fragment payload keep {keep:#x} not packed from byte 0")
        meta = L.pay_meta_t.unpack(int(dut.frag_pay_meta.value))
        self.frag_pay_beats.append((data[:count], meta))
        if not int(dut.frag_pay_last.value):
            return
        beats = self.frag_pay_beats
        self.frag_pay_beats = []
        if not self.frag_pay_queue:
            self.fail(f"unexpected fragment payload of {len(beats)} beats")
            return
        packet = self.frag_pay_queue.popleft()
        self.counts["frag_pay"] += 1
        seen_bytes = b"".join(beat[0] for beat in beats)
        if seen_bytes != packet.result.payload:
            self.fail(f"fragment payload of {packet.name()}: {len(seen_bytes)} bytes seen, "
                      f"{len(packet.result.payload)} expected or contents differ")
        plan = beats[0][1]["plan"]
        for _, meta in beats:
            wanted = dict(packet.result.frag_meta, plan=plan)
            if meta != wanted:
                self.fail(f"fragment payload meta of {packet.name()}: seen "
                          f"{P.format_value(meta)}, expected {P.format_value(wanted)}")
                break
        packet.pay_plan = plan
        if getattr(packet, "frag_slot", None) is not None and packet.frag_slot != plan:
            self.fail(f"fragment payload of {packet.name()} names slot {plan}, its descriptor "
                      f"slot {packet.frag_slot}")

    def take_verdict(self):
        packet = self.presented
        self.presented = None
        del self.pending[packet.slot]
        self.verdict_order.append(packet)
        destination, beats, meta = P.readout(packet.result, packet.verdict)
        if destination is not None and beats:
            self.expect[destination].append((packet, beats, meta))

    def take_payload(self, name):
        dut = self.dut
        data = int(getattr(dut, f"{name}_data").value).to_bytes(BEAT_BYTES, "little")
        keep = int(getattr(dut, f"{name}_keep").value)
        last = int(getattr(dut, f"{name}_last").value)
        meta = L.pay_meta_t.unpack(int(getattr(dut, f"{name}_meta").value))
        count = bin(keep).count("1")
        if keep != (1 << count) - 1:
            self.fail(f"{name} keep {keep:#x} not packed from byte 0")
        self.partial[name].append((data[:count], last, meta))
        if not last:
            return
        beats = self.partial[name]
        self.partial[name] = []
        if not self.expect[name]:
            self.fail(f"unexpected {name} payload of {len(beats)} beats")
            return
        packet, expected_beats, expected_meta = self.expect[name].popleft()
        self.counts[name] += 1
        problems = []
        if [beat[0] for beat in beats] != [beat[0] for beat in expected_beats]:
            seen_bytes = b"".join(beat[0] for beat in beats)
            wanted = b"".join(beat[0] for beat in expected_beats)
            problems.append(f"payload bytes differ (seen {len(seen_bytes)} in {len(beats)} beats, "
                            f"expected {len(wanted)} in {len(expected_beats)} beats)")
        for _, _, seen_meta in beats:
            if seen_meta != expected_meta:
                problems.append(f"meta seen {P.format_value(seen_meta)}, "
                                f"expected {P.format_value(expected_meta)}")
                break
        if problems:
            self.fail(f"{name} payload of {packet.name()} with verdict "
                      f"{P.format_value(packet.verdict)}:\n  " + "\n  ".join(problems))

    async def pt_loop(self):
        while True:
            frame = await self.sink.recv()
            if self.in_reset:
                continue
            self.check_pt(frame)

    def check_pt(self, frame):
        data = bytes(frame.tdata)
        users = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser] * len(data)
        self.pt_frames += 1
        candidates = []
        if self.bypass_queue:
            candidates.append(self.bypass_queue[0])
        if self.verdict_order:
            candidates.append(self.verdict_order[0])
        for packet in candidates:
            if packet.data == data:
                if self.verdict_order and packet is self.verdict_order[0]:
                    self.verdict_order.popleft()
                    expected = P.pt_user(packet.result, packet.verdict)
                else:
                    self.bypass_queue.popleft()
                    expected = P.pt_user(packet.result)
                self.pt_log.append((self.cycle, packet.index))
                self.check_user(packet, users, expected)
                return
        heads = ", ".join(packet.name() for packet in candidates) or "nothing"
        match = next((packet.name() for packet in self.packets if packet.data == data), "none")
        self.fail(f"pass-through frame of {len(data)} bytes (matches {match}) where {heads} "
                  "was due")

    def check_user(self, packet, users, expected):
        for value in set(users):
            seen = L.pt_user_t.unpack(value)
            for field, wanted in expected.items():
                if wanted is not None and seen[field] != wanted:
                    self.fail(f"pass-through tuser of {packet.name()}: {field} seen "
                              f"{P.format_value(seen[field])}, expected "
                              f"{P.format_value(wanted)}")

    # control

    async def start(self):
        dut = self.dut
        dut.cfg.value = L.cfg_t.pack(self.cfg)
        self.drive_idle()
        self.in_reset = True
        self.reset_cycles = 0

        # reset is driven before the first clock edge so no checker sees random state
        dut.clk.value = 0
        dut.rst_n.value = 0
        await Timer(CLOCK_PS, unit="ps")
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        cocotb.start_soon(self.port_loop())
        cocotb.start_soon(self.pt_loop())
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False

    def set_cfg(self, cfg):
        self.cfg = cfg
        self.dut.cfg.value = L.cfg_t.pack(cfg)

    async def reset(self, length, first_frame=None):
        dut = self.dut
        self.in_reset = True
        self.reset_cycles = 0
        dut.rst_n.value = 0
        for _ in range(length):
            await RisingEdge(dut.clk)
        self.clear()
        self.source.clear()
        self.sink.clear()
        if first_frame is not None:
            await self.send(first_frame, label="first after reset")

        # released mid-cycle so the queued frame is on the bus in the first cycle out of reset
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False

    def outstanding(self):
        return (len(self.desc_queue) + len(self.frag_queue) + len(self.frag_pay_queue)
                + len(self.bypass_queue)
                + len(self.pending) + len(self.verdict_order) + len(self.expect["cut"])
                + len(self.expect["store"]) + len(self.rereads))

    async def wait_idle(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.source.empty() and not self.source.active and not self.outstanding():
                for _ in range(10):
                    await RisingEdge(self.dut.clk)
                return
        self.fail(f"traffic did not drain: {len(self.desc_queue)} descriptors, "
                  f"{len(self.frag_queue)} fragment descriptors, {len(self.bypass_queue)} bypass "
                  f"and {len(self.verdict_order)} verdict pass-through frames, "
                  f"{len(self.pending)} verdicts, {len(self.expect['cut'])} cut and "
                  f"{len(self.expect['store'])} store payloads outstanding"
                  + (f"; next bypass {self.bypass_queue[0].name()}" if self.bypass_queue else "")
                  + (f"; next descriptor {self.desc_queue[0].name()}" if self.desc_queue else ""))

    def finish(self):
        self.dut._log.info("%s: %d frames sent, %d passed through, %s checked, %d backpressure "
                           "cycles, longest send waits %s, %d errors", self.name,
                           len(self.packets), self.pt_frames, self.counts,
                           self.backpressure_cycles, self.send_wait_max, len(self.errors))
        path = Path(os.environ.get("CRO_BUILD", ".")) / f"parse_{self.name}_failures.txt"
        path.unlink(missing_ok=True)
        if self.errors:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text("\n\n".join(self.errors) + "\n")
        assert not self.errors, (f"{len(self.errors)} errors, first ones:\n"
                                 + "\n\n".join(self.errors[:REPORT_LIMIT]))


def header_variants(rng):
    frames = []
    payload = bytes(rng.randbytes(37))

    # tags, families and ip options
    for tags in ((), ("q",), ("ad",), ("q", "q"), ("ad", "q"), ("q", "ad")):
        frames.append((f"ipv4 tags {tags}", F.frame(tags=tags, payload=payload)))
        frames.append((f"ipv6 tags {tags}", F.frame(ipv6=True, tags=tags, payload=payload)))
    frames.append(("ipv4 options", F.frame(ip_options=[F.IPOption(b"\x94\x04\x00\x00")],
                                           payload=payload)))
    frames.append(("ipv4 40 bytes of options",
                   F.frame(ip_options=[F.IPOption(b"\x01" * 39 + b"\x00")], payload=payload,
                           tags=("q", "q"))))

    # ipv6 extension chains in legal orders
    hop = F.IPv6ExtHdrHopByHop
    dest = F.IPv6ExtHdrDestOpt
    route = F.IPv6ExtHdrRouting
    fragment = F.IPv6ExtHdrFragment
    chains = {
        "hop": [hop()],
        "routing": [route(addresses=["2001:db8::99"], segleft=0)],
        "dest": [dest()],
        "hop dest routing": [hop(), dest(), route(segleft=0)],
        "hop dest routing dest": [hop(), dest(), route(segleft=0), dest()],
        "atomic fragment": [fragment(offset=0, m=0, id=0x777)],
        "hop routing atomic fragment dest": [hop(), route(segleft=0),
                                             fragment(offset=0, m=0, id=9), dest()],
        "long dest options": [dest(options=[F.PadN(optdata=b"\x00" * 100)])],
    }
    for label, chain in chains.items():
        frames.append((f"ipv6 {label}", F.frame(ipv6=True, ext=chain, payload=payload)))
    frames.append(("ipv6 chain ends at 254", F.window_edge_frame(254)))
    frames.append(("ipv6 chain ends at 258", F.window_edge_frame(258)))

    # tcp option layouts
    option_sets = {
        "mss": [("MSS", 1460)],
        "wscale 7": [("NOP", None), ("WScale", 7)],
        "wscale 14": [("WScale", 14)],
        "wscale 15 clamped": [("WScale", 15)],
        "timestamp": [("NOP", None), ("NOP", None), ("Timestamp", (0xDEADBEEF, 5))],
        "full syn": [("MSS", 1460), ("SAckOK", b""), ("Timestamp", (123456, 0)),
                     ("NOP", None), ("WScale", 9)],
        "sack blocks": [("NOP", None), ("NOP", None), ("SAck", (1000, 2000, 3000, 4000))],
        "eol first": [("EOL", None), ("WScale", 3)],
        "unknown kind": [(30, b"\x01\x02"), ("WScale", 2), (77, b"")],
        "forty bytes": [("Timestamp", (1, 2)), ("SAck", (5, 6, 7, 8)), ("NOP", None),
                        ("NOP", None), ("NOP", None), ("WScale", 4), ("NOP", None),
                        ("NOP", None), ("NOP", None), ("NOP", None), ("NOP", None),
                        ("NOP", None)],
    }
    for label, options in option_sets.items():
        frames.append((f"options {label}", F.frame(options=options, payload=payload,
                                                   flags="S")))
        frames.append((f"ipv6 options {label}", F.frame(ipv6=True, options=options,
                                                        payload=payload, flags="SA")))
    frames.append(("options after eol ignored",
                   F.frame(raw_options=b"\x03\x03\x05\x00\x08\x01\x02\x00", payload=payload)))

    # checksum corners, odd lengths and ethernet padding
    for stored in (0x0000, 0xFFFF):
        frames.append((f"stored checksum {stored:#x}", F.zero_sum_frame(stored=stored)))
        frames.append((f"ipv6 stored checksum {stored:#x}",
                       F.zero_sum_frame(ipv6=True, stored=stored, payload_len=61)))
    for length in (0, 1, 2, 3, 5, 63, 64, 65, 127, 1459, 1460, 1461):
        frames.append((f"payload {length}", F.frame(payload=bytes(rng.randbytes(length)),
                                                    sport=2000 + length)))
    frames.append(("padded with zeros", F.frame(payload=b"ab", pad=b"\x00" * 6)))
    frames.append(("padded with junk", F.frame(payload=b"", pad=b"\xa5" * 6)))
    frames.append(("ipv6 padded", F.frame(ipv6=True, payload=b"abc", pad=b"\x5a" * 9)))
    frames.append(("jumbo", F.frame(payload=bytes(rng.randbytes(9000)))))
    frames.append(("largest frame", F.frame(payload=bytes(rng.randbytes(9600 - 54)))))

    # bypass reasons
    frames += F.non_tcp_frames()
    frames += F.unsupported_frames()
    frames += F.malformed_frames()
    good = F.frame(payload=payload)
    frames.append(("bad ip checksum", F.patch(good, 24, bytes([good[24] ^ 0x10]))))
    frames.append(("bad tcp checksum", F.patch(good, 50, bytes([good[50] ^ 0x01]))))
    ipv6_good = F.frame(ipv6=True, payload=payload)
    frames.append(("ipv6 bad tcp checksum", F.patch(ipv6_good, len(ipv6_good) - 1,
                                                    bytes([ipv6_good[-1] ^ 0x80]))))
    frames.append(("stored 0xffff where 0x0000 is wrong",
                   F.set_tcp_checksum(F.frame(payload=b"xyz"), 0xFFFF)))
    frames.append(("oversize", F.frame(payload=bytes(9601 - 54))))
    frames.append(("oversize far", F.frame(payload=bytes(rng.randbytes(12000)))))

    # fragments
    for index, data in enumerate(F.ipv4_fragments(bytes(rng.randbytes(101)), 5, ident=0x1357)):
        frames.append((f"ipv4 fragment {index}", data))
    for index, data in enumerate(F.ipv6_fragments(bytes(rng.randbytes(77)), 4,
                                                  ext=[F.IPv6ExtHdrHopByHop()])):
        frames.append((f"ipv6 fragment {index}", data))
    last_only = F.ipv4_fragments(bytes(rng.randbytes(60)), 3, ident=0x2468)[-1]
    frames.append(("ipv4 last fragment", last_only))

    # fragment payload behind tags, long extension chains and a header the parser cannot read
    for index, data in enumerate(F.ipv4_fragments(bytes(rng.randbytes(300)), 13, ident=0x3579,
                                                  tags=("q", "ad"), options=[("MSS", 1400)])):
        frames.append((f"tagged ipv4 fragment {index}", data))
    for index, data in enumerate(F.ipv6_fragments(bytes(rng.randbytes(200)), 9, ident=0x2468ACE,
                                                  ext=[F.IPv6ExtHdrHopByHop(), F.IPv6ExtHdrDestOpt(
                                                      options=[F.PadN(optdata=b"\0" * 20)])])):
        frames.append((f"ipv6 fragment behind options {index}", data))
    frames.append(("ipv4 fragment short first", F.ipv4_fragments(
        bytes(rng.randbytes(60)), 1, ident=0x1111)[0]))
    return frames


def random_frame(rng, hosts4=F.IPV4_HOSTS, hosts6=F.IPV6_HOSTS):
    choice = rng.random()
    if choice < 0.1:
        return "random non-tcp", rng.choice(F.non_tcp_frames())[1]
    if choice < 0.13:
        return "random malformed", rng.choice(F.malformed_frames())[1]
    ipv6 = rng.random() < 0.35
    hosts = hosts6 if ipv6 else hosts4
    src, dst = rng.sample(hosts, 2)
    ports = rng.sample([80, 443, 1234, 40000, 40001], 2)
    length = rng.choice([0, 1, 11, 64, 100, 200, 700, 1460, rng.randint(0, 3000)])
    options = rng.choice([[], [("WScale", rng.randint(0, 15))],
                          [("NOP", None), ("NOP", None), ("Timestamp", (rng.getrandbits(32), 0))]])
    tags = rng.choice([(), (), ("q",), ("ad", "q")])
    data = F.frame(ipv6=ipv6, tags=tags, src=src, dst=dst, sport=ports[0], dport=ports[1],
                   seq=rng.getrandbits(32), ack=rng.getrandbits(32), options=options,
                   payload=bytes(rng.randbytes(length)), pad=b"\x00" * rng.choice([0, 0, 3]))
    return f"random tcp {length}", data


async def start(dut, name, cfg=None):
    bench = ParseBench(dut, name, cfg)
    await bench.start()
    return bench


@cocotb.test()
async def header_variants_test(dut):
    bench = await start(dut, "variants")
    bench.reread_rate = 0.2
    bench.verdict_delay = (0, 30)
    bench.verdict_shuffle = True
    bench.desc_rate = 0.7
    frames = header_variants(random.Random(1))
    mac_error = F.frame(payload=b"bad fcs")
    frames.append(("mac error", mac_error))
    for label, data in frames:
        await bench.send(data, mac_error=int(label == "mac error"), label=label)
    await bench.send(F.frame(payload=b"y" * 300), mac_error=1, label="mac error long")
    await bench.wait_idle()
    await bench.check_statistics()
    bench.finish()


@cocotb.test()
async def random_readout_test(dut):
    bench = await start(dut, "random")
    rng = random.Random(2)
    bench.reread_rate = 0.3
    bench.verdict_delay = (0, 60)
    bench.verdict_shuffle = True
    bench.desc_rate = 0.8
    bench.cut_rate = 0.6
    bench.store_rate = 0.5
    bench.sink.set_pause_generator(iter(lambda: rng.random() < 0.3, None))
    for _ in range(250):
        label, data = random_frame(rng)
        await bench.send(data, label=label)
    await bench.wait_idle(40000)
    await bench.check_statistics()
    bench.finish()


@cocotb.test()
async def line_rate_test(dut):
    bench = await start(dut, "line_rate")
    rng = random.Random(3)
    bench.action_weights = (1, 4, 1)
    for _ in range(4):
        await RisingEdge(dut.clk)
    bench.watch_tready = True
    for index in range(300):
        data = F.frame(payload=bytes(rng.randbytes(11)), sport=1000 + index % 50,
                       seq=index * 11)
        assert len(data) == 65
        await bench.send(data, label="65-byte frame")
    await bench.wait_idle()
    bench.watch_tready = False
    if bench.tready_drops:
        bench.fail(f"s_rx_tready low for {bench.tready_drops} cycles of back-to-back 65-byte "
                   "frames with prompt verdicts")
    await bench.check_statistics()
    bench.finish()


@cocotb.test()
async def ring_full_test(dut):
    bench = await start(dut, "ring_full")
    rng = random.Random(4)

    # ring fills first with 1,024-byte frames
    bench.sink.pause = True
    for _ in range(40):
        await bench.send(F.frame(payload=bytes(rng.randbytes(1024 - 54))), label="1 KB frame")
    for _ in range(1500):
        await RisingEdge(dut.clk)
    if bench.accepted_beats < L.RING_BEATS:
        bench.fail(f"ingress stalled after {bench.accepted_beats} beats with the ring not full")
    if bench.backpressure_cycles == 0:
        bench.fail("no backpressure with the ring full")
    bench.sink.pause = False
    await bench.wait_idle()

    # slot table fills first with 60-byte frames
    bench.sink.pause = True
    frames_before = bench.accepted_frames
    for index in range(300):
        await bench.send(F.frame(payload=b"", pad=b"\x00" * 6, sport=index + 1), label="60 B")
    for _ in range(1500):
        await RisingEdge(dut.clk)
    taken = bench.accepted_frames - frames_before
    if taken < L.SLOTS:
        bench.fail(f"ingress stalled after {taken} one-beat frames with the slot table not full")
    bench.sink.pause = False
    await bench.wait_idle()
    await bench.check_statistics()
    bench.finish()


@cocotb.test()
async def order_test(dut):
    bench = await start(dut, "order")
    bench.verdict_delay = (0, 0)

    # r5: a later packet with an early verdict leaves while an earlier one waits
    bench.verdict_hold.add(len(bench.packets))
    first = await bench.send(F.frame(payload=b"A" * 100, sport=111), label="held")
    second = await bench.send(F.frame(payload=b"B" * 100, sport=222, src=F.IPV4_HOSTS[3]),
                              label="early verdict")
    bypass = await bench.send(F.non_tcp_frames()[0][1], label="bypass behind held")
    for _ in range(300):
        await RisingEdge(dut.clk)
    left = [index for _, index in bench.pt_log]
    if second.index not in left:
        bench.fail("packet with an early verdict waited for an earlier packet's verdict")
    if bypass.index not in left:
        bench.fail("bypass packet waited for an earlier packet's verdict")
    bench.verdict_hold.clear()
    await bench.wait_idle()

    # per-flow order with shuffled verdicts across flows
    bench.verdict_shuffle = True
    bench.verdict_delay = (0, 40)
    rng = random.Random(5)
    for index in range(120):
        flow = rng.randrange(6)
        await bench.send(F.frame(payload=bytes([index]) * rng.randint(1, 200),
                                 sport=5000 + flow, seq=index), label=f"flow {flow}")
    await bench.wait_idle()
    await bench.check_statistics()
    bench.finish()


@cocotb.test()
async def reset_test(dut):
    bench = await start(dut, "reset")
    rng = random.Random(6)
    bench.verdict_delay = (0, 20)
    bench.verdict_shuffle = True
    for _ in range(30):
        label, data = random_frame(rng)
        await bench.send(data, label=label)
    for _ in range(120):
        await RisingEdge(dut.clk)
    await bench.reset(5, first_frame=F.frame(payload=b"first after reset"))
    for _ in range(40):
        label, data = random_frame(rng)
        await bench.send(data, label=label)
    await bench.wait_idle()
    bench.finish()


@cocotb.test()
async def enable_test(dut):
    cfg = F.make_cfg(enable=0)
    bench = await start(dut, "enable", cfg)
    await bench.send(F.frame(payload=b"while disabled"), label="while disabled")
    for _ in range(50):
        await RisingEdge(dut.clk)
    if bench.accepted_beats:
        bench.fail("ingress accepted a beat with cfg.enable low")
    bench.set_cfg(F.make_cfg(enable=1))
    await bench.wait_idle()
    await bench.check_statistics()
    bench.finish()


@cocotb.test()
async def spec_cases_test(dut):
    bench = await start(dut, f"spec_port{PORT}")
    bench.verdict_delay = (0, 10)
    bench.desc_rate = 0.8
    for label, data in F.spec_frames():
        await bench.send(data, label=label)
    for label, data, mac_error in F.multi_fault_frames():
        await bench.send(data, mac_error=mac_error, label=label)
    await bench.send(F.frame(payload=bytes(16400 - 54)), label="oversize past the length field")
    await bench.send(F.frame(payload=bytes(9601 - 54)), mac_error=1,
                     label="one byte oversize with mac error")
    await bench.send(F.frame(payload=b"after the drops"), label="after the drops")
    await bench.wait_idle()
    await bench.check_statistics()
    bench.finish()


def send_mix(rng, count):
    frames = []
    ident = rng.getrandbits(16)
    while len(frames) < count:
        if rng.random() < 0.4:
            ident = (ident + 1) & 0xFFFF
            pieces = F.ipv4_fragments(bytes(rng.randbytes(40)), 3, ident=ident,
                                      sport=rng.randrange(1024, 65536))
            frames += [(f"fragment {index}", data) for index, data in enumerate(pieces)]
        else:
            frames.append(("one-beat tcp", F.frame(payload=b"", pad=b"\x00" * 6,
                                                   sport=rng.randrange(1024, 65536),
                                                   seq=rng.getrandbits(32))))
    return frames


@cocotb.test()
async def send_fairness_test(dut):
    bench = await start(dut, "send_fairness")
    rng = random.Random(7)
    bench.watch_sends = True

    # both ports ready
    for label, data in send_mix(rng, 150):
        await bench.send(data, label=label)
    await bench.wait_idle()

    # both send queues filled while the ports are held, then released at several rates
    phases = ((1.0, 1.0, 0.0), (0.5, 1.0, 0.0), (1.0, 0.4, 0.0), (1.0, 1.0, 0.5),
              (0.6, 1.0, 0.3))
    worst_wait = dict(bench.send_wait_max)
    worst_overtakes = dict(bench.overtakes_max)
    for desc_rate, frag_rate, reread_rate in phases:
        bench.send_wait_max = {"desc": 0, "frag": 0}
        bench.overtakes_max = {"desc": 0, "frag": 0}
        bench.desc_rate = 0.0
        bench.frag_rate = 0.0
        for label, data in send_mix(rng, 320):
            await bench.send(data, label=label)
        for _ in range(700):
            await RisingEdge(dut.clk)

        # re-reads take table reads first, and need verdicts held back to have slots to name
        bench.desc_rate = desc_rate
        bench.frag_rate = frag_rate
        bench.reread_rate = reread_rate
        bench.verdict_delay = (100, 200) if reread_rate else (0, 0)
        await bench.wait_idle()
        dut._log.info("released at desc %.1f frag %.1f reread %.1f: longest waits %s cycles, "
                      "most overtakes %s", desc_rate, frag_rate, reread_rate,
                      bench.send_wait_max, bench.overtakes_max)
        for name in ("desc", "frag"):
            worst_wait[name] = max(worst_wait[name], bench.send_wait_max[name])
            worst_overtakes[name] = max(worst_overtakes[name], bench.overtakes_max[name])
    bench.reread_rate = 0.0

    for name in ("desc", "frag"):
        if worst_wait[name] > SEND_WAIT_LIMIT:
            bench.fail(f"{name} port ready for {worst_wait[name]} cycles with a descriptor "
                       "waiting and none sent")
        if worst_overtakes[name] > SEND_OVERTAKE_LIMIT:
            bench.fail(f"{worst_overtakes[name]} descriptors of the other port sent while a "
                       f"{name} descriptor waited with its port ready")
    await bench.check_statistics()
    bench.finish()


# descriptor and read-out latency of a lone frame, reported for doc/parse.rst
@cocotb.test()
async def latency_test(dut):
    bench = await start(dut, "latency")
    bench.action_weights = (0, 1, 0)
    for payload in (11, 500, 1400):
        for _ in range(50):
            await RisingEdge(dut.clk)
        edges = {}
        edge = 0
        sent = cocotb.start_soon(bench.send(F.frame(payload=bytes(payload))))
        while edge < 400:
            await RisingEdge(dut.clk)
            edge += 1
            await ReadOnly()
            # a handshake seen here completes at the next edge, a valid was raised at this one
            if int(dut.s_rx_tvalid.value) and int(dut.s_rx_tready.value) \
                    and int(dut.s_rx_tlast.value):
                edges.setdefault("last", edge + 1)
            if int(dut.verdict_valid.value) and int(dut.verdict_ready.value):
                edges.setdefault("verdict", edge + 1)
            if int(dut.desc_valid.value):
                edges.setdefault("desc", edge)
            if int(dut.m_pt_tvalid.value):
                edges.setdefault("pt", edge)
        await sent
        if len(edges) != 4:
            bench.fail(f"frame of {payload + 54} bytes: only {sorted(edges)} seen in 400 cycles")
            continue
        dut._log.info("frame of %d bytes: descriptor %d cycles after the last beat, first "
                      "pass-through beat %d cycles after the verdict", payload + 54,
                      edges["desc"] - edges["last"], edges["pt"] - edges["verdict"])
    await bench.wait_idle()
    bench.finish()
