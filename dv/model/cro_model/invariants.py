from . import layout as L
from .streams import Run

ACCEPTED_REASONS = (L.REASON_NONE, L.REASON_OTHER_LANE)


def observed_runs(raw_runs):
    """Runs of a scanner-model stream ([offset, bytes] pairs) as Run objects, empty ones dropped."""
    runs = []
    end = 0
    for offset, data in raw_runs:
        if data:
            runs.append(Run(offset, data, offset != end))
        end = offset + len(data)
    return runs


def uncovered(low, high, ranges):
    """Parts of [low, high) outside every (start, end) of ranges."""
    parts = []
    for start, end in sorted(ranges):
        if end <= low or start >= high:
            continue
        if start > low:
            parts.append((low, start))
        low = max(low, end)
    if low < high:
        parts.append((low, high))
    return parts


def check_delivery(accepted, runs, ended, allow_pending, buffered=None):
    """Every accepted byte is delivered once, in order, or lies under a gap marker.

    accepted holds (offset, length) ranges of payload that the block took for the direction,
    runs the delivered runs in arrival order. Where bytes may still be pending, buffered gives
    the (start, end) ranges that the direction still holds, and a pending byte outside them
    is lost."""
    errors = []
    end = 0
    for run in runs:
        if run.offset < end:
            errors.append(f"offset {run.offset} delivered again or out of order (end {end})")
        end = max(end, run.end)

    position = runs[-1].end if runs else 0
    for offset, length in accepted:
        stop = offset + length
        if stop <= position:
            continue
        if ended:
            errors.append(f"accepted bytes {max(offset, position)}..{stop} neither delivered "
                          f"nor under a gap, the stream ended at {position}")
        elif not allow_pending:
            errors.append(f"accepted bytes {max(offset, position)}..{stop} not delivered "
                          f"(delivered up to {position})")
        elif buffered is not None:
            for low, high in uncovered(max(offset, position), stop, buffered):
                errors.append(f"accepted bytes {low}..{high} neither delivered, under a gap "
                              f"nor buffered (delivered up to {position})")
    return errors
