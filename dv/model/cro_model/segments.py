from . import layout as L

BLOCK_BYTES = 256
SEGMENT_LIMIT = 8
LEAF_ENTRIES = 31
ROOT_ENTRIES = 31

# in-order packets narrow or fill the hole before the first segment, out-of-order ones start a
# new segment or prepend, append or merge
NARROW = "narrow"
FILL = "fill"
NEW = "new"
PREPEND = "prepend"
APPEND = "append"
MERGE = "merge"
OVERLAP = "overlap"
CASES = (NARROW, FILL, PREPEND, APPEND, MERGE)


def append_blocks(blocks, length):
    """Bytes appended to a segment continue in the free space of its last block."""
    added = 0
    if blocks and length:
        first, count = blocks[-1]
        take = min(BLOCK_BYTES - first - count, length)
        blocks[-1][1] += take
        length -= take
    while length:
        take = min(BLOCK_BYTES, length)
        blocks.append([0, take])
        added += 1
        length -= take
    return added


def prepend_blocks(blocks, length):
    """Prepended bytes end at a block boundary, so the new first block may start part-way."""
    count = -(-length // BLOCK_BYTES)
    if not count:
        return 0
    head = length - BLOCK_BYTES * (count - 1)
    blocks[:0] = [[BLOCK_BYTES - head, head]] + [[0, BLOCK_BYTES] for _ in range(count - 1)]
    return count


def packed_leaves(count):
    full, rest = divmod(count, LEAF_ENTRIES)
    return [LEAF_ENTRIES] * full + ([rest] if rest else [])


def append_leaves(leaves, count):
    """New blocks at the end fill the tail leaf before a leaf is added."""
    if leaves and count:
        take = min(LEAF_ENTRIES - leaves[-1], count)
        leaves[-1] += take
        count -= take
    leaves += packed_leaves(count)


class Segment:
    __slots__ = ("start", "data", "blocks", "leaves")

    def __init__(self, start, data, blocks=None, leaves=None):
        self.start = start
        self.data = bytearray(data)
        if blocks is None:
            blocks = []
            append_blocks(blocks, len(data))
        self.blocks = blocks
        self.leaves = packed_leaves(len(blocks)) if leaves is None else leaves

    @property
    def end(self):
        return self.start + len(self.data)

    def check_blocks(self):
        held = sum(count for _, count in self.blocks)
        if held != len(self.data):
            raise AssertionError(f"segment at {self.start}: {held} block bytes for "
                                 f"{len(self.data)} stored")
        for first, count in self.blocks:
            if count < 1 or first < 0 or first + count > BLOCK_BYTES:
                raise AssertionError(f"segment at {self.start}: block [{first}, +{count}]")

    def __repr__(self):
        return f"Segment({self.start}..{self.end}, {len(self.blocks)} blocks)"


class Plan:
    """What a store of one packet would do to a direction's segments."""

    __slots__ = ("offset", "data", "touched", "merged", "new_blocks", "count_after",
                 "cases", "overlap_first", "overlap_bytes", "overlap_span", "differ")

    def __repr__(self):
        return (f"Plan({self.offset}+{len(self.data)}, cases {sorted(self.cases)}, "
                f"new blocks {self.new_blocks}, segments after {self.count_after})")


class SegmentArray:
    """The out-of-order segments of one direction, sorted, disjoint and non-adjacent."""

    def __init__(self):
        self.segments = []

    def __bool__(self):
        return bool(self.segments)

    @property
    def blocks(self):
        return sum(len(segment.blocks) for segment in self.segments)

    def touching(self, start, end):
        return [index for index, segment in enumerate(self.segments)
                if segment.start <= end and segment.end >= start]

    def plan(self, offset, data, policy):
        end = offset + len(data)
        plan = Plan()
        plan.offset = offset
        plan.data = bytes(data)
        plan.touched = self.touching(offset, end)
        plan.count_after = len(self.segments) - len(plan.touched) + 1
        plan.cases = set()

        # overlapped bytes and their compare
        overlap = []
        differ = False
        for index in plan.touched:
            segment = self.segments[index]
            low = max(offset, segment.start)
            high = min(end, segment.end)
            if low < high:
                overlap.append((low, high))
                stored = segment.data[low - segment.start:high - segment.start]
                if stored != plan.data[low - offset:high - offset]:
                    differ = True
        plan.overlap_bytes = sum(high - low for low, high in overlap)
        plan.overlap_first = overlap[0][0] if overlap else None
        plan.overlap_span = overlap[-1][1] - overlap[0][0] if overlap else 0
        plan.differ = differ

        # the merged segment with its blocks
        if not plan.touched:
            plan.merged = Segment(offset, data)
            plan.new_blocks = len(plan.merged.blocks)
            plan.cases.add(NEW)
            return plan
        first = self.segments[plan.touched[0]]
        last = self.segments[plan.touched[-1]]
        blocks = [list(block) for block in first.blocks]
        leaves = list(first.leaves)
        body = bytearray(first.data)
        start = first.start
        before = 0
        if offset < first.start:
            before = first.start - offset
            added = prepend_blocks(blocks, before)
            self._prepend_leaves(leaves, added)
            body[:0] = plan.data[:before]
            start = offset
            plan.cases.add(PREPEND)
        for left, right in zip(plan.touched, plan.touched[1:]):
            hole_start = self.segments[left].end
            following = self.segments[right]
            append_leaves(leaves, append_blocks(blocks, following.start - hole_start))
            body += plan.data[hole_start - offset:following.start - offset]
            blocks += [list(block) for block in following.blocks]
            body += following.data
            self._merge_leaves(leaves, following.leaves)
            plan.cases.add(MERGE)
        if end > last.end:
            append_leaves(leaves, append_blocks(blocks, end - last.end))
            body += plan.data[last.end - offset:]
            plan.cases.add(APPEND)
        if not plan.cases:
            plan.cases.add(OVERLAP)

        # last-wins replaces the overlapped bytes in place
        if policy == L.POLICY_LAST_WINS:
            for low, high in overlap:
                body[low - start:high - start] = plan.data[low - offset:high - offset]
        plan.merged = Segment(start, body, blocks, leaves)
        plan.new_blocks = len(blocks) - sum(len(self.segments[index].blocks)
                                            for index in plan.touched)
        return plan

    @staticmethod
    def _prepend_leaves(leaves, count):
        """Blocks in front go into the first leaf where they fit, and otherwise into new leaves
        ahead of it, all full but the first."""
        if leaves[0] + count <= LEAF_ENTRIES:
            leaves[0] += count
            return
        leaves[:0] = packed_leaves(count)[::-1]

    @staticmethod
    def _merge_leaves(leaves, following):
        """The first leaf of the next segment is packed behind the tail leaf where it fits."""
        if leaves[-1] + following[0] <= LEAF_ENTRIES:
            leaves[-1] += following[0]
            following = following[1:]
        leaves += following

    def apply(self, plan):
        if plan.touched:
            del self.segments[plan.touched[0]:plan.touched[-1] + 1]
            position = plan.touched[0]
        else:
            position = sum(1 for segment in self.segments if segment.start < plan.offset)
        self.segments.insert(position, plan.merged)
        self.check()

    def take_head(self, point):
        """Removes the first segment when the in-order point has reached it."""
        if self.segments and self.segments[0].start <= point:
            head = self.segments.pop(0)
            return head
        return None

    def check(self):
        previous = None
        for segment in self.segments:
            if not segment.data:
                raise AssertionError(f"empty segment at {segment.start}")
            if previous is not None and segment.start <= previous.end:
                raise AssertionError(f"segments {previous} and {segment} are not sorted, "
                                     f"disjoint and non-adjacent")
            segment.check_blocks()
            previous = segment
        if len(self.segments) > SEGMENT_LIMIT:
            raise AssertionError(f"{len(self.segments)} segments")

    def byte_map(self):
        return {segment.start + index: value for segment in self.segments
                for index, value in enumerate(segment.data)}
