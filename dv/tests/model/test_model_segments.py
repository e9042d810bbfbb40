import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from cro_model import layout as L  # noqa: E402
from cro_model.flows import NotModelled  # noqa: E402
from cro_model.invariants import check_delivery  # noqa: E402
from cro_model.segments import (APPEND, MERGE, NEW, OVERLAP, PREPEND, SegmentArray,  # noqa: E402
                                append_blocks, prepend_blocks)
from cro_model.streams import ABORT, END_OF_STREAM  # noqa: E402
from cro_model.top_model import FULL_DESIGN, TopModel  # noqa: E402
from top_traffic import Conversation  # noqa: E402

MASK32 = 0xFFFFFFFF


def feed(model, items):
    return [model.receive(item.port, item.data, item.mac_error) for item in items]


def delivered(flow, index):
    stream = flow.sides[index].stream
    return b"".join(bytes(run.data) for run in stream.runs) if stream else b""


def opened(seed, **config):
    rng = random.Random(seed)
    model = TopModel(FULL_DESIGN, **config)
    talk = Conversation(rng, "t", client_port=0, server_port=0)
    outcomes = feed(model, talk.handshake())
    return model, talk, outcomes[0].flow


def at(talk, offset, payload, side=0, **options):
    """A data frame at a stream offset of side, leaving the script's sequence number alone."""
    delta = (talk.isn[side] + 1 + offset - talk.next[side]) & MASK32
    if delta >= 1 << 31:
        delta -= 1 << 32
    return talk.raw(side, seq_delta=delta, payload=payload, **options)


# block placement

def test_append_continues_last_block():
    blocks = []
    assert append_blocks(blocks, 300) == 2
    assert blocks == [[0, 256], [0, 44]]
    assert append_blocks(blocks, 212) == 0
    assert append_blocks(blocks, 1) == 1
    assert blocks[-2:] == [[0, 256], [0, 1]]


def test_prepend_ends_at_block_boundary():
    blocks = [[0, 10]]
    assert prepend_blocks(blocks, 300) == 2
    assert blocks == [[212, 44], [0, 256], [0, 10]]


def test_cases_and_blocks():
    array = SegmentArray()
    plan = array.plan(1000, bytes(100), L.POLICY_FIRST_WINS)
    assert plan.cases == {NEW} and plan.new_blocks == 1
    array.apply(plan)

    plan = array.plan(1100, bytes(200), L.POLICY_FIRST_WINS)
    assert plan.cases == {APPEND} and plan.new_blocks == 1
    array.apply(plan)
    assert array.segments[0].blocks == [[0, 256], [0, 44]]

    plan = array.plan(900, bytes(100), L.POLICY_FIRST_WINS)
    assert plan.cases == {PREPEND} and plan.new_blocks == 1
    array.apply(plan)
    assert array.segments[0].blocks[0] == [156, 100]

    array.apply(array.plan(2000, bytes(50), L.POLICY_FIRST_WINS))
    plan = array.plan(1300, bytes(700), L.POLICY_FIRST_WINS)
    assert plan.cases == {MERGE}
    # 212 hole bytes continue the first segment's last block, the other 488 take two more
    assert plan.new_blocks == 2
    array.apply(plan)
    assert len(array.segments) == 1 and array.segments[0].end == 2050

    plan = array.plan(1500, bytes(10), L.POLICY_FIRST_WINS)
    assert plan.cases == {OVERLAP} and plan.new_blocks == 0 and plan.differ is False


def test_sorted_disjoint_non_adjacent():
    rng = random.Random(11)
    for _ in range(200):
        array = SegmentArray()
        for _ in range(30):
            start = rng.randrange(0, 20000)
            plan = array.plan(start, rng.randbytes(rng.randint(1, 1460)),
                              rng.choice((L.POLICY_FIRST_WINS, L.POLICY_LAST_WINS)))
            if plan.count_after <= 8:
                array.apply(plan)
        array.check()


# top model: fills, overlaps, refusals and flushes

