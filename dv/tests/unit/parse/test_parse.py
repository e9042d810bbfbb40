import ipaddress
import sys
from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/parse/parse.f", "dv/chk/common_chk.f",
           "dv/chk/parse_chk.f", "dv/tests/unit/parse/tb.f"]


def frames():
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))
    import parse_frames
    return parse_frames


def test_model_bypass_reasons():
    from cro_model import layout as L
    from cro_model.parse_model import parse_frame
    source = frames()
    cfg = source.make_cfg()
    for label, data in source.non_tcp_frames():
        assert parse_frame(data, 0, cfg).reason == L.REASON_NON_TCP, label
    for label, data in source.unsupported_frames():
        assert parse_frame(data, 0, cfg).reason == L.REASON_UNSUPPORTED, label
    for label, data in source.malformed_frames():
        assert parse_frame(data, 0, cfg).reason == L.REASON_MALFORMED, label
    assert parse_frame(source.window_edge_frame(254), 0, cfg).kind == "tcp"
    assert parse_frame(source.window_edge_frame(258), 0, cfg).reason == L.REASON_MALFORMED
    for stored in (0, 0xFFFF):
        assert parse_frame(source.zero_sum_frame(stored=stored), 0, cfg).kind == "tcp"
    wrong = source.set_tcp_checksum(source.frame(payload=b"xyz"), 0xFFFF)
    assert parse_frame(wrong, 0, cfg).reason == L.REASON_TCP_CHECKSUM
    assert parse_frame(source.frame(payload=bytes(9547)), 0, cfg).kind == "drop"
    assert parse_frame(source.frame(payload=b"x"), 1, cfg).reason == L.REASON_MAC_ERROR


def test_model_fields():
    import ipaddress
    from cro_model.parse_model import parse_frame
    from cro_model.toeplitz import digest128
    source = frames()
    cfg = source.make_cfg()

    data = source.frame(src="10.1.7.9", dst="10.1.0.2", sport=80, dport=5000, seq=7, ack=9,
                        flags="PA", window=321, payload=b"hello",
                        options=[("WScale", 15), ("NOP", None), ("Timestamp", (44, 0))],
                        pad=b"\xee" * 4)
    result = parse_frame(data, 0, cfg)
    desc = result.desc
    assert desc["dir"] == 1 and desc["key"]["port_a"] == 5000 and desc["key"]["port_b"] == 80
    assert desc["key"]["addr_pair"] == (int(ipaddress.ip_address("10.1.0.2")) << 32) | int(
        ipaddress.ip_address("10.1.7.9"))
    assert desc["wscale"] == 14 and desc["ts_value"] == 44 and desc["window"] == 321
    assert desc["payload_len"] == 5 and result.payload == b"hello"
    assert desc["policy"] == 1

    data = source.frame(ipv6=True, src="2001:db8::2", dst="2001:db8::1", sport=9, dport=9,
                        payload=b"six")
    desc = parse_frame(data, 0, cfg).desc
    low = int(ipaddress.ip_address("2001:db8::1"))
    high = int(ipaddress.ip_address("2001:db8::2"))
    assert desc["dir"] == 1
    assert desc["key"]["addr_pair"] == digest128(cfg["digest_key"], low, high)
    assert desc["policy"] == 1

    # longest match, then lower index on a tie
    assert parse_frame(source.frame(dst="10.1.0.2"), 0, cfg).desc["policy"] == 1
    assert parse_frame(source.frame(dst="10.1.0.3"), 0, cfg).desc["policy"] == 0
    assert parse_frame(source.frame(dst="10.9.0.3"), 0, cfg).desc["policy"] == 1
    assert parse_frame(source.frame(dst="192.168.3.4"), 0, cfg).desc["policy"] == 1
    assert parse_frame(source.frame(ipv6=True, dst="2001:db8::2"), 0, cfg).desc["policy"] == 0
    assert parse_frame(source.frame(ipv6=True, dst="2001:db8:0:7::9"), 0,
                       cfg).desc["policy"] == 0

    fragments = source.ipv4_fragments(b"q" * 50, 3, ident=0x55)
    first = parse_frame(fragments[0], 0, cfg).desc["frag"]
    second = parse_frame(fragments[1], 0, cfg).desc["frag"]
    assert first["is_fragment"] and first["more"] and first["offset_units"] == 0
    assert second["offset_units"] == 3 and first["ident"] == 0x55


