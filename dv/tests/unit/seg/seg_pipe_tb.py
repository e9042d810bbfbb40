import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from cro_model import layout as L
from cro_model.seg_unit_model import Drain
from cro_model.segments import Segment
from seg_random_bench import SEG_ARRAY_BASE, SegRandomBench
from seg_random_slots import Lane
from seg_random_tb import build_packet
from seg_random_types import decode_array

SEEDS = [int(seed) for seed in os.environ.get("SEG_PIPE_SEEDS", "31").split(",") if seed]
OPS = int(os.environ.get("SEG_PIPE_OPS", "1200"))
LINES = 4
SLOTS = 6
STALL_LIMIT = 20000


class PipeLane(Lane):
    """A lane with six drain slots. A slot whose flow has a deletion waiting for the dying table
    holds its drain until the deletion is answered, and the other slots keep the table moving."""

    def drive(self):
        super().drive()
        if not self.pop_ready and len(self.slots) < SLOTS and \
                not self.bench.chance(self.bench.backpressure):
            self.pop_ready = 1


class PipeBench(SegRandomBench):
    """The random bench as a dispatch that offers a data operation only while data_room is
    set, and a deletion only while delete_room is set with at most two unanswered. The scanner
    can be held, so that no drain or stream end is popped."""

    def __init__(self, dut, seed, **options):
        super().__init__(dut, seed, **options)
        self.pops_held = set()
        self.store_held = False
        self.open_streams = set()
        self.low_cycles = {"data_room": 0, "delete_room": 0, "spill_room": 0}
        self.room = {"data_room": 0, "delete_room": 0}

    def drive(self):
        # a room seen in the last cycle still holds only if no operation was taken then
        seen = self.sampled
        for name in self.room:
            self.room[name] = int(seen is not None and not seen["op"] and seen[name])
        if self.store_held:
            for plan in self.store.plans:
                plan["due"] = max(plan["due"], self.cycle + 1)
        super().drive()
        if self.pops_held:
            for lane in self.lanes:
                if lane.index in self.pops_held:
                    lane.pop_ready = 0
            self.dut.pop_ready.value = sum(lane.pop_ready << lane.index for lane in self.lanes)

    def sample(self):
        seen = super().sample()
        seg = self.dut.seg
        for name in self.room:
            seen[name] = int(getattr(seg, name).value)
        return seen

    def pick_op(self):
        # reports and deletions go ahead of packets
        deletions = sum(1 for entry in self.waiting.values() if entry[1] == L.SEG_DELETE)
        for data in (False, True):
            for index, (kind, direction, fields) in enumerate(self.queue):
                if (kind in (L.SEG_DATA, L.SEG_DATAGRAM)) != data:
                    continue
                peer = fields.get("peer")
                if direction.busy or (peer is not None and peer.busy):
                    continue
                if data and not self.room["data_room"]:
                    continue
                if kind == L.SEG_DELETE and (not self.room["delete_room"] or deletions >= 2):
                    continue
                del self.queue[index]
                return kind, direction, fields
        return None

    def record_op(self, kind, direction, fields):
        op = super().record_op(kind, direction, fields)
        peer = fields.get("peer")
        if kind == L.SEG_DELETE:
            op.update(open=int(self.is_open(direction)))
            if peer is not None:
                op.update(peer_open=int(self.is_open(peer)), peer_next_seq=peer.next_seq,
                          peer_isn=peer.isn, peer_ctx_valid=int(self.is_open(peer)))
        return op

    def reset_state(self):
        super().reset_state()
        self.lanes = [PipeLane(self, lane.index) for lane in self.lanes]

    def is_open(self, direction):
        return direction.key in self.open_streams and not direction.model.ended

    def cut_through(self, direction, outcome, fill, res):
        self.open_streams.add(direction.key)
        super().cut_through(direction, outcome, fill, res)

    def data_result(self, op, res, direction, fields, accepted):
        super().data_result(op, res, direction, fields, accepted)
        if res["stream_begun"]:
            self.open_streams.add(direction.key)

    def predict_delete(self, direction, flag):
        # an open stream with nothing left to drain ends on a stream end with abort
        model = direction.model
        if not flag or model.ended or model.holds() or model.drains:
            return False
        stream_end = Drain(Segment(model.committed, b"", []), 0, leafless=True)
        stream_end.abort = stream_end.dying = 1
        model.drains.append(stream_end)
        model.ended = True
        return True

    def delete_result(self, op, res, direction, fields, accepted):
        peer = fields["peer"]
        for side, flag in ((direction, op["open"]), (peer, op["peer_open"])):
            if self.predict_delete(side, flag):
                self.stats["stream_ends"] = self.stats.get("stream_ends", 0) + 1
        super().delete_result(op, res, direction, fields, accepted)
        self.stats["delete_wait"] = max(self.stats.get("delete_wait", 0), self.cycle - accepted)

    async def watch(self):
        ready = self.dut.u_ctrl.u_ready
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not int(self.dut.rst_n.value):
                continue
            for name in ("data_room", "delete_room"):
                if not int(getattr(self.dut.seg, name).value):
                    self.low_cycles[name] += 1
            if not int(ready.room.value):
                self.low_cycles["spill_room"] += 1