def test_five_cases_deliver_in_order():
    model, talk, flow = opened(1)
    body = random.Random(2).randbytes(6000)
    frames = [at(talk, 0, body[0:500]),
              at(talk, 3000, body[3000:3500]),  # new segment
              at(talk, 3500, body[3500:4000]),  # append
              at(talk, 2500, body[2500:3000]),  # prepend
              at(talk, 5000, body[5000:5500]),  # new segment
              at(talk, 4000, body[4000:5000]),  # merge
              at(talk, 500, body[500:1500]),    # narrow
              at(talk, 1500, body[1500:2500])]  # fill
    outcomes = feed(model, frames)
    assert [outcome.reason for outcome in outcomes] == [L.REASON_NONE] * 8
    assert delivered(flow, 0) == body[:5500]
    assert not flow.sides[0].array
    for case in ("narrow", "append", "prepend", "merge", "fill", "new"):
        assert model.segment_cases[case] == 1 + (case == "new"), case
    assert model.expected_gauges() == {"free_blocks": 4096, "free_seg_arrays": 1024,
                                       "free_nodes": 4096}


def test_differ_first_wins_and_last_wins():
    for policy in (L.POLICY_FIRST_WINS, L.POLICY_LAST_WINS):
        model, talk, flow = opened(3, default_policy=policy)
        body = bytearray(random.Random(4).randbytes(30000))
        feed(model, [at(talk, start, bytes(body[start:start + 1450]))
                     for start in range(1000, 30000, 1450)])
        retry = bytearray(body[20000:20100])
        retry[50] ^= 0xFF
        feed(model, [at(talk, 20000, bytes(retry))])
        event = model.events[-1]
        assert event.kind == L.EVENT_RETRANS_DIFFER
        assert event.seq == (talk.isn[0] + 1 + 20000) & MASK32
        assert event.detail == 100 | (policy << 14)
        feed(model, [at(talk, 0, bytes(body[:1000]))])
        if policy == L.POLICY_LAST_WINS:
            body[20000:20100] = retry
        assert delivered(flow, 0) == bytes(body)


def test_equal_retransmission_raises_nothing():
    model, talk, flow = opened(5)
    body = random.Random(6).randbytes(2000)
    feed(model, [at(talk, 500, body[500:2000]), at(talk, 600, body[600:900])])
    assert not model.events


def test_ninth_hole_refused():
    model, talk, flow = opened(7)
    frames = [at(talk, 1000 * (index + 1), bytes([index]) * 100) for index in range(9)]
    outcomes = feed(model, frames)
    assert [outcome.reason for outcome in outcomes] == [L.REASON_NONE] * 8 + [
        L.REASON_NO_BUFFER]
    assert [event.kind for event in model.events] == [L.EVENT_NINTH_HOLE]
    assert len(flow.sides[0].array.segments) == 8

    # filling a hole that touches two segments needs no ninth
    assert feed(model, [at(talk, 1100, bytes(900))])[0].reason == L.REASON_NONE
    assert len(flow.sides[0].array.segments) == 7


def test_rst_with_eight_segments():
    model, talk, flow = opened(8)
    feed(model, [talk.data(0, 10), talk.data(1, 10)])
    feed(model, [at(talk, 1000 * (index + 1), bytes([index + 1]) * 100)
                 for index in range(8)])
    outcome = feed(model, [talk.rst(1)])[0]
    assert outcome.reason == L.REASON_NONE
    stream = flow.sides[0].stream
    assert stream.end == ABORT and len(stream.runs) == 9
    assert all(run.gap for run in stream.runs[1:])
    assert stream.gap_bytes == 990 + 7 * 900
    assert model.counters["gap_bytes0"] == stream.gap_bytes
    assert not check_delivery([(0, 10)], stream.runs, True, False)
    assert model.expected_gauges()["free_blocks"] == 4096


def test_quota_flush():
    model, talk, flow = opened(9, dir_quota_blocks=4)
    feed(model, [talk.data(0, 100)])
    point = talk.next[0]
    feed(model, [at(talk, 1000, bytes(512)), at(talk, 3000, bytes(300))])
    assert flow.sides[0].array.blocks == 4
    outcome = feed(model, [at(talk, 5000, b"q" * 100)])[0]
    assert outcome.reason == L.REASON_NONE
    event = model.events[-1]
    assert event.kind == L.EVENT_QUOTA_FLUSH
    assert event.seq == point and event.detail == 4
    stream = flow.sides[0].stream
    assert [(run.offset, len(run.data), run.gap) for run in stream.runs] == [
        (0, 100, False), (1000, 512, True), (3000, 300, True)]
    assert [segment.start for segment in flow.sides[0].array.segments] == [5000]