def test_model_spec_cases():
    from cro_model import layout as L
    from cro_model.parse_model import parse_frame
    source = frames()
    cfg = source.make_cfg()
    outcomes = {label: parse_frame(data, 0, cfg) for label, data in source.spec_frames()}

    def reason(label):
        return outcomes[label].reason

    for label in ("ipv6 payload length 0", "ipv6 payload length 0 with a tag",
                  "ipv6 nine extension headers", "ipv6 twelve extension headers"):
        assert reason(label) == L.REASON_UNSUPPORTED, label
    for value in (50, 51, 135, 139, 140, 253, 254):
        assert reason(f"ipv6 next header {value} first") == L.REASON_UNSUPPORTED
        assert reason(f"ipv6 next header {value} after routing") == L.REASON_UNSUPPORTED
    assert reason("ipv6 next header 200") == L.REASON_NON_TCP
    assert reason("ipv6 eight headers then udp") == L.REASON_NON_TCP
    for label in ("ipv6 eight extension headers", "ipv6 hop and seven more"):
        assert outcomes[label].kind == "tcp", label
    for label, expected in source.ROUTING_OUTCOMES.items():
        assert reason(label) == expected, label
    assert len(source.ROUTING_OUTCOMES) == len(source.routing_frames())

    # a known final destination keys the flow and picks the policy
    from cro_model.parse_model import policy_lookup
    fixed = int(ipaddress.ip_address(source.IPV6_HOSTS[1]))
    finals = {"routing type 0 segments left 1": source.ROUTE_ADDRESSES[1],
              "segment routing segments left 1, entry 0 sum": source.ROUTE_ADDRESSES[0]}
    for label, address in finals.items():
        final = int(ipaddress.ip_address(address))
        assert policy_lookup(cfg, 1, final) != policy_lookup(cfg, 1, fixed)
        reply = parse_frame(source.frame(ipv6=True, src=address, dst=source.IPV6_HOSTS[0],
                                         sport=80, dport=1234), 0, cfg)
        forward = outcomes[label]
        assert forward.reason == L.REASON_NONE, label
        assert forward.desc["key"] == reply.desc["key"], label
        assert forward.desc["dir"] != reply.desc["dir"], label
        assert forward.desc["policy"] == policy_lookup(cfg, 1, final), label
    for label in outcomes:
        if label.startswith("ipv6 hop-by-hop"):
            assert reason(label) == L.REASON_UNSUPPORTED, label

    # bad first fragments keep their fragment reason and lose their tcp fields
    for label, _ in source.bad_first_fragments():
        result = outcomes[label]
        assert result.reason == L.REASON_FRAGMENT and result.desc["frag"]["is_fragment"], label
        assert result.desc["wscale_present"] == 0 and result.desc["ts_present"] == 0
        if label != "first fragment bad option":
            assert result.desc["seq"] == 0 and result.desc["key"]["port_a"] == 0, label
    assert outcomes["first fragment bad option"].desc["seq"] == 0x01020304

    expected = {
        "oversize with mac error": L.REASON_OVERSIZE,
        "mac error on a short frame": L.REASON_MAC_ERROR,
        "mac error on a bad ip checksum": L.REASON_MAC_ERROR,
        "mac error on arp": L.REASON_MAC_ERROR,
        "third tag with a bad ip checksum": L.REASON_NON_TCP,
        "ipv4 version 5 with a bad checksum": L.REASON_MALFORMED,
        "ipv4 ihl 4 with a bad checksum": L.REASON_MALFORMED,
        "ipv4 length past frame with a bad checksum": L.REASON_MALFORMED,
        "ipv6 version 4 with payload length 0": L.REASON_MALFORMED,
        "bad ip checksum on udp": L.REASON_IP_CHECKSUM,
        "bad ip checksum on a fragment": L.REASON_IP_CHECKSUM,
        "bad ip checksum on tcp data offset 4": L.REASON_IP_CHECKSUM,
        "ipv6 dest options past packet before esp": L.REASON_MALFORMED,
        "ipv6 payload length 0 before esp": L.REASON_UNSUPPORTED,
        "ipv6 nine headers with hop-by-hop last": L.REASON_UNSUPPORTED,
        "udp fragment with a bad ip checksum": L.REASON_IP_CHECKSUM,
        "fragment with a bad tcp checksum": L.REASON_FRAGMENT,
        "first fragment data offset 4 with a bad checksum": L.REASON_FRAGMENT,
        "tcp data offset 4 with a bad tcp checksum": L.REASON_MALFORMED,
        "bad option with a bad tcp checksum": L.REASON_MALFORMED,
    }
    for label, data, mac_error in source.multi_fault_frames():
        assert parse_frame(data, mac_error, cfg).reason == expected[label], label
    assert parse_frame(source.frame(payload=bytes(9547)), 0, cfg, port=1).desc is None
    assert parse_frame(source.frame(payload=b"p"), 0, cfg, port=1).desc["port"] == 1


def test_parse():
    cro_sim.run("parse", "tb_cro_parse", SOURCES, "parse_tb", module_dir=HERE)


def test_parse_port1():
    cro_sim.run("parse_port1", "tb_cro_parse", SOURCES, "parse_tb", parameters={"PORT": 1},
                extra_env={"CRO_PARSE_PORT": "1"}, testcase=["spec_cases_test", "order_test"],
                module_dir=HERE)
