import random
import shutil
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cro_model import layout as L  # noqa: E402
from cro_model.invariants import check_delivery  # noqa: E402
from cro_model.streams import ABORT, END_OF_STREAM  # noqa: E402
from cro_model.top_model import FIRST_INTEGRATION, FULL_DESIGN, TopModel  # noqa: E402
from top_traffic import Conversation, bypass_frames  # noqa: E402


def feed(model, items):
    return [model.receive(item.port, item.data, item.mac_error) for item in items]


def stream_bytes(flow, index):
    stream = flow.sides[index].stream
    return b"".join(bytes(run.data) for run in stream.runs) if stream else b""


def test_exchange_and_close():
    rng = random.Random(1)
    model = TopModel(digest_key=rng.getrandbits(384))
    talk = Conversation(rng, "t", ipv6=True, tags=("q",), client_port=0, server_port=1)
    items = talk.handshake() + [talk.data(0, 700), talk.data(1, 300), talk.data(0, 50),
                                talk.fin(0, 20), talk.data(1, 10), talk.fin(1), talk.ack(0)]
    outcomes = feed(model, items)
    assert all(outcome.reason == L.REASON_NONE for outcome in outcomes[:-1])
    assert outcomes[-1].reason == L.REASON_FLOW_RESET
    flow = outcomes[0].flow
    assert all(outcome.flow is flow for outcome in outcomes)
    assert [outcome.dir for outcome in outcomes[:3]] == [0, 1, 0]
    assert stream_bytes(flow, 0) == bytes(talk.sent[0])
    assert stream_bytes(flow, 1) == bytes(talk.sent[1])
    assert flow.sides[0].stream.lane == 0 and flow.sides[1].stream.lane == 1
    assert flow.sides[0].stream.end == END_OF_STREAM
    assert flow.sides[0].stream.end_offset == len(talk.sent[0])
    assert model.counters["delivered_bytes0"] == len(talk.sent[0])
    assert model.counters["cut_bytes1"] == len(talk.sent[1])
    late = feed(model, [talk.data(0, 5)])[0]
    assert late.reason == L.REASON_FLOW_RESET


def test_bypass_reasons_and_oversize_event():
    model = TopModel()
    for port in (0, 1):
        for item, reason in bypass_frames(port):
            outcome = model.receive(item.port, item.data, item.mac_error)
            assert outcome.reason == reason, item.note
            assert outcome.flow is None
            if reason == L.REASON_OVERSIZE:
                length = len(item.data)
    assert [event.kind for event in model.events] == [L.EVENT_OVERSIZE] * 2
    assert length > 9600
    assert [event.detail for event in model.events] == [length, (1 << 25) | length]
    assert all(event.seq == 0 and event.flow is None for event in model.events)

    huge = model.receive(0, bytes(16400))
    assert huge.reason == L.REASON_OVERSIZE and huge.dropped
    assert model.events[-1].detail == 0x3FFF


def test_first_integration_does_not_buffer():
    rng = random.Random(2)
    model = TopModel(FIRST_INTEGRATION)
    talk = Conversation(rng, "t", client_port=0, server_port=0)
    feed(model, talk.handshake())
    first = talk.data(0, 100)
    skipped = talk.data(0, 100)
    later = talk.data(0, 100)
    outcomes = feed(model, [first, later, skipped])
    assert [outcome.reason for outcome in outcomes] == [
        L.REASON_NONE, L.REASON_NO_BUFFER, L.REASON_NONE]
    later.port = 1
    moved = feed(model, [later, talk.data(0, 100)])
    assert [outcome.reason for outcome in moved] == [L.REASON_OTHER_LANE, L.REASON_NO_BUFFER]
    flow = outcomes[0].flow
    assert len(stream_bytes(flow, 0)) == 200


def test_full_design_reorders_and_resolves_overlaps():
    rng = random.Random(3)
    model = TopModel(FULL_DESIGN)
    talk = Conversation(rng, "t", client_port=0, server_port=0)
    feed(model, talk.handshake())
    parts = [talk.data(0, 300) for _ in range(5)]
    outcomes = feed(model, [parts[2], parts[4], parts[1], parts[0], parts[3]])
    assert all(outcome.reason == L.REASON_NONE for outcome in outcomes)
    flow = outcomes[0].flow
    assert stream_bytes(flow, 0) == bytes(talk.sent[0])

    # a differing retransmission over a buffered segment, first-wins by default
    future = talk.raw(0, seq_delta=100, payload=b"a" * 50)
    retry = talk.raw(0, seq_delta=120, payload=b"b" * 50)
    feed(model, [future, retry])
    kinds = [event.kind for event in model.events]
    assert kinds == [L.EVENT_RETRANS_DIFFER]
    assert model.events[0].detail == 30
    head = talk.data(0, 100)
    feed(model, [head])
    assert stream_bytes(flow, 0)[-70:] == b"a" * 50 + b"b" * 20