def test_leaves_of_appends_prepends_and_merges():
    array = SegmentArray()
    array.apply(array.plan(0, bytes(256 * 40), L.POLICY_FIRST_WINS))
    assert array.segments[0].leaves == [31, 9]

    # a prepend goes into the first leaf where it fits, and takes a leaf of its own where not
    array.apply(array.plan(-256, bytes(256), L.POLICY_FIRST_WINS))
    assert array.segments[0].leaves == [1, 31, 9]
    array.apply(array.plan(-768, bytes(512), L.POLICY_FIRST_WINS))
    assert array.segments[0].leaves == [3, 31, 9]

    # a one-leaf segment is packed behind the tail leaf where it fits, and linked where not
    array.apply(array.plan(256 * 41, bytes(256 * 4), L.POLICY_FIRST_WINS))
    array.apply(array.plan(256 * 40, bytes(256), L.POLICY_FIRST_WINS))
    assert array.segments[0].leaves == [3, 31, 14]
    array.apply(array.plan(256 * 46, bytes(256 * 20), L.POLICY_FIRST_WINS))
    array.apply(array.plan(256 * 45, bytes(256), L.POLICY_FIRST_WINS))
    assert array.segments[0].leaves == [3, 31, 15, 20]

    # every hole of a wider merge packs where it fits
    array.apply(array.plan(256 * 70, bytes(256 * 2), L.POLICY_FIRST_WINS))
    array.apply(array.plan(256 * 75, bytes(256 * 2), L.POLICY_FIRST_WINS))
    array.apply(array.plan(256 * 66, bytes(256 * 9), L.POLICY_FIRST_WINS))
    assert array.segments[0].leaves == [3, 31, 15, 31]

    # the first of several leaves is packed too, and a long prepend takes a full second leaf
    array.apply(array.plan(256 * 100, bytes(256 * 40), L.POLICY_FIRST_WINS))
    array.apply(array.plan(256 * 98, bytes(256 * 2), L.POLICY_FIRST_WINS))
    assert array.segments[1].leaves == [2, 31, 9]
    array.apply(array.plan(256 * 77, bytes(256 * 21), L.POLICY_FIRST_WINS))
    assert array.segments[0].leaves == [3, 31, 15, 31, 23, 31, 9]
    array.apply(array.plan(256 * 200, bytes(256 * 5), L.POLICY_FIRST_WINS))
    array.apply(array.plan(256 * 160, bytes(256 * 40), L.POLICY_FIRST_WINS))
    assert array.segments[1].leaves == [9, 31, 5]


def test_root_full_flushes_with_cause_1():
    # descending one-block packets fill every leaf, and the root check comes before the quota
    model, talk, flow = opened(12, dir_quota_blocks=961)
    # the responder's ack scales its window, which its syn-ack left at 65,535 bytes
    feed(model, [talk.ack(1), talk.data(0, 50)])
    top = 100 + 256 * 962
    feed(model, [at(talk, top - 256 * count, bytes(256)) for count in range(1, 962)])
    assert flow.sides[0].array.segments[0].leaves == [31] * 31
    assert not [event for event in model.events if event.kind == L.EVENT_QUOTA_FLUSH]
    outcome = feed(model, [at(talk, 100, bytes(256))])[0]
    event = model.events[-1]
    assert event.kind == L.EVENT_QUOTA_FLUSH
    assert event.detail == (1 << 24) | 961
    assert outcome.reason == L.REASON_OLD_DATA
    assert model.cover["Flush cause", "root node full"] == 1


