END_OF_STREAM = "end_of_stream"
ABORT = "abort"


class Run:
    __slots__ = ("offset", "data", "gap")

    def __init__(self, offset, data, gap):
        self.offset = offset
        self.data = bytearray(data)
        self.gap = gap

    @property
    def end(self):
        return self.offset + len(self.data)

    def __repr__(self):
        return f"Run({self.offset}, {len(self.data)} bytes, gap={self.gap})"


class Stream:
    """Expected scanner stream of one direction: gap-separated runs and the way it ends."""

    def __init__(self, lane):
        self.lane = lane
        self.runs = []
        self.end = None
        self.end_offset = None
        self.cause = None
        self.gap_bytes = 0

    @property
    def delivered_end(self):
        return self.runs[-1].end if self.runs else 0

    @property
    def delivered_bytes(self):
        return sum(len(run.data) for run in self.runs)

    @property
    def ended(self):
        return self.end is not None

    def deliver(self, offset, data):
        if self.ended:
            raise AssertionError(f"model delivers offset {offset} after the stream ended")
        if not data:
            return
        position = self.delivered_end
        if offset < position:
            raise AssertionError(f"model delivers offset {offset} behind {position}")
        if offset > position:
            self.gap_bytes += offset - position
            self.runs.append(Run(offset, data, True))
        elif self.runs:
            self.runs[-1].data += data
        else:
            self.runs.append(Run(offset, data, False))

    def finish(self, kind, offset=None, cause=None):
        if self.ended:
            return
        self.end = kind
        self.cause = cause
        self.end_offset = self.delivered_end if offset is None else offset

    def byte_at(self, offset):
        for run in self.runs:
            if run.offset <= offset < run.end:
                return run.data[offset - run.offset]
        return None

    def summary(self):
        end = f", {self.end} at {self.end_offset}" if self.ended else ""
        return f"lane {self.lane}, runs {self.runs}{end}"


def runs_from_beats(beats):
    """Folds observed data beats (offset, data, gap) into runs, reporting order errors."""
    runs = []
    errors = []
    position = 0
    for offset, data, gap in beats:
        if gap:
            if offset <= position and runs:
                errors.append(f"gap beat at offset {offset} does not lie after {position}")
        elif offset != position:
            errors.append(f"data beat at offset {offset}, expected {position}")
        if data:
            if runs and not gap and offset == runs[-1].end:
                runs[-1].data += data
            else:
                runs.append(Run(offset, data, bool(gap)))
        position = max(position, offset + len(data))
    return runs, errors


def compare_runs(expected, seen):
    """Returns the first difference between two run lists as text, or None."""
    for index, (want, got) in enumerate(zip(expected, seen)):
        if want.offset != got.offset or want.gap != got.gap:
            return (f"run {index}: expected offset {want.offset} gap {int(want.gap)}, "
                    f"seen offset {got.offset} gap {int(got.gap)}")
        if want.data != got.data:
            limit = min(len(want.data), len(got.data))
            first = next((i for i in range(limit) if want.data[i] != got.data[i]), limit)
            return (f"run {index} at offset {want.offset}: {len(want.data)} bytes expected, "
                    f"{len(got.data)} seen, first difference at offset {want.offset + first}")
    if len(expected) != len(seen):
        extra = expected[len(seen):] or seen[len(expected):]
        which = "missing" if len(expected) > len(seen) else "unexpected"
        return f"{which} runs {extra}"
    return None
