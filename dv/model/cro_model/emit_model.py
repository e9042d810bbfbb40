from collections import deque

from . import layout as L
from .scanner_model import BEAT_BYTES, keep_bytes

SLOT_BYTES = 64
REPLAY_MAX = 64


def slot_address(base, handle, direction):
    return base + (handle * 2 + direction) * SLOT_BYTES


def flow_id_word(gen, handle):
    return (gen << L.HANDLE_W) | handle


class Packet:
    def __init__(self, index, lane, flow_id, direction, offset, payload, gap=False,
                 end_of_stream=False, abort=False):
        self.index = index
        self.lane = lane
        self.flow_id = flow_id
        self.dir = direction
        self.offset = offset
        self.payload = payload
        self.gap = gap
        self.end_of_stream = end_of_stream
        self.abort = abort
        self.ctx_valid = 0
        self.arrival = 0
        self.notice_cycle = None
        self.accepted = None

    @property
    def key(self):
        return self.flow_id, self.dir

    def meta(self):
        return L.pay_meta_t.pack({
            "flow_id": {"gen": self.flow_id >> L.HANDLE_W,
                        "handle": self.flow_id & ((1 << L.HANDLE_W) - 1)},
            "dir": self.dir,
            "offset": self.offset,
            "length": len(self.payload),
            "gap": int(self.gap),
            "end_of_stream": int(self.end_of_stream),
            "abort": int(self.abort),
        })

    def beats(self):
        if not self.payload:
            return [(0, 0, 1)]
        out = []
        for start in range(0, len(self.payload), BEAT_BYTES):
            chunk = self.payload[start:start + BEAT_BYTES]
            out.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1,
                        int(start + BEAT_BYTES >= len(self.payload))))
        return out


class DrainRun:
    """Bytes a drain slot delivers, compared byte by byte since its beats follow DRAM lines."""

    def __init__(self, index, flow_id, direction, offset, data, gap=False, ctx_valid=0):
        self.index = index
        self.flow_id = flow_id
        self.dir = direction
        self.offset = offset
        self.data = bytearray(data)
        self.gap = gap
        self.ctx_valid = ctx_valid
        self.end = None
        self.consumed = 0

    @property
    def key(self):
        return self.flow_id, self.dir

    @property
    def stop(self):
        return self.offset + len(self.data)


class Slot:
    def __init__(self):
        self.mode = None
        self.epoch = None
        self.context = 0
        self.history = bytearray()
        self.contexts = []
        self.modes = set()