def test_quota_flush_then_in_order():
    model, talk, flow = opened(10, dir_quota_blocks=2)
    feed(model, [at(talk, 1000, bytes(512))])
    outcome = feed(model, [at(talk, 1400, b"z" * 300)])[0]
    assert model.events[-1].kind == L.EVENT_QUOTA_FLUSH
    assert outcome.reason == L.REASON_NONE
    stream = flow.sides[0].stream
    assert stream.runs[-1].end == 1700 and stream.runs[-1].data.endswith(b"z" * 188)


def test_pool_empty_refusal():
    model, talk, flow = opened(12, pool_blocks=8, dir_quota_blocks=961)
    feed(model, [at(talk, 1000, bytes(1024)), at(talk, 3000, bytes(1024))])
    outcomes = feed(model, [at(talk, 5000, b"a" * 10), at(talk, 6000, b"b" * 10)])
    assert [outcome.reason for outcome in outcomes] == [L.REASON_NO_BUFFER] * 2
    assert [event.kind for event in model.events] == [L.EVENT_POOL_EMPTY]
    assert model.events[0].detail == 0
    # an overlap that needs no block is still stored, and re-arms nothing
    assert feed(model, [at(talk, 1000, bytes(100))])[0].reason == L.REASON_NONE
    model.configure(pool_blocks=9)
    assert feed(model, [at(talk, 8000, bytes(600))])[0].reason == L.REASON_NO_BUFFER
    assert len(model.events) == 1

    # a granted store that takes a block re-arms the event
    assert feed(model, [at(talk, 8000, bytes(100))])[0].reason == L.REASON_NONE
    assert feed(model, [at(talk, 9000, bytes(10))])[0].reason == L.REASON_NO_BUFFER
    assert [event.kind for event in model.events] == [L.EVENT_POOL_EMPTY] * 2


def test_seg_arrays_empty():
    rng = random.Random(13)
    model = TopModel(FULL_DESIGN, seg_arrays=1)
    talks = [Conversation(rng, f"t{index}", client_port=0, server_port=0) for index in range(2)]
    for talk in talks:
        feed(model, talk.handshake())
    first = feed(model, [at(talks[0], 100, bytes(10))])[0]
    second = feed(model, [at(talks[1], 100, bytes(10)), at(talks[1], 200, bytes(10))])
    assert first.reason == L.REASON_NONE
    assert [outcome.reason for outcome in second] == [L.REASON_NO_BUFFER] * 2
    assert [event.kind for event in model.events] == [L.EVENT_SEG_ARRAYS_EMPTY]


def test_fin_held_out_of_order():
    model, talk, flow = opened(14)
    head = talk.data(0, 300)
    tail = talk.fin(0, 200)
    feed(model, [tail])
    assert flow.sides[0].stream is None or not flow.sides[0].stream.ended
    feed(model, [head])
    stream = flow.sides[0].stream
    assert stream.end == END_OF_STREAM and stream.end_offset == 500
    assert delivered(flow, 0) == bytes(talk.sent[0])



def ended_at(flow, index):
    stream = flow.sides[index].stream
    return (stream.end, stream.end_offset) if stream.ended else None


def test_fin_below_held_bytes_is_refused():
    model, talk, flow = opened(30)
    body = random.Random(31).randbytes(450)
    feed(model, [at(talk, 0, body[:100]), at(talk, 420, body[420:])])
    cases = [at(talk, 350, body[350:400], flags="FA"), at(talk, 400, b"", flags="FA"),
             at(talk, 100, body[100:200], flags="FA"), at(talk, 380, body[380:425], flags="FA")]
    outcomes = feed(model, cases)
    assert [outcome.reason for outcome in outcomes] == [L.REASON_OUT_OF_WINDOW] * 4
    assert [event.kind for event in model.events] == [L.EVENT_OUT_OF_WINDOW] * 4
    assert delivered(flow, 0) == body[:100]

    # the fill then reaches the held bytes, and the stream goes on past them
    feed(model, [at(talk, 100, body[100:420])])
    assert delivered(flow, 0) == body and ended_at(flow, 0) is None
    feed(model, [at(talk, 450, b"", flags="FA")])
    assert ended_at(flow, 0) == (END_OF_STREAM, 450)


