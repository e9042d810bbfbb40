import copy

from . import layout as L
from .flows import NotModelled
from .segments import SEGMENT_LIMIT, Segment, SegmentArray


class Drain:
    """Bytes of one direction committed to one drain, in stream offsets."""

    __slots__ = ("segment", "gap", "end_of_stream", "abort", "dying", "first_stop",
                 "pushed", "popped", "leafless")

    def __init__(self, segment, gap, leafless=False):
        self.segment = segment
        self.gap = gap
        self.leafless = leafless
        self.end_of_stream = 0
        self.abort = 0
        self.dying = 0
        self.first_stop = segment.end
        self.pushed = False
        self.popped = False

    @property
    def start(self):
        return self.segment.start

    @property
    def stop(self):
        return self.segment.end

    @property
    def blocks(self):
        return len(self.segment.blocks)

    def __repr__(self):
        flags = "".join(name for name, value in (("g", self.gap), ("e", self.end_of_stream),
                                                  ("a", self.abort), ("d", self.dying)) if value)
        return f"Drain({self.start}..{self.stop} {flags})"


class Outcome:
    """What the unit must answer to one operation, in stream offsets."""

    def __init__(self, label):
        self.label = label
        self.action = L.ACTION_NONE
        self.reason = L.REASON_NONE
        self.next_offset = None
        self.seg_valid = None
        self.gap = None
        self.end_of_stream = 0
        self.count_needed = 0
        self.events = []
        self.cut = None
        self.blocks = 0
        self.needs_array = False
        self.refusal = None
        self.finished = False
        self.trim = 0

    def __repr__(self):
        return (f"{self.label}: action {self.action} reason {self.reason} next "
                f"{self.next_offset} seg_valid {self.seg_valid} events {self.events}")


