from pathlib import Path

import cro_sim
from cro_model import layout as L
from cro_model.seg_unit_model import DirectionModel

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/buf/buf.f", "rtl/seg/seg.f",
           "dv/chk/common_chk.f", "dv/chk/buf_chk.f", "dv/chk/seg_chk.f",
           "dv/tests/unit/seg/tb.f"]

# a small array cache, so that segment arrays are written back and checked in DRAM
PARAMETERS = {"LINES": 4}

# ready lists of four as well, so that drains spill to the arrays
PIPE_PARAMETERS = {"LINES": 4, "READY_DEPTH": 4}


def test_seg_random():
    """Seeds 11 and 12 with 16 operations in flight and seed 13 with one. SEG_RANDOM_SEEDS,
    SEG_RANDOM_SERIAL_SEEDS and SEG_RANDOM_OPS select a longer sweep."""
    cro_sim.run("seg_random", "tb_cro_seg", SOURCES, "seg_random_tb", parameters=PARAMETERS,
                module_dir=HERE)


def test_seg_datagram():
    """SEG_DATAGRAM in order, out of order, into a hole, around differing buffered bytes under
    both policies, as a ninth hole and past the quota."""
    cro_sim.run("seg_datagram", "tb_cro_seg", SOURCES, "seg_datagram_tb", parameters=PARAMETERS,
                module_dir=HERE)


def test_seg_pipe():
    """Back-to-back requests on one array and on arrays that share a cache line. SEG_PIPE_SEEDS
    and SEG_PIPE_OPS select a longer sweep."""
    cro_sim.run("seg_pipe", "tb_cro_seg", SOURCES, "seg_pipe_tb", parameters=PIPE_PARAMETERS,
                module_dir=HERE, testcase=["one_array", "shared_line"])


def test_seg_pipe_rooms():
    """Admission while a held scanner fills the spill queue, the stream ends of a lane and the
    dying table."""
    cro_sim.run("seg_pipe_rooms", "tb_cro_seg", SOURCES, "seg_pipe_tb", parameters=PIPE_PARAMETERS,
                module_dir=HERE, testcase=["full_rooms"])


def payload(offset, length, version=0):
    return bytes((offset + index) * 7 + version & 0xFF for index in range(length))


def store(model, offset, length, port=0, policy=0, fin=0, version=0):
    outcomes = model.data(offset, payload(offset, length, version), fin, port, policy)
    outcome, after = outcomes[0]
    return outcome, after, [o.label for o, _ in outcomes]


def test_model_fill_cases():
    model = DirectionModel(quota=40, lane=0)

    # a new segment, a prepend ending at a block boundary, an append
    outcome, model, labels = store(model, 1000, 200)
    assert outcome.action == L.ACTION_STORE and outcome.blocks == 1 and labels[-1] == "refused"
    outcome, model, _ = store(model, 900, 100)
    assert model.segments.segments[0].blocks[0] == [156, 100] and outcome.blocks == 1
    outcome, model, _ = store(model, 1200, 100)
    assert outcome.blocks == 1 and model.segments.segments[0].end == 1300

    # a merge over the hole
    outcome, model, _ = store(model, 1500, 50)
    outcome, model, _ = store(model, 1250, 300, version=1)
    assert len(model.segments.segments) == 1 and outcome.events[0][0] == L.EVENT_RETRANS_DIFFER
    assert outcome.events[0][1:] == (1250, 100)

    # narrow, then a fill that makes the head deliverable
    outcome, model, labels = store(model, 0, 400)
    assert labels == ["cut"] and outcome.next_offset == 400
    datagram = model.data(400, payload(400, 10), 0, 0, 0, datagram=True)
    assert [outcome.label for outcome, _ in datagram] == ["stored", "refused"]
    outcome, model, labels = store(model, 400, 500)
    assert labels == ["cut_fill"] and outcome.count_needed and outcome.next_offset == 1550
    assert [(drain.start, drain.stop, drain.gap) for drain in model.drains] == [(900, 1550, 0)]

    # in-order bytes behind the drain join it, on either port
    outcome, model, labels = store(model, 1550, 10, port=1)
    assert outcome.reason == L.REASON_OTHER_LANE and model.drains[0].stop == 1560
    assert model.drain_end(1550).finished is False
    model.drains[0].popped = True
    assert model.drain_end(1560).finished and not model.holds()