def test_fin_at_start_of_held_bytes_is_refused():
    model, talk, flow = opened(32)
    feed(model, [talk.data(0, 100), at(talk, 400, bytes(30))])
    outcome = feed(model, [at(talk, 400, b"", flags="FA")])[0]
    assert outcome.reason == L.REASON_OUT_OF_WINDOW
    feed(model, [at(talk, 100, bytes(300))])
    assert flow.offset_of(0, flow.direction(0)["next_seq"]) == 430
    assert ended_at(flow, 0) is None


def test_fin_below_held_fin_is_refused():
    model, talk, flow = opened(33)
    feed(model, [talk.data(0, 100), at(talk, 500, b"", flags="FA")])
    below, again = feed(model, [at(talk, 400, b"", flags="FA"), at(talk, 500, b"", flags="FA")])
    assert below.reason == L.REASON_OUT_OF_WINDOW and again.reason == L.REASON_NONE
    feed(model, [at(talk, 100, bytes(400))])
    assert ended_at(flow, 0) == (END_OF_STREAM, 500)


@pytest.mark.parametrize("port", (0, 1))
def test_in_order_bytes_reach_fin_held_without_payload(port):
    model, talk, flow = opened(34 + port)
    feed(model, [talk.data(0, 100), at(talk, 1081, b"", flags="FA")])
    assert flow.direction(0)["seg_valid"] == 1
    outcome = feed(model, [at(talk, 100, bytes(981), port=port)])[0]
    assert outcome.reason == (L.REASON_OTHER_LANE if port else L.REASON_NONE)
    assert ended_at(flow, 0) == (END_OF_STREAM, 1081)
    assert flow.direction(0)["state"] == L.TCP_CLOSED and flow.direction(0)["seg_valid"] == 0


def test_refused_bytes_reach_fin_held_without_payload():
    model, talk, flow = opened(36, pool_blocks=1, dir_quota_blocks=961)
    feed(model, [talk.data(1, 10), at(talk, 2000, bytes(10), side=1)])
    feed(model, [talk.data(0, 100), at(talk, 600, b"", flags="FA")])
    refused = feed(model, [at(talk, 100, bytes(500), port=1)])[0]
    assert refused.reason == L.REASON_NO_BUFFER
    assert ended_at(flow, 0) == (END_OF_STREAM, 100)


def test_quota_flush_reaches_fin_held_without_payload():
    model, talk, flow = opened(37, dir_quota_blocks=8)
    feed(model, [talk.data(0, 100), at(talk, 1000, bytes(1024)), at(talk, 3000, bytes(1024)),
                 at(talk, 4024, b"", flags="FA")])
    outcome = feed(model, [at(talk, 2100, bytes(300))])[0]
    assert model.events[-1].kind == L.EVENT_QUOTA_FLUSH
    assert outcome.reason == L.REASON_OLD_DATA
    assert ended_at(flow, 0) == (END_OF_STREAM, 4024)

def test_hole_across_wrap_at_scale_14():
    rng = random.Random(15)
    model = TopModel(FULL_DESIGN)
    talk = Conversation(rng, "w", client_port=0, server_port=0, wscale=(14, 14),
                        client_isn=(1 << 32) - 3000)
    feed(model, talk.handshake())
    before = talk.data(0, 1000)
    hole = talk.data(0, 3000)
    after = talk.data(0, 1400)
    assert talk.next[0] < (1 << 31)
    outcomes = feed(model, [before, after, hole])
    assert [outcome.reason for outcome in outcomes] == [L.REASON_NONE] * 3
    flow = outcomes[0].flow
    assert delivered(flow, 0) == bytes(talk.sent[0])
    assert model.segment_cases["fill"] == 1


def test_other_lane_in_order_is_delivered():
    model, talk, flow = opened(16)
    outcomes = feed(model, [talk.data(0, 100), talk.data(0, 200, port=1), talk.data(0, 50)])
    assert [outcome.reason for outcome in outcomes] == [L.REASON_NONE, L.REASON_OTHER_LANE,
                                                        L.REASON_NONE]
    assert delivered(flow, 0) == bytes(talk.sent[0])


