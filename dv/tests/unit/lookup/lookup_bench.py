import copy
import random
from collections import deque
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from cro_model import layout as L
from cro_model.dram import AxiDram, Memory
from cro_model.lookup_model import LookupModel, bucket_address, key_value, seg_op_t, seg_res_t

CLOCK_PS = 2604
PORTS = 2
SLOTS = 256
REQ_SLOTS = 6
REREAD_LATENCY = 2
SEG_LATENCY = 4
REPORT_LIMIT = 20
# a datagram's request names its chain's leaf, flagged by the bit above the node pointer
NODE_PTR_W = 21

REQ_FRAG, REQ_DRAIN0, REQ_DRAIN1, REQ_AGE_PROBE, REQ_AGE_FLUSH, REQ_SEG_FLUSH = range(6)
REQ_OF_SOURCE = {
    L.SOURCE_FRAG: REQ_FRAG,
    L.SOURCE_AGE_PROBE: REQ_AGE_PROBE,
    L.SOURCE_AGE_FLUSH: REQ_AGE_FLUSH,
    L.SOURCE_SEG_FLUSH: REQ_SEG_FLUSH,
}

REASONS = L.REASON_SEGMENTS_LEFT + 1
STAT_FCACHE_HITS = REASONS
STAT_FCACHE_MISSES = STAT_FCACHE_HITS + 1
STAT_FLOWS_CREATED = STAT_FCACHE_HITS + 2
STAT_FLOWS_DELETED = STAT_FCACHE_HITS + 3


class Failures(list):
    def add(self, text):
        if len(self) < REPORT_LIMIT:
            self.append(text)
        elif len(self) == REPORT_LIMIT:
            self.append("further failures not listed")