async def start(dut, seed, **options):
    bench = PipeBench(dut, seed, **options)
    cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
    bench.start()
    bench.reset()
    cocotb.start_soon(bench.run())
    cocotb.start_soon(bench.watch())
    await bench.cycles(10)
    return bench


def queued(bench):
    return {id(entry[1]) for entry in bench.queue}


def idle(bench):
    waiting = queued(bench)
    return [direction for direction in bench.live()
            if not direction.busy and id(direction) not in waiting]


def delete(bench, direction):
    peer = bench.directions[(direction.handle, direction.gen, 1 - direction.dir)]
    first, second = (direction, peer) if direction.dir == 0 else (peer, direction)
    bench.submit(L.SEG_DELETE, first, peer=second)
    first.deleted = second.deleted = True


class Progress:
    """Fails the run when no operation is taken for STALL_LIMIT cycles."""

    def __init__(self, bench):
        self.bench = bench
        self.last = (bench.stats["ops"], bench.cycle)

    def check(self):
        bench = self.bench
        if bench.stats["ops"] != self.last[0]:
            self.last = (bench.stats["ops"], bench.cycle)
        elif bench.cycle - self.last[1] > STALL_LIMIT:
            bench.fail(f"cycle {bench.cycle}: no operation taken for {STALL_LIMIT} cycles: "
                       f"{bench.describe()}")
            bench.raise_failures()


async def finish(bench):
    for direction in bench.live():
        if direction.dir == 0:
            delete(bench, direction)
    try:
        await bench.quiet(timeout=60000)
    except AssertionError:
        dump(bench)
        raise
    bench.final_checks()
    bench.report()
    cocotb.log.info(f"seed {bench.seed}: cycles with a room low {bench.low_cycles}")


def dump(bench):
    """Headers of the arrays that still hold drains, as last written back to dram."""
    names = ("drain", "count", "live", "dying", "flushing", "ready_next", "building",
             "last_plan_valid", "drain_plan_valid")
    for direction in bench.directions.values():
        if direction.model.drains and direction.seg_valid:
            raw = bench.memory.read_bytes(SEG_ARRAY_BASE + 256 * direction.seg_ptr, 256)
            header, _ = decode_array(int.from_bytes(raw, "little"))
            fields = ", ".join(f"{name} {header[name]}" for name in names)
            cocotb.log.info(f"{direction.key} array {direction.seg_ptr}: {fields}")


def lengthen(pair, length):
    for direction in pair:
        direction.length = length


async def one_array(dut, seed):
    bench = await start(dut, seed, handles=2, backpressure=0.05, pool_blocks=512,
                        node_count=2048, array_log2=4, quota=12)
    build = build_packet(bench)
    progress = Progress(bench)
    lengthen(bench.new_flow(bench.free_handles.popleft(), lanes=(0, 1)), 60000)

    # each direction offers its next packet in the cycle after its answer, and the flow is
    # deleted half way and replaced by another
    deleted = False
    while bench.stats["ops"] < OPS:
        if not deleted and bench.stats["ops"] >= OPS // 2:
            delete(bench, bench.live()[0])
            deleted = True
        if bench.free_handles and not bench.live():
            lengthen(bench.new_flow(bench.free_handles.popleft(), lanes=(1, 0)), 60000)
        for direction in idle(bench):
            if direction.seg_valid and bench.chance(0.01):
                bench.submit(L.SEG_FLUSH, direction)
            else:
                bench.submit(L.SEG_DATA, direction, build=build)
        await bench.cycles(1)
        progress.check()
    await finish(bench)
    return bench