@pytest.mark.parametrize("rate", (0.05, 0.10, 0.4))
def test_reordered_traffic_is_delivered_whole(rate):
    from top_traffic import reordered
    rng = random.Random(int(rate * 100))
    model = TopModel(FULL_DESIGN)
    for index in range(20):
        talk = Conversation(rng, f"t{index}", client_port=index & 1, server_port=index & 1,
                            wscale=(7, 7))
        feed(model, talk.handshake())
        frames = reordered(rng, talk, 0, 60, rate, resend=0.1)
        frames += reordered(rng, talk, 1, 20, rate, resend=0.1)
        outcomes = feed(model, frames + [talk.fin(0), talk.fin(1)])
        flow = outcomes[0].flow
        assert delivered(flow, 0) == bytes(talk.sent[0])
        assert delivered(flow, 1) == bytes(talk.sent[1])
        assert flow.sides[0].stream.end == END_OF_STREAM
        assert not any(event.kind == L.EVENT_NINTH_HOLE for event in model.events)
    assert model.expected_gauges()["free_blocks"] == 4096


def test_expiry_flushes_and_aborts():
    rng = random.Random(17)
    model = TopModel(FULL_DESIGN, idle_timeout=5)
    talk = Conversation(rng, "e", client_port=0, server_port=0)
    outcomes = [model.receive(item.port, item.data, now=0) for item in talk.handshake()]
    flow = outcomes[0].flow
    for item in (talk.data(0, 100), at(talk, 1000, bytes(300)), at(talk, 2000, bytes(10))):
        model.receive(item.port, item.data, now=1)
    assert model.expected_gauges()["free_blocks"] == 4096 - 3
    again = Conversation(rng, "e2", client=talk.endpoints[0], server=talk.endpoints[1])
    model.receive(0, again.syn().data, now=20)
    stream = flow.sides[0].stream
    assert stream.end == ABORT
    assert [(run.offset, run.gap) for run in stream.runs] == [(0, False), (1000, True),
                                                             (2000, True)]
    assert model.expected_gauges() == {"free_blocks": 4096, "free_seg_arrays": 1024,
                                       "free_nodes": 4096}


def test_differ_over_two_segments():
    model, talk, flow = opened(18)
    body = random.Random(19).randbytes(3000)
    feed(model, [at(talk, 1000, body[1000:1200]), at(talk, 1500, body[1500:1600])])
    changed = bytearray(body[1100:1550])
    changed[-1] ^= 1
    feed(model, [at(talk, 1100, bytes(changed))])
    event = model.events[-1]
    assert event.kind == L.EVENT_RETRANS_DIFFER
    assert event.seq == (talk.isn[0] + 1 + 1100) & MASK32
    assert event.detail == 100 + 50


def test_ninth_hole_before_quota():
    model, talk, flow = opened(20, dir_quota_blocks=8)
    feed(model, [at(talk, 1000 * (index + 1), bytes(10)) for index in range(8)])
    outcome = feed(model, [at(talk, 9500, bytes(10))])[0]
    assert outcome.reason == L.REASON_NO_BUFFER
    assert [event.kind for event in model.events] == [L.EVENT_NINTH_HOLE]


def test_quota_flush_reaches_held_fin():
    model, talk, flow = opened(21, dir_quota_blocks=2)
    feed(model, [talk.data(0, 100)])
    feed(model, [at(talk, 1000, bytes(300), flags="FA")])
    outcome = feed(model, [at(talk, 500, bytes(100))])[0]
    stream = flow.sides[0].stream
    assert model.events[-1].kind == L.EVENT_QUOTA_FLUSH
    assert stream.end == END_OF_STREAM and stream.end_offset == 1300
    assert outcome.reason == L.REASON_OLD_DATA


def test_other_port_store_refused_unpredicted():
    model, talk, flow = opened(22, pool_blocks=3, dir_quota_blocks=961)
    feed(model, [talk.data(0, 100), at(talk, 2000, bytes(500))])
    with pytest.raises(NotModelled):
        feed(model, [talk.data(0, 100, port=1)])


