from cro_model import layout as L
from cro_model.scanner_model import FULL_KEEP, Beat, ScannerLane


class Signal:
    def __init__(self):
        self.value = 0


class Ports:
    def __getattr__(self, name):
        signal = Signal()
        setattr(self, name, signal)
        return signal


def user(kind, offset=0, fresh=0, flow_id=5, direction=0):
    return {"flow_id": flow_id, "dir": direction, "offset": offset, "gap": 0, "kind": kind,
            "fresh": fresh, "end_of_stream": 0, "abort": 0}


def burst(lane, cycle, offset, context, fresh, length=10):
    lane._beat(Beat(cycle, context, FULL_KEEP, 0, user(L.BEAT_CONTEXT, offset, fresh)))
    lane._beat(Beat(cycle + 1, 0x41, (1 << length) - 1, 1, user(L.BEAT_DATA, offset)))

    # the context comes back before the next burst
    lane.pending.clear()
    lane.streams[(5, 0)].owed = False
    return offset + length


def test_fresh_context_where_one_was_owed():
    lane = ScannerLane(Ports(), 0, 1)
    offset = burst(lane, 10, 0, 0, 1)
    assert lane.errors == []
    burst(lane, 200, offset, 0, 1)
    assert any("fresh context beat, the context returned" in text for text in lane.errors)


def test_returned_context_and_mode_change():
    lane = ScannerLane(Ports(), 0, 1)
    offset = burst(lane, 10, 0, 0, 1)
    stream = lane.streams[(5, 0)]
    offset = burst(lane, 200, offset, stream.context, 0)
    assert lane.errors == []

    # a change of SCAN.MODE since the last context burst makes the next one fresh
    lane.mode_flips = lambda: [300]
    burst(lane, 400, offset, 0, 1)
    assert lane.errors == []