async def shared_line(dut, seed):
    bench = await start(dut, seed, handles=8, backpressure=0.1, pool_blocks=256,
                        node_count=2048, array_log2=4, quota=10)
    build = build_packet(bench)
    progress = Progress(bench)
    for _ in range(bench.handles):
        lengthen(bench.new_flow(bench.free_handles.popleft()), 8000)

    # all idle directions of one line back to back, then the next line
    line = 0
    while bench.stats["ops"] < OPS:
        if bench.free_handles:
            lengthen(bench.new_flow(bench.free_handles.popleft()), 8000)
        ready = idle(bench)
        if len(bench.queue) < 4 and ready:
            line = (line + 1) % LINES
            for direction in ready:
                if direction.seg_valid and direction.seg_ptr % LINES != line:
                    continue
                if bench.chance(0.02):
                    delete(bench, direction)
                    continue
                bench.submit(L.SEG_DATA, direction, build=build)
        await bench.cycles(1)
        progress.check()
    await finish(bench)
    return bench


def packet(offset, length, port):
    def build(direction):
        if direction.model.ended or offset + length > direction.length:
            return None
        return offset, length, 0, port, 0, 0
    return build


def deletions_pending(bench):
    return (sum(1 for entry in bench.waiting.values() if entry[1] == L.SEG_DELETE)
            + sum(1 for entry in bench.queue if entry[0] == L.SEG_DELETE))


async def feed(bench, deletions, build, fed, cycles, wait):
    """Offers the deletions two at a time and packets on the fed directions, until the
    deletions are answered, no operation has been taken for wait cycles or the cycles have
    passed."""
    stop = bench.cycle + cycles
    taken = (bench.stats["ops"], bench.cycle)
    while bench.cycle < stop:
        while deletions and deletions_pending(bench) < 2:
            delete(bench, deletions.pop(0))
        for direction in idle(bench):
            if len(bench.queue) < 40 and direction.handle in fed:
                bench.submit(L.SEG_DATA, direction, build=build)
        await bench.cycles(1)
        if bench.stats["ops"] != taken[0]:
            taken = (bench.stats["ops"], bench.cycle)
        if deletions is not None and not deletions and not deletions_pending(bench):
            return
        if bench.cycle - taken[1] > wait:
            return


async def full_rooms(dut, seed):
    bench = await start(dut, seed, handles=30, backpressure=0.05, pool_blocks=4096,
                        node_count=8192, array_log2=6, quota=16)
    build = build_packet(bench)
    buffered = [bench.new_flow(bench.free_handles.popleft(), lanes=(0, 0)) for _ in range(20)]
    cut = [bench.new_flow(bench.free_handles.popleft(), lanes=(1, 1)) for _ in range(10)]
    for pair in buffered + cut:
        lengthen(pair, 30000)

    # a drain for every buffered direction on lane 0 and a begun stream for every cut one on
    # lane 1, while the scanner takes nothing
    bench.pops_held = {0, 1}
    bench.store_held = True
    for offset, length, port in ((600, 200, 0), (0, 600, 1)):
        for pair in buffered:
            for direction in pair:
                bench.submit(L.SEG_DATA, direction, build=packet(offset, length, port))
    for pair in cut:
        for direction in pair:
            bench.submit(L.SEG_DATA, direction, build=packet(0, 300, 1))
    progress = Progress(bench)
    while bench.queue or bench.waiting:
        await bench.cycles(1)
        progress.check()

    # the plans are reported in a burst, so the forty drains are pushed faster than the list
    # is threaded in dram
    bench.store_held = False
    fed = {pair[0].handle for pair in buffered}
    await feed(bench, None, build, fed, 1500, STALL_LIMIT)

    # the cut flows are deleted first, so their stream ends fill the queue of lane 1
    deletions = [pair[0] for pair in cut + buffered]
    await feed(bench, deletions, build, fed, 8000, 1500)

    # lane 1 resumes, and the buffered flows fill the dying table and wait for it
    bench.pops_held = {0}
    await feed(bench, deletions, build, fed, 8000, 1500)
    bench.pops_held = set()
    await finish(bench)

    for name in ("data_room", "delete_room", "spill_room"):
        if not bench.low_cycles[name]:
            bench.fail(f"{name} never fell, the full case was not reached")
    if bench.stats.get("delete_wait", 0) < 1000:
        bench.fail(f"no deletion waited for the dying table ({bench.stats.get('delete_wait')} "
                   f"cycles at most)")
    return bench


def seeded(scenario, seed, name):
    async def run(dut):
        bench = await scenario(dut, seed)
        bench.raise_failures()
    run.__name__ = name
    run.__qualname__ = name
    return cocotb.test(run)


for _seed in SEEDS:
    for _scenario in (one_array, shared_line, full_rooms):
        _name = f"seed_{_seed}_{_scenario.__name__}"
        globals()[_name] = seeded(_scenario, _seed, _name)