def test_other_port_store_refused_on_empty_pool():
    model, talk, flow = opened(23, pool_blocks=2, dir_quota_blocks=961)
    feed(model, [talk.data(0, 100), at(talk, 2000, bytes(500))])
    refused = feed(model, [at(talk, 100, b"r" * 300, port=1)])[0]
    assert refused.reason == L.REASON_NO_BUFFER
    assert [event.kind for event in model.events] == [L.EVENT_POOL_EMPTY]
    assert flow.offset_of(0, flow.direction(0)["next_seq"]) == 400

    # the next byte delivered carries the gap, and the array keeps its length
    feed(model, [at(talk, 400, b"n" * 1600)])
    runs = flow.sides[0].stream.runs
    assert [(run.offset, run.gap) for run in runs] == [(0, False), (400, True)]
    assert runs[-1].end == 2500 and model.counters["gap_bytes0"] == 300


def test_refused_without_array_owes_an_uncounted_gap():
    model, talk, flow = opened(24, pool_blocks=2, dir_quota_blocks=961)
    other = Conversation(random.Random(25), "o", client_port=0, server_port=0)
    feed(model, other.handshake())
    feed(model, [at(other, 1000, bytes(512))])
    feed(model, [talk.data(0, 100)])
    refused = feed(model, [at(talk, 100, bytes(200), port=1)])[0]
    assert refused.reason == L.REASON_NO_BUFFER and flow.sides[0].owed == 200
    cut = feed(model, [at(talk, 300, b"c" * 50)])[0]
    assert cut.reason == L.REASON_NONE and flow.sides[0].owed == 0
    assert [(run.offset, run.gap) for run in flow.sides[0].stream.runs] == [(0, False),
                                                                           (300, True)]
    assert model.counters["gap_bytes0"] == 0


def test_forced_decisions_of_a_racing_store():
    model, talk, flow = opened(26, pool_blocks=2, dir_quota_blocks=961)
    feed(model, [talk.data(0, 100), at(talk, 2000, bytes(500))])
    model.decision = "grant"
    granted = feed(model, [at(talk, 100, bytes(300), port=1)])[0]
    assert granted.reason == L.REASON_OTHER_LANE

    # with nodes near their end only an observed outcome is modelled
    model, talk, flow = opened(27, node_count=5, dir_quota_blocks=961)
    feed(model, [at(talk, 1000 * index, bytes(100)) for index in (1, 2)])
    assert model.node_range() == (4, 4)
    refused = feed(model, [at(talk, 3000, bytes(100))])[0]
    assert refused.reason == L.REASON_NO_BUFFER
    assert model.events[-1].kind == L.EVENT_POOL_EMPTY and model.events[-1].detail == 1
    with pytest.raises(NotModelled):
        feed(model, [at(talk, 1100, bytes(100))])
    model.decision = "grant"
    assert feed(model, [at(talk, 1100, bytes(100))])[0].reason == L.REASON_NONE
    assert model.node_range() == (4, 6)


def test_in_order_ninth_entry_refused_by_decision():
    model, talk, flow = opened(28)
    feed(model, [talk.data(0, 100)])
    model.decision = "ninth"
    refused = feed(model, [at(talk, 100, bytes(300), port=1)])[0]
    model.decision = None
    assert refused.reason == L.REASON_NO_BUFFER
    assert [(event.kind, event.seq, event.detail) for event in refused.events] == [
        (L.EVENT_NINTH_HOLE, (talk.isn[0] + 101) & MASK32, 300)]
    after = feed(model, [at(talk, 400, b"a" * 50, port=1)])[0]
    assert after.reason == L.REASON_OTHER_LANE
    assert [(run.offset, run.gap) for run in flow.sides[0].stream.runs] == [(0, False),
                                                                           (400, True)]
    assert model.counters["gap_bytes0"] == 300


def test_pending_bytes_must_be_buffered():
    from cro_model.streams import Run
    runs = [Run(0, b"x" * 100, False)]
    accepted = [(0, 100), (100, 50), (300, 200)]
    assert not check_delivery([(0, 100), (300, 200)], runs, False, True, [(300, 500)])
    problems = check_delivery(accepted, runs, False, True, [(350, 500)])
    assert problems == [
        "accepted bytes 100..150 neither delivered, under a gap nor buffered (delivered up to 100)",
        "accepted bytes 300..350 neither delivered, under a gap nor buffered (delivered up to 100)"]