def test_ninth_hole_and_rst_flush():
    rng = random.Random(4)
    model = TopModel(FULL_DESIGN)
    talk = Conversation(rng, "t", client_port=0, server_port=1)
    feed(model, talk.handshake() + [talk.data(0, 10), talk.data(1, 10)])
    holes = [talk.raw(0, seq_delta=100 * (index + 1), payload=b"h" * 10) for index in range(9)]
    outcomes = feed(model, holes)
    assert [outcome.reason for outcome in outcomes][-1] == L.REASON_NO_BUFFER
    assert model.events[-1].kind == L.EVENT_NINTH_HOLE
    flow = outcomes[0].flow
    reset = feed(model, [talk.rst(1)])[0]
    assert reset.reason == L.REASON_NONE
    # a packet event's detail is its payload length, and the rst carries none
    assert model.events[-1].kind == L.EVENT_RST_VALID and model.events[-1].detail == 0
    stream = flow.sides[0].stream
    assert stream.end == ABORT and len(stream.runs) == 9
    assert flow.sides[1].stream.end == ABORT
    assert not check_delivery([(0, 10)], stream.runs, True, False)


def test_rst_inexact_detail_and_handles():
    rng = random.Random(5)
    model = TopModel(handle_count=2)
    talks = [Conversation(rng, f"t{index}", client_port=0, server_port=0) for index in range(3)]
    feed(model, talks[0].handshake() + [talks[0].data(0, 40)])
    inexact = feed(model, [talks[0].rst(0, seq_delta=10)])[0]
    assert inexact.reason == L.REASON_RST_INEXACT
    event = model.events[-1]
    assert event.kind == L.EVENT_RST_INEXACT
    assert event.detail == 0
    assert event.seq == (talks[0].next[0] + 10) & 0xFFFFFFFF
    feed(model, [talks[1].syn()])
    refused = feed(model, [talks[2].syn()])[0]
    assert refused.reason == L.REASON_TABLE_FULL and refused.flow is None
    assert model.events[-1].kind == L.EVENT_HANDLES_EMPTY


def test_midstream_pickup():
    rng = random.Random(6)
    model = TopModel()
    talk = Conversation(rng, "t", client_port=1, server_port=0)
    assert feed(model, [talk.data(1, 100)])[0].reason == L.REASON_NO_FLOW
    model.configure(midstream_pickup=1)
    outcomes = feed(model, [talk.data(1, 100), talk.data(0, 50), talk.data(1, 20)])
    assert all(outcome.reason == L.REASON_NONE for outcome in outcomes)
    flow = outcomes[0].flow
    assert outcomes[0].dir == 0 and outcomes[1].dir == 1
    assert len(stream_bytes(flow, 0)) == 120 and flow.sides[0].stream.lane == 0


def test_fragments_in_full_design():
    rng = random.Random(7)
    model = TopModel(FULL_DESIGN, digest_key=rng.getrandbits(384))
    for ipv6 in (False, True):
        talk = Conversation(rng, "t", ipv6=ipv6, client_port=0, server_port=0)
        opening = talk.handshake() + [talk.data(0, 10)]
        items = opening + talk.fragments(0, 1400, 400)
        items.append(talk.data(0, 30))
        outcomes = feed(model, items)
        assert {outcome.reason for outcome in outcomes[len(opening):-1]} == {L.REASON_FRAGMENT}
        assert stream_bytes(outcomes[0].flow, 0) == bytes(talk.sent[0])


@pytest.mark.skipif(shutil.which("tshark") is None, reason="tshark is not installed")
def test_model_against_tshark(tmp_path):
    import sys as _sys
    _sys.path.insert(0, str(Path(__file__).resolve().parent))
    from top_bench import normalize_node, parse_follow, run_tshark
    from scapy.layers.l2 import Ether
    from scapy.utils import wrpcap

    rng = random.Random(8)
    model = TopModel(digest_key=rng.getrandbits(384))
    talks = []
    frames = []
    for index in range(12):
        talk = Conversation(rng, f"t{index}", ipv6=bool(index & 1), tags=("q",) * (index % 3 == 0),
                            client_port=index & 1, server_port=(index >> 1) & 1)
        items = talk.handshake()
        for _ in range(3):
            items += [talk.data(0, rng.randint(1, 1400)), talk.data(1, rng.randint(1, 1400))]
        items += [talk.fin(0), talk.fin(1)]
        talk.outcomes = feed(model, items)
        frames += [item.data for item in items]
        talks.append(talk)
    path = tmp_path / "model.pcap"
    wrpcap(str(path), [Ether(data) for data in frames])
    streams = parse_follow(run_tshark(path, len(talks)))
    assert len(streams) == len(talks)
    for talk in talks:
        pair = tuple(normalize_node(f"{address}:{port}") for address, port in talk.endpoints)
        data0, data1 = streams[pair]
        flow = talk.outcomes[0].flow
        assert stream_bytes(flow, 0) == data0
        assert stream_bytes(flow, 1) == data1
