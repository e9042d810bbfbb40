import copy

from . import layout as L
from .streams import ABORT, Stream

MASK32 = 0xFFFFFFFF
SEGMENT_LIMIT = 8


class NotModelled(Exception):
    """Raised when traffic reaches behaviour that the model does not cover."""


class Side:
    """What the model keeps for one direction beside its record half."""

    def __init__(self):
        self.stream = None
        self.buffer = {}
        self.fin_offset = None

    def segments(self):
        runs = []
        for offset in sorted(self.buffer):
            if runs and runs[-1][1] == offset:
                runs[-1][1] += 1
                runs[-1][2].append(self.buffer[offset])
            else:
                runs.append([offset, offset + 1, bytearray([self.buffer[offset]])])
        return runs

    def segment_count(self):
        return len(self.segments())


class Flow:
    def __init__(self, number, key, fields):
        self.number = number
        self.key = key
        self.fields = fields
        self.sides = [Side(), Side()]
        self.alive = True

    def direction(self, index):
        return self.fields[f"dir{index}"]

    def offset_of(self, index, seq):
        return (seq - self.direction(index)["isn"] - 1) & MASK32

    def stream(self, index, lane=None):
        side = self.sides[index]
        if side.stream is None:
            if lane is None:
                lane = self.direction(index)["lane"]
            side.stream = Stream(lane)
        return side.stream

    def open_streams(self):
        return [side.stream for side in self.sides
                if side.stream is not None and not side.stream.ended]

    def __repr__(self):
        return f"Flow#{self.number}"


class SegmentStore:
    """Out-of-order store of one direction, kept as a byte map over stream offsets."""

    def __init__(self, flow, index, policy):
        self.flow = flow
        self.index = index
        self.side = flow.sides[index]
        self.policy = policy

    def place(self, offset, data):
        """Overlays a packet. Returns (stored, differ_event_fields or None)."""
        buffer = self.side.buffer
        overlap = [position for position in range(offset, offset + len(data))
                   if position in buffer]
        trial = set(buffer)
        trial.update(range(offset, offset + len(data)))
        if _run_count(trial) > SEGMENT_LIMIT:
            return False, None
        differ = None
        if overlap:
            if any(buffer[position] != data[position - offset] for position in overlap):
                differ = (overlap[0], len(overlap))
        for position, value in enumerate(data, offset):
            if position in buffer and self.policy == L.POLICY_FIRST_WINS:
                continue
            buffer[position] = value
        return True, differ

    def take_ready(self, point):
        """Removes and returns the bytes contiguous from the in-order point."""
        buffer = self.side.buffer
        out = bytearray()
        while point + len(out) in buffer:
            out.append(buffer.pop(point + len(out)))
        return out


def _run_count(positions):
    count = 0
    previous = None
    for position in sorted(positions):
        if previous is None or position != previous + 1:
            count += 1
        previous = position
    return count


def flush_side(flow, index):
    """Delivers the buffered segments of a direction with gap markers over the holes."""
    side = flow.sides[index]
    if not side.buffer:
        return 0
    stream = flow.stream(index)
    for start, end, data in side.segments():
        stream.deliver(start, bytes(data))
    side.buffer.clear()
    direction = flow.direction(index)
    direction["next_seq"] = (direction["isn"] + 1 + stream.delivered_end) & MASK32
    direction["seg_valid"] = 0
    return 1


def end_streams(flow, kind=ABORT, cause=None):
    for index in (0, 1):
        stream = flow.sides[index].stream
        if stream is not None and not stream.ended:
            stream.finish(kind, cause=cause)


def fresh_fields(key, number):
    fields = L.flow_fields_t.zero()
    fields["valid"] = 1
    fields["key"] = copy.deepcopy(key)
    fields["flow_id"] = {"gen": 0, "handle": number & ((1 << L.HANDLE_W) - 1)}
    return fields