class EmitModel:

    def __init__(self):
        self.expected = {}
        self.slots = {}
        self.errors = []
        self.bursts = 0
        self.mode_log = {}

    def error(self, text):
        if len(self.errors) < 30:
            self.errors.append(text)

    def slot(self, key):
        slot = self.slots.get(key)
        if slot is None:
            slot = self.slots[key] = Slot()
        return slot

    def add(self, packet):
        queue = self.expected.setdefault(packet.key, deque())
        beats = packet.beats()
        for index, (data, keep, last) in enumerate(beats):
            queue.append((packet, index, data, keep, last))

    def add_drain(self, run):
        """Queue a drain's bytes, or append them to the direction's open drain run."""
        queue = self.expected.setdefault(run.key, deque())
        if queue and isinstance(queue[-1], DrainRun) and queue[-1].stop == run.offset \
                and queue[-1].end is None and not run.gap:
            queue[-1].data += run.data
            return queue[-1]
        queue.append(run)
        return run

    def end_drain(self, key, kind, offset, index=-1):
        queue = self.expected.setdefault(key, deque())
        if queue and isinstance(queue[-1], DrainRun) and queue[-1].stop == offset:
            queue[-1].end = kind
            return
        run = DrainRun(index, key[0], key[1], offset, b"")
        run.end = kind
        queue.append(run)

    def forget(self):
        self.expected = {key: queue for key, queue in self.expected.items() if not queue}

    def _drain_beat(self, name, queue, beat, data):
        run = queue[0]
        user = beat.user
        count = keep_bytes(beat.keep)[0]
        want_offset = run.offset + run.consumed
        if count == 0:
            if run.consumed != len(run.data) or run.end is None:
                self.error(f"{name}: empty beat inside drain {run.index}")
            elif (user["end_of_stream"], user["abort"]) != (int(run.end == "end_of_stream"),
                                                            int(run.end == "abort")):
                self.error(f"{name}: drain {run.index} ends with eos {user['end_of_stream']} "
                           f"abort {user['abort']}, expected {run.end}")
            queue.popleft()
            return False
        want = bytes(run.data[run.consumed:run.consumed + count])
        seen = beat.data.to_bytes(BEAT_BYTES, "little")[:count]
        want_gap = int(run.gap and run.consumed == 0)
        gap_reset = bool(want_gap)
        if user["offset"] != want_offset or seen != want or user["gap"] != want_gap or \
                len(want) != count:
            self.error(f"{name}: drain {run.index} beat at {user['offset']} of {count} bytes gap "
                       f"{user['gap']}, expected offset {want_offset} gap {want_gap}"
                       f"{'' if seen == want else ', bytes differ'}")
        run.consumed += count
        ends = user["end_of_stream"] or user["abort"]
        if ends:
            if run.consumed != len(run.data) or run.end is None or \
                    user["end_of_stream"] != int(run.end == "end_of_stream"):
                self.error(f"{name}: drain {run.index} ends at {run.offset + run.consumed}, "
                           f"expected {run.end} at {run.stop}")
            if not beat.last:
                self.error(f"{name}: burst continues past the end of the stream")
        if run.consumed >= len(run.data) and (run.end is None or ends):
            queue.popleft()
        data += seen
        return gap_reset

    def burst(self, burst, replay_length, epoch=0):
        self.bursts += 1
        key = burst.key
        name = f"lane {burst.lane} burst {burst.index} flow {key[0]:#x} dir {key[1]}"
        queue = self.expected.get(key)
        if not queue:
            self.error(f"{name}: no payload expected for the direction")
            return
        if isinstance(queue[0], DrainRun):
            first = queue[0]
            first_gap = first.gap and first.consumed == 0
            first_offset = first.offset + first.consumed
        else:
            first = queue[0][0]
            first_gap = first.gap
            first_offset = first.offset
            if queue[0][1] != 0:
                self.error(f"{name}: starts inside packet {first.index}")

        # data beats, one per input beat for cut-through packets, by bytes for drains
        data = bytearray()
        gap_reset = None
        for beat in burst.beats:
            if not queue:
                self.error(f"{name}: more data beats than payload")
                break
            if isinstance(queue[0], DrainRun):
                if self._drain_beat(name, queue, beat, data):
                    gap_reset = len(data) - keep_bytes(beat.keep)[0]
                continue
            packet, index, value, keep, last = queue.popleft()
            user = beat.user
            count = keep_bytes(keep)[0]
            offset = packet.offset + index * BEAT_BYTES
            want_gap = int(packet.gap and index == 0)
            want_eos = int(packet.end_of_stream and last)
            want_abort = int(packet.abort and last)
            seen_data = beat.data & ((1 << (8 * count)) - 1)
            if (beat.keep, seen_data, user["offset"], user["gap"], user["end_of_stream"],
                    user["abort"]) != (keep, value, offset, want_gap, want_eos, want_abort):
                self.error(f"{name}: beat {index} of packet {packet.index}: keep {beat.keep:#x} "
                           f"offset {user['offset']} gap {user['gap']} eos "
                           f"{user['end_of_stream']} abort {user['abort']}, expected keep "
                           f"{keep:#x} offset {offset} gap {want_gap} eos {want_eos} abort "
                           f"{want_abort}{'' if seen_data == value else ', data differs'}")
            if want_gap:
                gap_reset = len(data)
            data += value.to_bytes(BEAT_BYTES, "little")[:count]
            if beat.last and not last:
                self.error(f"{name}: tlast inside packet {packet.index}")
            if (want_eos or want_abort) and not beat.last:
                self.error(f"{name}: burst continues past the end of the stream")

        mode = burst.mode
        slot = self.slot(key)
        slot.modes.add(mode)
        self.mode_log.setdefault(burst.lane, []).append((burst.start, mode))
        header = burst.header
        # the slot holds data only from a burst of the same mode epoch
        same_epoch = slot.epoch == epoch
        if mode == "context":
            empty = slot.mode != "context" or not same_epoch
            if empty:
                if not header.user["fresh"] or header.data:
                    self.error(f"{name}: context beat not fresh, slot is empty (slot "
                               f"{slot.mode}, epoch {slot.epoch}, burst epoch {epoch})")
            elif header.user["fresh"] or header.data != slot.context:
                self.error(f"{name}: context beat is not the context returned after the "
                           f"previous burst")
            slot.mode = "context"
            slot.epoch = epoch
            slot.context = burst.context
            slot.contexts.append(burst.context)
            slot.history = bytearray()
        else:
            if slot.mode != "replay" or not same_epoch:
                slot.history = bytearray()
            length = min(replay_length, REPLAY_MAX)
            replay = 0 if first_gap else min(length, len(slot.history))
            if replay == 0:
                if header is not None:
                    self.error(f"{name}: replay beat of {keep_bytes(header.keep)[0]} bytes, "
                               f"none expected")
            elif header is None:
                self.error(f"{name}: no replay beat, expected {replay} bytes")
            else:
                want = bytes(slot.history[-replay:])
                held = header.data.to_bytes(BEAT_BYTES, "little")[:keep_bytes(header.keep)[0]]
                if header.keep != (1 << replay) - 1 or held != want or \
                        header.user["offset"] != first_offset - replay:
                    self.error(f"{name}: replay beat of {keep_bytes(header.keep)[0]} bytes at "
                               f"{header.user['offset']}, expected {replay} bytes at "
                               f"{first_offset - replay}"
                               f"{'' if held == want else ', bytes differ'}")
            slot.mode = "replay"
            slot.epoch = epoch
            if gap_reset is not None:
                slot.history = bytearray()
                data = data[gap_reset:]
            slot.history = (slot.history + data)[-REPLAY_MAX:]

    def outstanding(self):
        return {key: len(queue) for key, queue in self.expected.items() if queue}

    def drain_outstanding(self):
        return {key: sum(len(item.data) - item.consumed for item in queue
                         if isinstance(item, DrainRun))
                for key, queue in self.expected.items()
                if any(isinstance(item, DrainRun) for item in queue)}

    def check_slot_writes(self, writes, base, keys):
        addresses = {slot_address(base, flow & ((1 << L.HANDLE_W) - 1), direction):
                     (flow, direction) for flow, direction in keys}
        for _, addr, data, strb in writes:
            key = addresses.get(addr)
            if key is None:
                self.error(f"slot write at {addr:#x} for no direction")
                continue
            if strb != (1 << SLOT_BYTES) - 1:
                self.error(f"slot write at {addr:#x} with strobes {strb:#x}")
            slot = self.slots.get(key)
            if slot is not None and slot.modes == {"context"} and data not in slot.contexts:
                self.error(f"slot write at {addr:#x} holds no context of flow {key[0]:#x} "
                           f"dir {key[1]}")
