from collections import deque

from cro_model import layout as L
from seg_random_types import FREE_BLOCK, FREE_NODE, MASK32, flow_word, serial_after

SLOTS = 2


class Slot:
    def __init__(self, lane, drain, direction):
        self.lane = lane
        self.drain = drain
        self.direction = direction
        self.leaf = drain["leaf"]
        self.entry = drain["entry"]
        self.skip = drain["skip"]
        self.position = drain["start"]
        self.stop = drain["stop"]
        self.end_of_stream = drain["end_of_stream"]
        self.abort = drain["abort"]
        self.gap = drain["gap"]
        self.started = False
        self.checked = True
        self.reported = None
        self.finish_expected = False
        self.idle_cycles = 0

    def describe(self):
        return (f"{self.direction.key} {self.direction.offset(self.position)}.."
                f"{self.direction.offset(self.stop)} reported {self.reported}")


class Lane:
    """One lane of cro_emit as cro_seg sees it: cut-through delivery, drain slots and the free
    port they share."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.rng = bench.rng
        self.cuts = deque()
        self.delivered = 0
        self.slots = []
        self.frees = deque()
        self.free_out = None
        self.pop_ready = 0
        self.deferred = []

    def busy(self):
        return bool(self.cuts) or bool(self.slots) or bool(self.frees) or self.free_out is not None

    def describe(self):
        return (f"lane {self.index}: cuts {len(self.cuts)}, frees {len(self.frees)}, slots "
                f"{[slot.describe() for slot in self.slots]}")

    # cut-through packets reach the scanner in notice order
    def cut(self, direction, offset, data, gap, end_of_stream):
        due = self.bench.cycle + self.rng.randint(2, 60)
        if self.cuts and self.cuts[-1][0] > due:
            due = self.cuts[-1][0]
        self.cuts.append((due, direction, offset, data, gap, end_of_stream))

    def drive(self):
        self.pop_ready = int(len(self.slots) < SLOTS and not self.bench.chance(
            self.bench.backpressure))
        if self.free_out is None and self.frees and not self.bench.chance(self.bench.backpressure):
            self.free_out = self.frees.popleft()

    def freed(self):
        kind, ptr, key = self.free_out
        self.free_out = None
        if kind == FREE_BLOCK:
            self.bench.block_free(ptr, key)
        else:
            self.bench.node_free(ptr, f"lane {self.index}")

    def find(self, flow, dir):
        for slot in self.slots:
            if flow_word(slot.direction.handle, slot.direction.gen) == flow and \
                    slot.direction.dir == dir:
                return slot
        return None

    # hand-off from cro_seg
    def pop(self, drain):
        """A pop may come before the result of the operation that pushed it, so it is checked
        once the direction has no operation in flight."""
        bench = self.bench
        flow = drain["flow_id"]
        direction = bench.directions.get((flow["handle"], flow["gen"], drain["dir"]))
        if direction is not None and bench.in_flight_for(direction):
            # the slot waits too, so that no byte is delivered before the model commits it
            slot = Slot(self, drain, direction)
            slot.checked = False
            self.deferred.append(("pop", direction, drain))
            self.slots.append(slot)
            return
        self.check_pop(drain)
        if direction is not None:
            self.slots.append(Slot(self, drain, direction))

    def settle(self, direction):
        for item in [item for item in self.deferred if item[1] is direction]:
            self.deferred.remove(item)
            kind, _, value = item
            if kind == "pop":
                self.check_pop(value)
                for slot in self.slots:
                    if slot.drain is value:
                        slot.checked = True
            elif kind == "extend":
                self.check_extend(value)

    def check_pop(self, drain):
        bench = self.bench
        flow = drain["flow_id"]
        direction = bench.directions.get((flow["handle"], flow["gen"], drain["dir"]))
        where = f"cycle {bench.cycle}: lane {self.index} pop"
        if direction is None:
            bench.fail(f"{where} for unknown direction {flow} dir {drain['dir']}")
            return
        if direction.lane != self.index:
            direction.fail(f"{where}: {direction.key} is bound to lane {direction.lane}")
        if sum(1 for slot in self.slots if slot.direction is direction) > 1:
            direction.fail(f"{where}: {direction.key} already has a drain in a slot")
        model = direction.model
        head = model.drains[0] if model.drains else None
        start = direction.offset(drain["start"])
        stop = direction.offset(drain["stop"])
        if head is None:
            direction.fail(f"{where}: {direction.key} drain {start}..{stop}, the model has none")
        else:
            # a stream end starts where the unit's delivered bytes end, which the model does not
            # follow across an owed gap marker
            if head.leafless and drain["entry"] == 0 and head.start <= start <= model.point:
                head.segment.start = start
                head.first_stop = start
            if head.popped:
                direction.fail(f"{where}: {direction.key} head drain {head} popped twice")
            head.popped = True
            problems = []
            if start != head.start:
                problems.append(f"start {start}, expected {head.start}")
            if not head.first_stop <= stop <= head.stop:
                problems.append(f"stop {stop}, expected {head.first_stop}..{head.stop}")
            if drain["gap"] != head.gap:
                problems.append(f"gap {drain['gap']}, expected {head.gap}")
            # a drain queued before the delete may still be popped as live
            if drain["dying"] and not head.dying:
                problems.append("dying 1 for a live flow")
            if drain["offset"] != start:
                problems.append(f"offset {drain['offset']}, expected {start}")
            if stop == head.stop:
                for name in ("end_of_stream", "abort"):
                    # popped as live before the delete, the abort comes with an extension
                    if name == "abort" and head.dying and not drain["dying"]:
                        continue
                    if drain[name] != getattr(head, name):
                        problems.append(f"{name} {drain[name]}, expected {getattr(head, name)}")
            if serial_after(drain["cut_count"], bench.notices[self.index]):
                problems.append(f"cut_count {drain['cut_count']} beyond the "
                                f"{bench.notices[self.index]} notices issued")
            if problems:
                direction.fail(f"{where}: {direction.key} drain: " + ", ".join(problems))
        bench.stats["drains"] += 1

    def extend(self, extend):
        bench = self.bench
        slot = self.find(extend["flow"], extend["dir"])
        if slot is None:
            bench.fail(f"cycle {bench.cycle}: lane {self.index} extend for {extend['flow']:#x} "
                       f"dir {extend['dir']} with no drain in a slot")
            return
        direction = slot.direction
        extend["previous"] = slot.stop
        if bench.in_flight_for(direction):
            self.deferred.append(("extend", direction, extend))
        else:
            self.check_extend(extend)
        bench.stats["extends"] += 1
        slot.stop = extend["stop"]
        slot.end_of_stream = extend["end_of_stream"]
        slot.abort = extend["abort"]
        # a slot reports again after every extension, also one that changes only the flags
        slot.reported = None

    def check_extend(self, extend):
        slot = self.find(extend["flow"], extend["dir"])
        direction = slot.direction if slot is not None else None
        if direction is None:
            return
        model = direction.model
        stop = direction.offset(extend["stop"])
        head = model.drains[0] if model.drains else None
        if head is None or not direction.offset(extend["previous"]) <= stop <= head.stop:
            direction.fail(f"cycle {self.bench.cycle}: {direction.key} extend to {stop}, the "
                           f"drain ran to {direction.offset(extend['previous'])} and the model "
                           f"to {head.stop if head else None}")

    def finish(self, finish):
        bench = self.bench
        slot = self.find(finish["flow"], finish["dir"])
        where = f"cycle {bench.cycle}: lane {self.index} finish"
        if slot is None:
            bench.fail(f"{where} for {finish['flow']:#x} dir {finish['dir']} with no drain")
            return
        direction = slot.direction
        if slot.reported is None or slot.position != slot.stop:
            direction.fail(f"{where}: {direction.key} finished before it reported reaching "
                           f"{direction.offset(slot.stop)}")
        pending = any(entry[1] == L.SEG_DRAIN_END and entry[2] is direction
                      for entry in bench.waiting.values())
        if not slot.finish_expected and not pending:
            direction.fail(f"{where}: {direction.key} finished, the model keeps the drain")
        self.release_tail(slot)
        if slot.end_of_stream or slot.abort:
            direction.stream.end(bench.cycle, "abort" if slot.abort else "end_of_stream")
            if slot.end_of_stream and not direction.model.ended:
                direction.fail(f"{where}: {direction.key} end_of_stream, the model has no FIN")
        self.slots.remove(slot)

    def release_tail(self, slot):
        # a stream end has no leaf
        if slot.drain["entry"] == 0:
            return
        header, entries = self.bench.store.index.leaf(slot.leaf)
        key = slot.direction.key
        if slot.started and 1 <= slot.entry <= len(entries):
            self.frees.append((FREE_BLOCK, entries[slot.entry - 1]["block"], key))
        self.frees.append((FREE_NODE, slot.leaf, key))

    # one cycle
    def step(self):
        bench = self.bench
        while self.cuts and self.cuts[0][0] <= bench.cycle:
            _, direction, offset, data, gap, end_of_stream = self.cuts.popleft()
            direction.stream.deliver(bench.cycle, offset, data, gap, direction.model, "cut")
            if end_of_stream:
                direction.stream.end(bench.cycle, "end_of_stream")
            self.delivered = (self.delivered + 1) & MASK32
        for slot in list(self.slots):
            self.advance(slot)

    def advance(self, slot):
        bench = self.bench
        if slot.reported is not None or not slot.checked or bench.chance(bench.backpressure):
            return
        if not slot.started:
            if serial_after(slot.drain["cut_count"], self.delivered):
                return
            slot.started = True
        direction = slot.direction
        if slot.position == slot.stop:
            slot.reported = slot.stop
            bench.submit(L.SEG_DRAIN_END, direction, seq=slot.stop,
                         offset=direction.offset(slot.stop), slot=slot,
                         detail=(slot.drain["seg_ptr"] | slot.end_of_stream << 18
                                 | slot.abort << 19 | int(slot.drain["entry"] == 0) << 20))
            return
        header, entries = bench.store.index.leaf(slot.leaf)
        if slot.entry > header["count"]:
            if header["next_valid"]:
                self.frees.append((FREE_NODE, slot.leaf, direction.key))
                slot.leaf = header["next"]
                slot.entry = 1
                slot.skip = 0
                return
            slot.idle_cycles += 1
            if slot.idle_cycles == 2000:
                direction.fail(f"cycle {bench.cycle}: {direction.key} drain at "
                               f"{direction.offset(slot.position)} short of "
                               f"{direction.offset(slot.stop)} finds no more entries in leaf "
                               f"{slot.leaf}")
            return
        entry = entries[slot.entry - 1]
        if slot.skip >= entry["bytes"]:
            self.frees.append((FREE_BLOCK, entry["block"], direction.key))
            slot.entry += 1
            slot.skip = 0
            return
        take = min(entry["bytes"] - slot.skip, (slot.stop - slot.position) & MASK32)
        addr = bench.pool_base + 256 * entry["block"] + entry["first"] + slot.skip
        data = bench.memory.read_bytes(addr, take)
        offset = direction.offset(slot.position)
        skipped = offset - direction.stream.position
        if slot.gap and direction.handed_gap is not None:
            # the record keeps no gap length, so the array counts only from its own first point
            skipped = offset - direction.handed_gap
            direction.handed_gap = None
        if slot.gap and slot.drain["gap_bytes"] != skipped:
            direction.fail(f"cycle {bench.cycle}: {direction.key} drain gap of "
                           f"{slot.drain['gap_bytes']} bytes, previous byte ended at "
                           f"{direction.stream.position}, drain starts at {offset}")
        direction.stream.deliver(bench.cycle, offset, data, slot.gap, direction.model,
                                 f"drain of lane {self.index}")
        slot.gap = 0
        slot.skip += take
        slot.position = (slot.position + take) & MASK32