def test_model_ninth_hole_and_quota():
    model = DirectionModel(quota=20, lane=0)
    for index in range(8):
        outcome, model, _ = store(model, 100 + 200 * index, 10)
    outcome, model, labels = store(model, 2000, 10)
    assert labels == ["refused"] and outcome.events == [(L.EVENT_NINTH_HOLE, 2000, None)]

    # a store past the quota flushes first, then is stored against the new point, because
    # flushed segments no longer count
    model = DirectionModel(quota=3, lane=0)
    for offset in (1000, 1400):
        outcome, model, _ = store(model, offset, 200)
    outcome, model, labels = store(model, 2000, 600)
    assert labels == ["stored", "refused"] and outcome.action == L.ACTION_STORE
    assert outcome.events == [(L.EVENT_QUOTA_FLUSH, 0, 2)] and outcome.next_offset == 1600
    assert [(drain.start, drain.stop, drain.gap) for drain in model.drains] == \
        [(1000, 1200, 1), (1400, 1600, 1)]
    assert [(segment.start, segment.end) for segment in model.segments.segments] == \
        [(2000, 2600)]

    # a packet across the new point is stored without its bytes before the point
    model = DirectionModel(quota=3, lane=0)
    outcome, model, _ = store(model, 2900, 200)
    outcome, model, _ = store(model, 2700, 100)
    outcome, model, labels = store(model, 3000, 800)
    assert labels == ["stored", "refused"] and outcome.action == L.ACTION_STORE
    assert outcome.events == [(L.EVENT_QUOTA_FLUSH, 0, 2)] and outcome.next_offset == 3800
    assert [(drain.start, drain.stop) for drain in model.drains] == [(2700, 2800), (2900, 3800)]

    # one wholly before the new point is old, and one that alone exceeds the quota is refused
    # after the flush
    for offset, length, refusal, point in ((500, 600, "old", 3100), (5000, 1100, "quota", 3100)):
        model = DirectionModel(quota=3, lane=0)
        outcome, model, _ = store(model, 2900, 200)
        outcome, model, _ = store(model, 2700, 100)
        outcome, model, labels = store(model, offset, length)
        assert labels == ["refused"] and outcome.refusal == refusal, (offset, labels)
        assert outcome.events == [(L.EVENT_QUOTA_FLUSH, 0, 2)] and outcome.next_offset == point

    # without a segment to flush there is no event
    model = DirectionModel(quota=3, lane=0)
    outcome, model, labels = store(model, 5000, 1100)
    assert labels == ["refused"] and outcome.refusal == "quota" and not outcome.events

    # a flush can leave queued drains, which hold entries of the array
    model = DirectionModel(quota=8, lane=0)
    for index in range(8):
        outcome, model, _ = store(model, 100 + 200 * index, 10)
    outcome, model, labels = store(model, 1510, 1800)
    assert labels == ["stored", "refused"] and len(model.drains) == 8
    assert outcome.events == [(L.EVENT_QUOTA_FLUSH, 0, 8)] and outcome.next_offset == 3310
    outcome, model, labels = store(model, 6000, 10)
    assert labels == ["stored", "refused"]
    outcome, model, labels = store(model, 7000, 10)
    assert labels == ["refused"] and outcome.refusal == "ninth"


def test_model_fin_and_delete():
    model = DirectionModel(quota=20, lane=0)
    outcome, model, _ = store(model, 500, 100, fin=1)
    outcome, model, _ = store(model, 0, 500, port=1)
    assert outcome.next_offset == 601 and model.ended
    assert model.drains[-1].end_of_stream and model.drains[-1].stop == 600

    # a delete flushes with gaps and ends the stream with abort
    model = DirectionModel(quota=20, lane=0)
    outcome, model, _ = store(model, 300, 100)
    assert model.delete()
    assert [(d.start, d.gap, d.abort, d.dying) for d in model.drains] == [(300, 1, 1, 1)]


def test_model_fin_reached():
    # a fin without payload held at 1081, set directly because the model keeps no empty
    # segment, then reached by a cut and by refused bytes without a fin
    model = DirectionModel(quota=20, lane=0)
    model.point = model.committed = 100
    model.array = True
    model.fin = 1081
    outcomes = dict((o.label, (o, m)) for o, m in model.data(100, payload(100, 981), 0, 0, 0))
    outcome, after = outcomes["cut"]
    assert outcome.end_of_stream and outcome.next_offset == 1082 and after.ended
    assert not after.drains
    outcomes = dict((o.label, (o, m)) for o, m in model.data(100, payload(100, 981), 0, 1, 0))
    outcome, after = outcomes["refused"]
    assert outcome.next_offset == 1082 and after.ended
    assert [(d.start, d.end_of_stream) for d in after.drains] == [(100, 1)]


def test_model_gap_behind_drain():
    model = DirectionModel(quota=3, lane=0)
    outcome, model, _ = store(model, 100, 100)
    outcome, model, _ = store(model, 0, 100, port=1)
    assert [(d.start, d.stop) for d in model.drains] == [(0, 200)]

    # in-order bytes are never held to the quota, but refused by the pool they leave a gap and
    # the next ones start a drain after it
    outcomes = dict((o.label, (o, m)) for o, m in model.data(200, payload(200, 1000), 0, 0, 0))
    assert sorted(outcomes) == ["refused", "stored"]
    outcome, model = outcomes["refused"]
    assert outcome.refusal == "pool" and outcome.next_offset == 1200
    outcomes = model.data(1200, payload(1200, 10), 0, 1, 0)
    outcome, after = outcomes[0]
    assert outcome.next_offset == 1210 and [(d.start, d.gap) for d in after.drains] == \
        [(0, 0), (1200, 1)]