class DirectionModel:
    """One direction as cro_seg keeps it: out-of-order segments beyond the in-order point and a
    queue of drains before it. Offsets count from the first byte after the SYN."""

    def __init__(self, quota, lane):
        self.quota = quota
        self.lane = lane
        self.point = 0
        self.committed = 0
        self.segments = SegmentArray()
        self.drains = []
        self.fin = None
        self.ended = False
        self.array = False
        self.expect = {}

    def copy(self):
        return copy.deepcopy(self)

    # state
    @property
    def blocks(self):
        return self.segments.blocks + sum(drain.blocks for drain in self.drains)

    def holds(self):
        # a stream end reads no array
        return bool(self.segments) or any(not drain.leafless for drain in self.drains)

    def record_seg_valid(self):
        """seg_valid after an operation, or None when it depends on whether the direction's
        last plan has been reported: an array that owes only a gap marker, or whose stream has
        ended, is returned then."""
        if self.holds():
            return 1
        if (self.committed != self.point or self.ended) and self.array:
            return None
        return int(self.array)

    def check(self):
        self.segments.check()
        if self.segments and self.segments.segments[0].start <= self.point:
            raise AssertionError(f"segment {self.segments.segments[0]} before the in-order "
                                 f"point {self.point}")
        if len(self.segments.segments) > SEGMENT_LIMIT:
            raise AssertionError("more than eight segments")

    def commit(self, start, data):
        for index, value in enumerate(data):
            offset = start + index
            if offset in self.expect and self.expect[offset] != value:
                raise AssertionError(f"offset {offset} committed twice with different bytes")
            self.expect[offset] = value

    def _gap_before(self, start):
        return int(start != self.committed)

    def _new_drain(self, segment):
        drain = Drain(segment, self._gap_before(segment.start))
        self.commit(segment.start, segment.data)
        self.committed = segment.end
        self.drains.append(drain)
        return drain

    def _extend_tail(self, segment):
        tail = self.drains[-1]
        added = segment.data[tail.stop - segment.start:]
        self.commit(tail.stop, added)
        tail.segment = segment
        self.committed = segment.end

    def _settle_fin(self):
        if self.fin is not None and self.point == self.fin and not self.ended:
            self.point += 1
            self.ended = True
            if self.drains:
                self.drains[-1].end_of_stream = 1
            return True
        return False

    def _join(self, segment):
        if self.drains and self.drains[-1].stop == segment.start:
            tail = self.drains[-1].segment
            self._extend_tail(Segment(tail.start, tail.data + segment.data,
                                      tail.blocks + segment.blocks))
        else:
            self._new_drain(segment)
        self.point = segment.end

    def _deliverable(self):
        """The head segment joins the drain queue when the in-order point reaches it."""
        head = self.segments.segments[0] if self.segments else None
        if head is not None and head.start <= self.point:
            self.segments.segments.pop(0)
            self._join(head)
        self._settle_fin()

    def flush(self, abort=False, dying=False):
        """Every segment becomes a drain with a gap marker over each hole."""
        for segment in list(self.segments.segments):
            self._join(segment)
        self.segments.segments = []
        self._settle_fin()
        if dying:
            for drain in self.drains:
                drain.dying = 1
        if abort and not self.ended and self.drains:
            self.drains[-1].abort = 1
            self.ended = True

    # operations
    def data(self, offset, payload, fin, port, policy, free_blocks=None, free_arrays=None,
             datagram=False):
        """Alternatives for one SEG_DATA, or for a SEG_DATAGRAM with datagram set, each as
        (outcome, model after it). A datagram is never cut through and, stored whatever port it
        completed on, never takes REASON_OTHER_LANE."""
        outcomes = []
        for variant in self._variants(offset, payload, fin, port, datagram):
            model = self.copy()
            outcome = model._data(offset, payload, fin, port, policy, variant, datagram)
            if outcome is not None:
                outcome.label = variant
                outcomes.append((outcome, model))
        return outcomes

    def _variants(self, offset, payload, fin, port, datagram=False):
        variants = ["stored"]
        end = offset + len(payload)
        head = self.segments.segments[0] if self.segments else None
        in_order = offset == self.point
        if in_order and port == self.lane and not self.drains and not datagram:
            if head is None or end < head.start:
                return ["cut"] if self.committed == self.point else ["cut", "stored", "refused"]
            if end == head.start:
                # with a gap owed, the fill may also be stored and drained with the gap
                return ["cut_fill"] if self.committed == self.point else ["cut_fill", "stored"]
            raise NotModelled("in-order packet on its lane overlapping the first segment")
        return variants + ["refused"]

    def _data(self, offset, payload, fin, port, policy, variant, datagram=False):
        outcome = Outcome(variant)
        end = offset + len(payload)
        start_point = self.point

        # cut through
        if variant in ("cut", "cut_fill"):
            outcome.action = L.ACTION_CUT
            outcome.gap = self._gap_before(offset)
            self.commit(offset, payload)
            self.committed = end
            outcome.cut = (offset, bytes(payload))
            self.point = end
            if variant == "cut_fill":
                outcome.count_needed = 1
                self._deliverable()
            if fin:
                self.fin = end
            if self._settle_fin():
                outcome.end_of_stream = 1
            outcome.next_offset = self.point
            outcome.seg_valid = self.record_seg_valid()
            return outcome

        # ninth hole is checked before the quota
        array = SegmentArray()
        array.segments = list(self.segments.segments)
        plan = array.plan(offset, payload, policy)
        in_order = offset == self.point
        joins_drain = in_order and bool(self.drains) and self.drains[-1].stop == offset
        if not plan.touched and not joins_drain and self._entries_full(in_order):
            if variant != "refused":
                return None
            outcome.reason = L.REASON_NO_BUFFER
            outcome.events.append((L.EVENT_NINTH_HOLE, offset, None))
            outcome.refusal = "ninth"
            self._skip(offset, end, fin)
            outcome.next_offset = self.point
            outcome.seg_valid = self.record_seg_valid()
            return outcome
        blocks = self._blocks_needed(offset, payload, plan, joins_drain)

        # Only segments after the in-order point count against the quota, so a packet at or
        # before the point is never held to it. A flush that moves the point raises the event,
        # and the packet is then decided again against the new point if it ends after it.
        if offset > self.point and self.segments.blocks + blocks > self.quota:
            if not self.segments:
                return self._refused(outcome, variant, "quota", offset, end, fin)
            outcome.events.append((L.EVENT_QUOTA_FLUSH, start_point, self.blocks))
            self.flush()
            if end <= self.point:
                if variant != "refused":
                    return None
                outcome.reason = L.REASON_OLD_DATA
                outcome.refusal = "old"
                outcome.next_offset = self.point
                outcome.seg_valid = self.record_seg_valid()
                return outcome
            if offset < self.point:
                # bytes before the new point are trimmed, the rest are in order
                outcome.trim = self.point - offset
                payload = payload[self.point - offset:]
                offset = self.point
            array = SegmentArray()
            array.segments = list(self.segments.segments)
            plan = array.plan(offset, payload, policy)
            in_order = offset == self.point
            joins_drain = in_order and bool(self.drains) and self.drains[-1].stop == offset
            if not plan.touched and not joins_drain and self._entries_full(in_order):
                if variant != "refused":
                    return None
                outcome.reason = L.REASON_NO_BUFFER
                outcome.events.append((L.EVENT_NINTH_HOLE, offset, None))
                outcome.refusal = "ninth"
                self._skip(offset, end, fin)
                outcome.next_offset = self.point
                outcome.seg_valid = self.record_seg_valid()
                return outcome
            blocks = self._blocks_needed(offset, payload, plan, joins_drain)
            if self.segments.blocks + blocks > self.quota:
                return self._refused(outcome, variant, "quota", offset, end, fin)
        outcome.blocks = blocks
        outcome.needs_array = not self.array

        # refusals take nothing
        if variant == "refused":
            if not blocks and not outcome.needs_array:
                return None
            return self._refused(outcome, variant, "pool", offset, end, fin)

        # stored
        outcome.action = L.ACTION_STORE
        if in_order and port != self.lane and not datagram:
            outcome.reason = L.REASON_OTHER_LANE
        self.array = True
        if plan.differ:
            outcome.events.append((L.EVENT_RETRANS_DIFFER, plan.overlap_first,
                                   plan.overlap_bytes | (int(policy) << 14)))
        if joins_drain:
            tail = self.drains[-1]
            merged = SegmentArray()
            merged.segments = [tail.segment] + list(self.segments.segments)
            joined = merged.plan(offset, payload, policy)
            merged.apply(joined)
            self._extend_tail(merged.segments[0])
            self.segments.segments = merged.segments[1:]
            self.point = self.drains[-1].stop
        elif in_order:
            array.apply(plan)
            self.segments = array
            self.point = offset
            self._deliverable()
        else:
            array.apply(plan)
            self.segments = array
        if fin:
            self.fin = end
        self._deliverable()
        self._settle_fin()
        self.check()
        outcome.next_offset = self.point
        outcome.seg_valid = 1
        return outcome

    def _entries_full(self, in_order):
        """A new segment needs an entry. Queued drains hold entries as well, and every entry
        but a draining head counts as a hole, except for in-order bytes."""
        entries = len(self.segments.segments) + len(self.drains)
        holes = entries - int(bool(self.drains))
        return entries > SEGMENT_LIMIT or (not in_order and holes >= SEGMENT_LIMIT)

    def _skip(self, offset, end, fin=0):
        # Refused in-order bytes are skipped. The packet's fin, or a fin held where they end, ends
        # the stream on the drain of the last segment, or on a stream end when nothing is left.
        if not offset <= self.point < end:
            return
        self.point = end
        if fin and self.fin is None:
            self.fin = end
        while self.segments and self.segments.segments[0].start <= self.point:
            self._join(self.segments.segments.pop(0))
            self.point = max(self.point, end)
        was_ended = self.ended
        self._settle_fin()
        if self.ended and not was_ended and not self.drains:
            stream_end = Drain(Segment(self.committed, b"", []), 0, leafless=True)
            stream_end.end_of_stream = 1
            self.drains.append(stream_end)

    def _refused(self, outcome, variant, refusal, offset, end, fin=0):
        if variant != "refused":
            return None
        outcome.reason = L.REASON_NO_BUFFER
        outcome.refusal = refusal
        self._skip(offset, end, fin)
        outcome.next_offset = self.point
        outcome.seg_valid = self.record_seg_valid()
        return outcome

    def _blocks_needed(self, offset, payload, plan, joins_drain):
        if not joins_drain:
            return plan.new_blocks
        merged = SegmentArray()
        merged.segments = [self.drains[-1].segment] + list(self.segments.segments)
        return merged.plan(offset, payload, L.POLICY_FIRST_WINS).new_blocks

    def drain_end(self, stop):
        """A drain-done report: the head drain finishes when it reached the unit's stop."""
        outcome = Outcome("drain_end")
        if not self.drains or stop != self.drains[0].stop or not self.drains[0].popped:
            outcome.next_offset = self.point
            outcome.seg_valid = self.record_seg_valid()
            return outcome
        self.drains.pop(0)
        outcome.finished = True
        if not self.holds() and (self.committed == self.point or self.ended):
            self.array = False
        outcome.next_offset = self.point
        outcome.seg_valid = self.record_seg_valid()
        return outcome

    def pressure_flush(self):
        outcome = Outcome("flush")
        if self.segments:
            outcome.events.append((L.EVENT_PRESSURE_FLUSH, self.point, self.blocks))
        self.flush()
        outcome.next_offset = self.point
        outcome.seg_valid = self.record_seg_valid()
        return outcome

    def delete(self):
        self.flush(abort=True, dying=True)
        if not self.drains:
            self.array = False
        return bool(self.drains)
