import copy

from . import layout as L
from .segments import SegmentArray
from .streams import ABORT, Stream

MASK32 = 0xFFFFFFFF


class NotModelled(Exception):
    """Raised when traffic reaches behaviour that the model does not cover."""


class Side:
    """What the model keeps for one direction beside its record half."""

    def __init__(self):
        self.stream = None
        self.array = SegmentArray()
        self.fin_offset = None
        self.drains = 0
        # bytes skipped under a gap marker that the record keeps, which no counter sees
        self.owed = 0

    def segments(self):
        return [[segment.start, segment.end, segment.data] for segment in self.array.segments]

    def segment_count(self):
        return len(self.array.segments)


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


def flush_side(flow, index):
    """Delivers the buffered segments of a direction with gap markers over the holes."""
    side = flow.sides[index]
    if not side.array:
        return 0
    stream = flow.stream(index)
    for segment in side.array.segments:
        stream.deliver(segment.start, bytes(segment.data))
    side.array.segments.clear()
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