class LookupBench:
    def __init__(self, dut, cfg, seed, latency=120, jitter=16, convert_store=True):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.seed = seed
        self.convert_store = convert_store
        self.model = LookupModel(cfg, convert_store=convert_store)
        self.memory = Memory()
        self.drams = [AxiDram(dut, f"m{port}_axi_", self.memory, seed * 7 + port, port=port,
                              latency=latency, jitter=jitter) for port in range(PORTS)]
        self.failures = Failures()
        self.cycle = 0
        self.now = 1000
        self.in_reset = True
        self.sampled = None

        # stimulus and back-pressure
        self.gap_rate = 0.0
        # refused in-order stores of a direction without an array skip their bytes, as cro_seg does
        self.skip_refused = False
        self.verdict_ready_rate = 1.0
        # the slot table may refuse a re-read while the ring read-out uses its port
        self.reread_ready_rate = 1.0
        self.seg_ready_rate = 1.0
        # cro_seg's room for the stream end of a data operation
        self.seg_data_room = 1
        self.queues = [deque() for _ in range(PORTS)]
        self.req_queues = [deque() for _ in range(REQ_SLOTS)]
        self.holding = [None] * PORTS
        self.req_holding = [None] * REQ_SLOTS
        # descriptors of datagrams on the frag slot, in step with its requests
        self.frag_descs = deque()
        self.frag_holding = None
        self.verdict_ready = [0] * PORTS
        self.reread_ready = [0] * PORTS
        self.seg_ready = 0

        self.clear_tracking()
        self.watch_table()
        self.stat_count = len(dut.stat_inc)
        self.stats = [0] * self.stat_count
        self.accept_log = []
        self.verdict_log = []
        # packets sent with unchecked set bypass the model, only their reasons are kept
        self.unchecked = False
        self.unchecked_reasons = []

    def watch_table(self):
        """Check every record the DUT writes to the flow table as the write completes."""
        memory = self.memory
        plain_write = memory.write
        self.written_version = {}
        self.table_writes = 0

        def write(addr, data, strb):
            plain_write(addr, data, strb)
            base = self.cfg["base_flow_table"]
            if base <= addr < base + (256 << self.cfg["bucket_log2"]):
                self.table_write(addr, memory.line(addr))

        memory.write = write

    def table_write(self, addr, word):
        self.table_writes += 1
        if self.unchecked:
            return
        fields = L.flow_record_t.unpack(word)["fields"]
        if not fields["valid"]:
            return
        key = L.flow_key_t.pack(fields["key"])
        flow_id = L.flow_id_t.pack(fields["flow_id"])
        slot = ((addr - self.cfg["base_flow_table"]) >> 8, (addr >> 6) & 3)
        for flow in reversed(self.model.past.get(key, [])):
            if flow.ident.value is not None and flow.ident.value != flow_id:
                continue
            version = flow.version_of(fields)
            if version is None:
                continue
            newest = self.written_version.get(flow.ident.serial, -1)
            if version < newest:
                self.failures.add(f"cycle {self.cycle}: {flow.ident} state {version} written to "
                                  f"{slot} after state {newest}")
            self.written_version[flow.ident.serial] = max(newest, version)
            return
        self.failures.add(f"cycle {self.cycle}: record written to {slot} matches no state of "
                          f"key {key:#x} (flow ID {flow_id:#x})")

    def clear_tracking(self):
        self.free_slots = [deque(range(SLOTS)) for _ in range(PORTS)]
        self.slot_desc = [dict() for _ in range(PORTS)]
        self.pending = [dict() for _ in range(PORTS)]
        self.order = {}
        self.rereads = deque()
        self.seg_results = deque()
        self.notices = [[] for _ in range(PORTS)]
        self.expected_notices = [[] for _ in range(PORTS)]
        self.events = []
        self.expected_events = []
        self.seg_ops = []
        self.expected_seg_ops = []
        self.in_flight = {}
        self.reread_count = 0
        self.accepted = 0
        self.verdicts = 0

    # clocking and reset
    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.cfg.value = 0
        dut.now.value = self.now
        self.drive_idle()
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        cocotb.start_soon(self._run())
        await self.cycles(4)

    def drive_idle(self):
        dut = self.dut
        for port in range(PORTS):
            getattr(dut, f"desc{port}_valid").value = 0
            getattr(dut, f"desc{port}").value = 0
            getattr(dut, f"reread{port}_ready").value = 0
            getattr(dut, f"reread{port}_rsp_valid").value = 0
            getattr(dut, f"reread{port}_rsp_desc").value = 0
            getattr(dut, f"verdict{port}_ready").value = 0
        for index in range(REQ_SLOTS):
            getattr(dut, f"req{index}_valid").value = 0
            getattr(dut, f"req{index}").value = 0
        dut.frag_desc.value = 0
        dut.seg_op_ready.value = 0
        dut.seg_data_room.value = 1
        dut.seg_res_valid.value = 0
        dut.seg_res.value = 0

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def reset(self, cycles=5, check_ready=True):
        self.dut.rst_n.value = 0
        self.in_reset = True
        await self.cycles(cycles)
        self.holding = [None] * PORTS
        self.req_holding = [None] * REQ_SLOTS
        self.frag_holding = None
        for queue in self.queues + self.req_queues + [self.frag_descs]:
            queue.clear()
        self.clear_tracking()
        self.model = LookupModel(self.cfg, convert_store=self.convert_store)
        self.written_version = {}
        self.stats = [0] * self.stat_count
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        self.in_reset = False

    async def bring_up(self, cfg=None, timeout=60000):
        if cfg is not None:
            self.cfg = cfg
        self.model = LookupModel(self.cfg, convert_store=self.convert_store)
        self.written_version = {}
        self.dut.cfg.value = L.cfg_t.pack(self.cfg)
        start = self.cycle
        while not int(self.dut.table_ready.value):
            await RisingEdge(self.dut.clk)
            if self.cycle - start > timeout:
                raise AssertionError("table_ready never rose")
        return self.cycle - start

    def set_now(self, now):
        self.now = now & 0xFFFFFF
        self.dut.now.value = self.now

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            in_reset = not int(self.dut.rst_n.value)
            for dram in self.drams:
                dram.edge(self.cycle, in_reset)
            if in_reset:
                self.sampled = None
                self.drive_idle()
            else:
                if self.sampled is not None:
                    self.apply(self.sampled)
                self.drive()
            await ReadOnly()
            if int(self.dut.rst_n.value):
                for dram in self.drams:
                    dram.sample()
                self.sampled = self.sample()
            else:
                self.check_quiet_in_reset()

    def check_quiet_in_reset(self):
        dut = self.dut
        for port in range(PORTS):
            for name in (f"desc{port}_ready", f"verdict{port}_valid", f"reread{port}_valid",
                         f"notice{port}_valid"):
                if int(getattr(dut, name).value):
                    self.failures.add(f"cycle {self.cycle}: {name} high in reset")
        for index in range(REQ_SLOTS):
            if int(getattr(dut, f"req{index}_ready").value):
                self.failures.add(f"cycle {self.cycle}: req{index}_ready high in reset")

    # stimulus
    def send(self, desc, port=None):
        if port is not None:
            desc["port"] = port
        self.queues[desc["port"]].append(desc)

    async def feed(self, steps, depth=6, timeout=8000):
        """Send steps in order, never holding one flow on both ports at once."""
        for desc in steps:
            key = key_value(desc["key"])
            port = desc["port"]
            start = self.cycle
            while (len(self.queues[port]) >= depth
                   or self.in_flight.get((key, port ^ 1), 0)):
                await RisingEdge(self.dut.clk)
                if self.cycle - start > timeout:
                    self.failures.add(f"cycle {self.cycle}: stimulus stuck for {timeout} cycles, "
                                      + self.stuck_state())
                    raise AssertionError("\n  ".join(self.failures))
            self.in_flight[(key, port)] = self.in_flight.get((key, port), 0) + 1
            self.queues[port].append(desc)

    def control(self, source, key, direction=0, seq=0, flow_id=0, index=None, desc=None,
                detail=0):
        ctl = L.ctl_req_t.zero()
        ctl.update(source=source, key=L.flow_key_t.unpack(key_value(key)), dir=direction,
                   seq=seq, flow_id=L.flow_id_t.unpack(flow_id), detail=detail)
        if index is None:
            index = REQ_OF_SOURCE.get(source, REQ_DRAIN0)
        self.req_queues[index].append(ctl)
        if index == REQ_FRAG:
            self.frag_descs.append(desc)

    def datagram(self, desc, leaf):
        """A reassembled datagram on the frag slot, with its chain's leaf node."""
        self.control(L.SOURCE_FRAG, desc["key"], direction=desc["dir"], seq=desc["seq"],
                     desc=desc, detail=(1 << NODE_PTR_W) | leaf)

    def drive(self):
        dut = self.dut
        rng = self.rng
        for port in range(PORTS):
            if self.holding[port] is None and self.queues[port] and self.free_slots[port]:
                if self.gap_rate == 0.0 or rng.random() >= self.gap_rate:
                    desc = self.queues[port].popleft()
                    desc["slot"] = self.free_slots[port].popleft()
                    desc["port"] = port
                    self.slot_desc[port][desc["slot"]] = desc
                    self.holding[port] = desc
            desc = self.holding[port]
            getattr(dut, f"desc{port}_valid").value = int(desc is not None)
            if desc is not None:
                getattr(dut, f"desc{port}").value = L.desc_t.pack(desc)
            self.verdict_ready[port] = int(rng.random() < self.verdict_ready_rate)
            getattr(dut, f"verdict{port}_ready").value = self.verdict_ready[port]
            self.reread_ready[port] = (1 if self.reread_ready_rate >= 1.0
                                       else int(rng.random() < self.reread_ready_rate))
            getattr(dut, f"reread{port}_ready").value = self.reread_ready[port]

        # slot table answers
        answers = [None] * PORTS
        while self.rereads and self.rereads[0][0] <= self.cycle:
            _, port, slot = self.rereads.popleft()
            if answers[port] is not None:
                self.failures.add(f"cycle {self.cycle}: two re-reads of port {port} due at once")
            answers[port] = slot
        for port in range(PORTS):
            slot = answers[port]
            getattr(dut, f"reread{port}_rsp_valid").value = int(slot is not None)
            if slot is not None:
                desc = self.slot_desc[port].get(slot)
                if desc is None:
                    self.failures.add(f"cycle {self.cycle}: re-read of idle slot {port}.{slot}")
                    desc = L.desc_t.zero()
                getattr(dut, f"reread{port}_rsp_desc").value = L.desc_t.pack(desc)

        for index in range(REQ_SLOTS):
            if self.req_holding[index] is None and self.req_queues[index]:
                self.req_holding[index] = self.req_queues[index].popleft()
                if index == REQ_FRAG:
                    self.frag_holding = self.frag_descs.popleft()
            ctl = self.req_holding[index]
            getattr(dut, f"req{index}_valid").value = int(ctl is not None)
            if ctl is not None:
                getattr(dut, f"req{index}").value = L.ctl_req_t.pack(ctl)
        held = self.frag_holding if self.req_holding[REQ_FRAG] is not None else None
        dut.frag_desc.value = 0 if held is None else L.desc_t.pack(held)

        self.seg_ready = int(rng.random() < self.seg_ready_rate)
        dut.seg_op_ready.value = self.seg_ready
        dut.seg_data_room.value = self.seg_data_room
        result = None
        if self.seg_results and self.seg_results[0][0] <= self.cycle:
            result = self.seg_results.popleft()[1]
        dut.seg_res_valid.value = int(result is not None)
        if result is not None:
            dut.seg_res.value = seg_res_t.pack(result)

    def sample(self):
        dut = self.dut
        seen = {"desc": [], "verdict": [], "reread": [], "req": [], "notice": [], "seg": None,
                "event": None, "stat": None}
        for port in range(PORTS):
            if self.holding[port] is not None and int(getattr(dut, f"desc{port}_ready").value):
                seen["desc"].append(port)
            if self.verdict_ready[port] and int(getattr(dut, f"verdict{port}_valid").value):
                seen["verdict"].append((port, int(getattr(dut, f"verdict{port}").value)))
            if self.reread_ready[port] and int(getattr(dut, f"reread{port}_valid").value):
                seen["reread"].append((port, int(getattr(dut, f"reread{port}_slot").value)))
            if int(getattr(dut, f"notice{port}_valid").value):
                seen["notice"].append((port, {
                    "flow_id": int(getattr(dut, f"notice{port}_flow_id").value),
                    "dir": int(getattr(dut, f"notice{port}_dir").value),
                    "ctx_valid": int(getattr(dut, f"notice{port}_ctx_valid").value),
                    "end_of_stream": int(getattr(dut, f"notice{port}_end_of_stream").value),
                    "abort": int(getattr(dut, f"notice{port}_abort").value),
                }))
        for index in range(REQ_SLOTS):
            if self.req_holding[index] is not None and int(getattr(dut, f"req{index}_ready").value):
                seen["req"].append(index)
        if self.seg_ready and int(dut.seg_op_valid.value):
            word = int(dut.seg_op.value)
            if self.seg_data_room or seg_op_t.unpack(word)["op"] not in (L.SEG_DATA,
                                                                       L.SEG_DATAGRAM):
                seen["seg"] = word
        if int(dut.event_valid.value):
            seen["event"] = int(dut.event_data.value)
        inc = int(dut.stat_inc.value)
        if inc:
            seen["stat"] = (inc, int(dut.stat_amount.value))
        return seen

    def apply(self, seen):
        for port in seen["desc"]:
            desc = self.holding[port]
            self.holding[port] = None
            self.accept(port, desc)
        for index in seen["req"]:
            ctl = self.req_holding[index]
            self.req_holding[index] = None
            self.accept_control(ctl)
        for port, slot in seen["reread"]:
            self.reread_count += 1
            self.rereads.append((self.cycle + REREAD_LATENCY - 1, port, slot))
        for port, word in seen["verdict"]:
            self.check_verdict(port, L.verdict_t.unpack(word))
        for port, notice in seen["notice"]:
            self.notices[port].append(notice)
        if seen["seg"] is not None:
            self.take_seg_op(seg_op_t.unpack(seen["seg"]))
        if seen["event"] is not None:
            self.events.append(L.event_t.unpack(seen["event"]))
        if seen["stat"] is not None:
            inc, amount = seen["stat"]
            for index in range(self.stat_count):
                if inc >> index & 1:
                    self.stats[index] += (amount >> (16 * index)) & 0xFFFF

    # scoreboard
    def accept(self, port, desc):
        if self.unchecked:
            outcome = SimpleNamespace(key=key_value(desc["key"]), unchecked=True)
            self.pending[port][desc["slot"]] = outcome
            self.order.setdefault((outcome.key, port), deque()).append(desc["slot"])
            return
        outcome = self.model.packet(desc, self.now)
        outcome.cycle = self.cycle
        outcome.desc = desc
        self.accepted += 1
        self.accept_log.append((self.cycle, port, desc["slot"], outcome.key))
        if outcome.ambiguous:
            self.failures.add(f"model cannot decide: {outcome.ambiguous}")
        self.pending[port][desc["slot"]] = outcome
        self.order.setdefault((outcome.key, port), deque()).append(desc["slot"])
        if outcome.notice is not None:
            self.expected_notices[outcome.notice["lane"]].append((outcome.ident, outcome.notice))
        if outcome.event is not None:
            self.expected_events.append(outcome.event)
        if outcome.seg_op != L.SEG_NONE:
            # a deletion names the deleted flow, also when the same packet recreates it
            deleted = outcome.seg_op == L.SEG_DELETE and outcome.deleted is not None
            self.expected_seg_ops.append((outcome.seg_op,
                                          outcome.deleted if deleted else outcome.ident))

    def accept_control(self, ctl):
        if ctl["source"] == L.SOURCE_FRAG:
            held = self.frag_holding
            self.frag_holding = None
            desc = L.desc_t.zero() if held is None else copy.deepcopy(held)
            desc.update(key=ctl["key"], dir=ctl["dir"], seq=ctl["seq"])
            outcome = self.model.packet(desc, self.now, source=L.SOURCE_FRAG)
            if outcome.event is not None:
                self.expected_events.append(outcome.event)
            if outcome.seg_op != L.SEG_NONE:
                deleted = outcome.seg_op == L.SEG_DELETE and outcome.deleted is not None
                self.expected_seg_ops.append((outcome.seg_op,
                                              outcome.deleted if deleted else outcome.ident))
            return
        outcome = self.model.control(ctl, self.now)
        if outcome.seg_op != L.SEG_NONE:
            self.expected_seg_ops.append((outcome.seg_op, outcome.ident or outcome.deleted))

    def check_verdict(self, port, verdict):
        slot = verdict["slot"]
        outcome = self.pending[port].pop(slot, None)
        self.verdicts += 1
        if outcome is None:
            self.failures.add(f"cycle {self.cycle}: verdict for idle slot {port}.{slot}")
            return
        order = self.order[(outcome.key, port)]
        if order[0] != slot:
            self.failures.add(f"cycle {self.cycle}: port {port} slot {slot} verdict overtakes "
                              f"slot {order[0]} of the same flow")
            order.remove(slot)
        else:
            order.popleft()
        self.slot_desc[port].pop(slot, None)
        self.free_slots[port].append(slot)
        flight = (outcome.key, port)
        if self.in_flight.get(flight):
            self.in_flight[flight] -= 1
        outcome.verdict_cycle = self.cycle
        outcome.seen = verdict
        if getattr(outcome, "unchecked", False):
            self.unchecked_reasons.append(verdict["reason"])
            return
        self.verdict_log.append(outcome)
        errors = outcome.check_verdict(verdict, self.model.handles)
        if errors:
            self.failures.add(f"cycle {self.cycle}: {outcome.describe()} "
                              f"(seq {outcome.desc['seq']:#x} flags "
                              f"{L.tcp_flags_t.pack(outcome.desc['flags']):#04x} len "
                              f"{outcome.desc['payload_len']}): " + "; ".join(errors))

    def take_seg_op(self, op):
        self.seg_ops.append(op)
        # operations of control requests name no packet of a ring
        if op["op"] in (L.SEG_DRAIN_END, L.SEG_FLUSH) and (op["port"] or op["slot"]):
            self.failures.add(f"cycle {self.cycle}: control segment operation names port "
                              f"{op['port']} slot {op['slot']}")
        # the bench has no segment store: stored payload is refused as the model expects
        result = seg_res_t.zero()
        result.update(tag=op["tag"], seg_ptr=op["seg_ptr"], seg_valid=op["seg_valid"],
                      next_seq=op["next_seq"], action=L.ACTION_NONE)
        if op["op"] in (L.SEG_DATA, L.SEG_DATAGRAM):
            in_order = op["seq"] == op["next_seq"]
            result["reason"] = L.REASON_OTHER_LANE if in_order else L.REASON_NO_BUFFER
            outcome = self.pending[op["port"]].get(op["slot"]) if op["op"] == L.SEG_DATA else None
            if getattr(outcome, "seg_reason", None) is not None:
                result["reason"] = outcome.seg_reason
                result["event_valid"] = 1
                result["event_data"].update(kind=L.EVENT_OUT_OF_WINDOW, flow_id=op["flow_id"],
                                            dir=op["dir"], seq=op["seq"])
            if self.skip_refused and in_order and not op["seg_valid"] and op["length"]:
                result.update(next_seq=(op["seq"] + op["length"]) & 0xFFFFFFFF, gap=1)
            elif not op["seg_valid"]:
                result["gap"] = op["gap"]
        self.seg_results.append((self.cycle + SEG_LATENCY, result))

    # waiting
    def busy(self):
        return (any(self.queues) or any(self.pending) or any(h is not None for h in self.holding)
                or any(self.req_queues) or any(h is not None for h in self.req_holding))

    async def drain(self, settle=300, timeout=8000):
        start = self.cycle
        while self.busy():
            await RisingEdge(self.dut.clk)
            if self.cycle - start > timeout:
                self.failures.add(f"cycle {self.cycle}: no progress for {timeout} cycles, "
                                  + self.stuck_state())
                raise AssertionError("\n  ".join(self.failures))
        await self.cycles(settle)
        return True

    def stuck_state(self):
        dut = self.dut
        pending = {port: sorted(self.pending[port])[:8] for port in range(PORTS)}
        queued = [len(queue) for queue in self.queues]
        ready = [int(getattr(dut, f"desc{port}_ready").value) for port in range(PORTS)]
        reqs = [index for index in range(REQ_SLOTS) if self.req_holding[index] is not None]
        return (f"verdicts pending {pending}, queued {queued}, desc_ready {ready}, control "
                f"requests held {reqs}, stash_used {int(dut.stash_used.value)}, dram reads "
                f"{[dram.reads_in_flight for dram in self.drams]}, rvalid/rready "
                f"{[(int(dut.m0_axi_rvalid.value), int(dut.m0_axi_rready.value)), (int(dut.m1_axi_rvalid.value), int(dut.m1_axi_rready.value))]}, "
                f"dram errors {[error for dram in self.drams for error in dram.errors][:3]}, "
                f"reads {[(r.ident, hex(r.addr), r.due, r.sent) for r in self.drams[0].reads][:6]}, "
                f"active {self.drams[0].active}")

    # post-hoc checks
    def check_notices(self):
        for lane in range(PORTS):
            expected = {}
            for ident, notice in self.expected_notices[lane]:
                expected.setdefault((ident.value, notice["dir"]), []).append(notice)
            seen = {}
            for notice in self.notices[lane]:
                seen.setdefault((notice["flow_id"], notice["dir"]), []).append(notice)
            for flow, notices in expected.items():
                got = seen.pop(flow, [])
                fields = ("ctx_valid", "end_of_stream", "abort")
                want = [tuple(n[f] for f in fields) for n in notices]
                have = [tuple(n[f] for f in fields) for n in got]
                if want != have:
                    self.failures.add(f"lane {lane} notices of flow {flow}: expected "
                                      f"{want[:6]}, seen {have[:6]}")
            for flow, notices in seen.items():
                self.failures.add(f"lane {lane}: {len(notices)} unexpected notices for {flow}")

    def check_events(self):
        expected = {}
        for kind, ident, seq in self.expected_events:
            flow = 0 if ident is None else ident.value
            expected[(kind, flow, seq)] = expected.get((kind, flow, seq), 0) + 1
        seen = {}
        for event in self.events:
            flow = L.flow_id_t.pack(event["flow_id"])
            item = (event["kind"], flow, event["seq"])
            seen[item] = seen.get(item, 0) + 1
        if expected != seen:
            missing = [item for item in expected if expected[item] != seen.get(item, 0)]
            extra = [item for item in seen if item not in expected]
            self.failures.add(f"events differ: missing {missing[:4]}, unexpected {extra[:4]}")

    def check_seg_ops(self):
        expected = {}
        # a drain-done operation names the drain's flow, not the record's
        for op, ident in self.expected_seg_ops:
            item = (op, None if ident is None or op == L.SEG_DRAIN_END else ident.value)
            expected[item] = expected.get(item, 0) + 1
        seen = {}
        for op in self.seg_ops:
            if op["op"] == L.SEG_DATA:
                continue
            item = (op["op"], None if op["op"] == L.SEG_DRAIN_END else
                    L.flow_id_t.pack(op["flow_id"]))
            seen[item] = seen.get(item, 0) + 1
        if expected != seen:
            self.failures.add(f"seg ops differ: expected {sorted(expected.items())[:6]}, "
                              f"seen {sorted(seen.items())[:6]}")

    def check_status(self):
        dut = self.dut
        free = int(dut.free_handles.value)
        if free != self.model.expected_free_handles():
            self.failures.add(f"free_handles {free}, expected {self.model.expected_free_handles()}")

    def check_reason_stats(self):
        for reason, count in self.model.reasons.items():
            if self.stats[reason] != count:
                self.failures.add(f"reason {reason} counted {self.stats[reason]}, "
                                  f"expected {count}")
        if self.stats[STAT_FLOWS_CREATED] != self.model.created:
            self.failures.add(f"flows created counted {self.stats[STAT_FLOWS_CREATED]}, "
                              f"expected {self.model.created}")
        if self.stats[STAT_FLOWS_DELETED] != self.model.deleted:
            self.failures.add(f"flows deleted counted {self.stats[STAT_FLOWS_DELETED]}, "
                              f"expected {self.model.deleted}")

    def table_records(self):
        cfg = self.cfg
        records = {}
        for bucket in range(1 << cfg["bucket_log2"]):
            for way in range(4):
                word = self.memory.lines.get(bucket_address(cfg, bucket, way) >> 6)
                if word is None:
                    records[(bucket, way)] = None
                    continue
                records[(bucket, way)] = L.flow_record_t.unpack(word)["fields"]
        return records

    def check_table(self, stash_used=None):
        """Every valid DRAM record sits in one of its buckets, once, and belongs to a flow."""
        model = self.model
        placed = {}
        for (bucket, way), fields in self.table_records().items():
            if fields is None:
                self.failures.add(f"bucket {bucket} way {way} never written")
                continue
            if not fields["valid"]:
                continue
            key = L.flow_key_t.pack(fields["key"])
            bucket1, bucket2, _ = model.hasher(key)
            if bucket not in (bucket1, bucket2):
                self.failures.add(f"record in bucket {bucket} way {way} belongs in "
                                  f"{bucket1} or {bucket2}")
            if key in placed:
                self.failures.add(f"key {key:#x} in both {placed[key]} and {(bucket, way)}")
            placed[key] = (bucket, way)
            if key not in model.flows and key not in model.table.ghosts:
                self.failures.add(f"bucket {bucket} way {way} holds a flow never created")
        missing = [key for key in model.flows if key not in placed]
        if stash_used is None:
            stash_used = int(self.dut.stash_used.value)
        if len(missing) > stash_used:
            self.failures.add(f"{len(missing)} live flows have no table record, stash holds "
                              f"{stash_used}")
        return placed

    def check_all(self):
        self.check_notices()
        self.check_events()
        self.check_seg_ops()
        self.check_status()
        for dram in self.drams:
            for error in dram.errors:
                self.failures.add(error)

    def assert_clean(self, name):
        if self.failures:
            raise AssertionError(f"{name}: {len(self.failures)} failures\n  "
                                 + "\n  ".join(self.failures))
