import ipaddress
import logging
import random

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

from scapy.layers.inet import ICMP, IP, TCP, UDP, IPOption  # noqa: E402
from scapy.layers.inet6 import (IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment,  # noqa: E402
                                IPv6ExtHdrHopByHop, IPv6ExtHdrRouting,
                                IPv6ExtHdrSegmentRouting, PadN)
from scapy.layers.l2 import ARP, Dot1AD, Dot1Q, Ether  # noqa: E402
from scapy.packet import Raw  # noqa: E402
from scapy.utils import checksum  # noqa: E402

from cro_model import layout as L  # noqa: E402

IPV4_HOSTS = ["10.1.0.1", "10.1.0.2", "10.1.7.9", "192.168.3.4", "172.16.9.1", "10.1.0.1"]
IPV6_HOSTS = ["2001:db8::1", "2001:db8::2", "2001:db8:0:7::9", "fd00::4", "2001:db8::1:0:5"]


def policy_table():
    table = [L.policy_entry_t.zero() for _ in range(L.POLICY_ENTRIES)]
    entries = [
        (0, "10.0.0.0", 8, 1),
        (0, "10.1.0.0", 16, 0),
        (0, "10.1.0.2", 32, 1),
        (0, "192.168.0.0", 16, 1),
        (0, "192.168.0.0", 16, 0),
        (1, "2001:db8::", 32, 1),
        (1, "2001:db8::2", 128, 0),
        (1, "2001:db8:0:7::", 64, 0),
        (1, "fd00::", 8, 1),
        (0, "172.16.0.0", 0, 1),
        (1, "10.1.7.0", 120, 0),
    ]
    for index, (is_ipv6, prefix, length, policy) in enumerate(entries):
        value = int(ipaddress.ip_address(prefix))
        table[index].update(valid=1, is_ipv6=is_ipv6, prefix=value, prefix_len=length,
                            policy=policy)
    table[12].update(valid=0, is_ipv6=0, prefix=int(ipaddress.ip_address("10.1.7.9")),
                     prefix_len=32, policy=1)
    return table


def make_cfg(rng=None, enable=1):
    rng = rng or random.Random(3)
    cfg = L.cfg_t.zero()
    cfg.update(enable=enable, digest_key=rng.getrandbits(L.DIGEST_KEY_W), default_policy=1,
               policy_table=policy_table(), bucket_log2=10, idle_timeout=1000,
               half_open_timeout=100, close_timeout=100)
    return cfg


def ethernet(tags):
    layer = Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
    for index, tag in enumerate(tags):
        layer = layer / (Dot1AD(vlan=100 + index) if tag == "ad" else Dot1Q(vlan=200 + index))
    return layer


def tcp_layer(sport=1234, dport=80, seq=1000, ack=0, flags="PA", window=8192, options=None,
              raw_options=None):
    if raw_options is not None:
        padded = raw_options + b"\x00" * (-len(raw_options) % 4)
        return TCP(sport=sport, dport=dport, seq=seq, ack=ack, flags=flags, window=window,
                   dataofs=5 + len(padded) // 4), padded
    return TCP(sport=sport, dport=dport, seq=seq, ack=ack, flags=flags, window=window,
               options=options or []), b""


def frame(ipv6=False, tags=(), src=None, dst=None, payload=b"", ip_options=None, ext=(),
          pad=b"", **tcp):
    src = src or (IPV6_HOSTS[0] if ipv6 else IPV4_HOSTS[0])
    dst = dst or (IPV6_HOSTS[1] if ipv6 else IPV4_HOSTS[1])
    segment, options = tcp_layer(**tcp)
    if ipv6:
        network = IPv6(src=src, dst=dst)
        for header in ext:
            network = network / header
    else:
        network = IP(src=src, dst=dst, options=ip_options or [])
    packet = ethernet(tags) / network / segment / Raw(options + payload)
    return bytes(packet) + pad


def l4_offset(data):
    packet = Ether(data)
    return len(data) - len(bytes(packet[TCP]))


def set_tcp_checksum(data, value):
    offset = l4_offset(data) + 16
    return data[:offset] + value.to_bytes(2, "big") + data[offset + 2:]


# a frame whose checksum field is right holding either 0x0000 or 0xffff
def zero_sum_frame(ipv6=False, stored=0x0000, payload_len=40, **options):
    rng = random.Random(payload_len)
    payload = bytearray(rng.randbytes(payload_len))
    data = frame(ipv6=ipv6, payload=bytes(payload), **options)
    for _ in range(4):
        checksum = int.from_bytes(data[l4_offset(data) + 16:l4_offset(data) + 18], "big")
        if checksum == 0:
            break
        word = int.from_bytes(payload[0:2], "big") + checksum
        word = (word & 0xFFFF) + (word >> 16)
        payload[0:2] = word.to_bytes(2, "big")
        data = frame(ipv6=ipv6, payload=bytes(payload), **options)
    assert int.from_bytes(data[l4_offset(data) + 16:l4_offset(data) + 18], "big") == 0
    return set_tcp_checksum(data, stored)


def ipv4_fragments(payload, chunk_units, src=None, dst=None, ident=0x4321, tags=(), **tcp):
    src = src or IPV4_HOSTS[0]
    dst = dst or IPV4_HOSTS[1]
    segment, options = tcp_layer(**tcp)
    datagram = bytes(IP(src=src, dst=dst, id=ident) / segment / Raw(options + payload))
    body = datagram[20:]
    frames = []
    step = chunk_units * 8
    for start in range(0, len(body), step):
        more = int(start + step < len(body))
        fragment = IP(src=src, dst=dst, id=ident, proto=6, flags="MF" if more else 0,
                      frag=start // 8) / Raw(body[start:start + step])
        frames.append(bytes(ethernet(tags) / fragment))
    return frames


def ipv6_fragments(payload, chunk_units, src=None, dst=None, ident=0x12345678, ext=(), **tcp):
    src = src or IPV6_HOSTS[0]
    dst = dst or IPV6_HOSTS[1]
    segment, options = tcp_layer(**tcp)
    full = IPv6(src=src, dst=dst) / segment / Raw(options + payload)
    body = bytes(full)[40:]
    frames = []
    step = chunk_units * 8
    for start in range(0, len(body), step):
        more = int(start + step < len(body))
        network = IPv6(src=src, dst=dst)
        for header in ext:
            network = network / header
        network = network / IPv6ExtHdrFragment(nh=6, offset=start // 8, m=more, id=ident)
        frames.append(bytes(ethernet(()) / network / Raw(body[start:start + step])))
    return frames


def non_tcp_frames():
    return [
        ("ipv4 udp", bytes(ethernet(()) / IP(src=IPV4_HOSTS[0], dst=IPV4_HOSTS[1])
                           / UDP(sport=5, dport=53) / Raw(b"q" * 30))),
        ("ipv4 icmp", bytes(ethernet(("q",)) / IP(src=IPV4_HOSTS[0], dst=IPV4_HOSTS[2])
                            / ICMP() / Raw(b"p" * 20))),
        ("arp", bytes(ethernet(()) / ARP())),
        ("ipv6 udp", bytes(ethernet(()) / IPv6(src=IPV6_HOSTS[0], dst=IPV6_HOSTS[1])
                           / UDP(sport=5, dport=53) / Raw(b"q" * 30))),
        ("ipv6 icmpv6", bytes(ethernet(()) / IPv6(src=IPV6_HOSTS[0], dst=IPV6_HOSTS[1], nh=58)
                              / Raw(b"\x80\x00" + b"z" * 30))),
        ("ipv6 no next header", bytes(ethernet(()) / IPv6(src=IPV6_HOSTS[0],
                                                          dst=IPV6_HOSTS[1], nh=59)
                                      / Raw(b"\x00" * 10))),
        ("three tags", bytes(ethernet(("q", "q", "q")) / IP() / TCP() / Raw(b"x" * 8))),
        ("ipv4 udp fragment", bytes(ethernet(()) / IP(src=IPV4_HOSTS[0], dst=IPV4_HOSTS[1],
                                                      flags="MF", proto=17)
                                    / Raw(b"u" * 48))),
    ]


def unsupported_frames():
    frames = []
    for protocol in (50, 51, 135):
        network = IPv6(src=IPV6_HOSTS[0], dst=IPV6_HOSTS[1]) / IPv6ExtHdrDestOpt(nh=protocol)
        frames.append((f"ipv6 next header {protocol}",
                       bytes(ethernet(()) / network / Raw(b"\x06\x01" + b"\x00" * 30))))
    return frames


def patch(data, offset, value_bytes):
    return data[:offset] + value_bytes + data[offset + len(value_bytes):]


def patch_ipv4(data, offset, value_bytes, l3=14):
    data = patch(data, offset, value_bytes)
    header = bytearray(data[l3:l3 + 20])
    header[10:12] = b"\x00\x00"
    return patch(data, l3 + 10, checksum(bytes(header)).to_bytes(2, "big"))


def malformed_frames():
    base4 = frame(payload=b"m" * 20)
    zero_destination = frame(payload=b"m" * 20, dst="0.0.0.0")
    base6 = frame(ipv6=True, payload=b"m" * 20)
    l3 = 14
    frames = [
        ("ipv4 version 5", patch_ipv4(base4, l3, bytes([0x55]))),
        ("ipv4 ihl 4", patch_ipv4(zero_destination, l3, bytes([0x44]))),
        ("ipv4 total length beyond frame", patch_ipv4(base4, l3 + 2, (len(base4) - l3 + 1)
                                                       .to_bytes(2, "big"))),
        ("ipv6 version 4", patch(base6, l3, bytes([0x40]))),
        ("ipv6 payload length beyond frame", patch(base6, l3 + 4, (len(base6) - 53)
                                                   .to_bytes(2, "big"))),
        ("short frame", base4[:30]),
        ("tcp header cut", frame(payload=b"")[:14 + 20 + 12]),
    ]

    # total length shorter than the header, with a fixed checksum
    short = IP(src=IPV4_HOSTS[0], dst=IPV4_HOSTS[1], len=19) / TCP() / Raw(b"z" * 8)
    frames.append(("ipv4 total length below ihl", bytes(ethernet(()) / short)))

    # data offset below five and beyond the segment
    frames.append(("tcp data offset 4", _data_offset_frame(4)))
    frames.append(("tcp data offset beyond ip", _data_offset_frame(15, payload_len=10)))

    # options
    for label, options in (("option length 0", b"\x02\x00\x05\xb4"),
                           ("option length 1", b"\x01\x08\x01\x00"),
                           ("option past data offset", b"\x01\x01\x08\x0a\x00\x00\x00\x01"),
                           ("option kind at last byte", b"\x01\x01\x01\x03")):
        frames.append((label, frame(raw_options=options, payload=b"o" * 12)))

    # header chain past the parse window
    hop = IPv6ExtHdrHopByHop(options=[PadN(optdata=b"\x00" * 190)])
    frames.append(("ipv6 chain past 256 bytes",
                   frame(ipv6=True, ext=[hop], payload=b"w" * 30,
                         options=[("NOP", None)] * 4)))
    return frames


def _data_offset_frame(data_offset, payload_len=20):
    packet = (ethernet(()) / IP(src=IPV4_HOSTS[0], dst=IPV4_HOSTS[1])
              / TCP(dataofs=data_offset) / Raw(b"k" * payload_len))
    return bytes(packet)


def window_edge_frame(end):
    # ipv6 chains always end two bytes off a multiple of four, so 254 and 258 bracket 256
    options_len = 36 if end == 254 else 40
    hop_len = end - (14 + 40 + 20 + options_len) - 4
    hop = IPv6ExtHdrHopByHop(options=[PadN(optdata=b"\x00" * hop_len)])
    options = [("NOP", None)] * options_len
    return frame(ipv6=True, ext=[hop], payload=b"e" * 31, options=options)


def jumbogram_frame(tags=()):
    data = frame(ipv6=True, tags=tags, payload=b"j" * 20)
    return patch(data, 14 + 4 * len(tags) + 4, b"\x00\x00")


def next_header_frame(value, after=None):
    network = IPv6(src=IPV6_HOSTS[0], dst=IPV6_HOSTS[1])
    if after is None:
        network.nh = value
    else:
        network = network / after(nh=value)
    return bytes(ethernet(()) / network / Raw(b"\x06\x01" + b"\x00" * 38))


def chain(count, kind=IPv6ExtHdrDestOpt):
    return [kind() for _ in range(count)]


ROUTE_ADDRESSES = ["2001:db8::99", "2001:db8::98", "2001:db8::97"]


# routing header at byte 54 whose checksum scapy takes over its own choice of destination
def routed(route, payload=b"r" * 20, before=(), after=(), **tcp):
    return frame(ipv6=True, ext=list(before) + [route] + list(after), payload=payload, **tcp)


# built with no segments left, so the checksum covers the fixed header's destination
def routed_fixed_sum(route, segments_left):
    route.segleft = 0
    return patch(routed(route), 14 + 40 + 3, bytes([segments_left]))


# any routing header bytes, with the tcp checksum taken over a chosen destination
def routed_raw(header, checksum_dst, payload=b"r" * 20, segment=None):
    if segment is None:
        segment = bytes(IPv6(src=IPV6_HOSTS[0], dst=checksum_dst)
                        / TCP(sport=1234, dport=80, flags="PA") / Raw(payload))[40:]
    network = IPv6(src=IPV6_HOSTS[0], dst=IPV6_HOSTS[1], nh=43, plen=len(header) + len(segment))
    return bytes(ethernet(()) / network / Raw(header + segment))


def routing_header(kind, segments_left, addresses, length=None, next_header=6):
    body = b"".join(ipaddress.ip_address(address).packed for address in addresses)
    body = b"\x00" * 4 + body
    body += b"\x00" * (-(len(body) + 4) % 8)
    if length is None:
        length = (len(body) + 4) // 8 - 1
    body += b"\xa5" * (8 * (length + 1) - 4 - len(body))
    return bytes([next_header, length, kind, segments_left]) + body


def routing_frames():
    final0 = ROUTE_ADDRESSES[-1]
    type0 = IPv6ExtHdrRouting
    segment = IPv6ExtHdrSegmentRouting
    frames = [
        ("routing type 0 segments left 0", routed(type0(addresses=ROUTE_ADDRESSES[:2],
                                                        segleft=0))),
        ("routing type 0 segments left 1", routed(type0(addresses=ROUTE_ADDRESSES[:2],
                                                        segleft=1))),
        ("routing type 0 segments left 3 of 3", routed(type0(addresses=ROUTE_ADDRESSES,
                                                             segleft=3))),
        ("routing type 0 segments left 255", routed(type0(addresses=ROUTE_ADDRESSES,
                                                          segleft=255))),
        ("routing type 0 segments left 1, fixed destination sum",
         routed_fixed_sum(type0(addresses=ROUTE_ADDRESSES[:2]), 1)),
        ("routing type 0 segments left 1, no address", routed(type0(addresses=[], segleft=1))),
        ("routing type 0 segments left 2, odd length",
         routed_raw(routing_header(0, 2, ROUTE_ADDRESSES[:1], length=3), ROUTE_ADDRESSES[0])),
        ("routing type 0 segments left 2, odd length, padding sum",
         routed_raw(routing_header(0, 2, ROUTE_ADDRESSES[:1], length=3), "::")),
        ("segment routing segments left 0", routed(segment(addresses=ROUTE_ADDRESSES[:2],
                                                          segleft=0, lastentry=1))),
        ("segment routing segments left 1", routed(segment(addresses=ROUTE_ADDRESSES[:2],
                                                          segleft=1, lastentry=1))),
        ("segment routing segments left 2 of 3", routed(segment(addresses=ROUTE_ADDRESSES,
                                                               segleft=2, lastentry=2))),
        ("segment routing segments left 1, fixed destination sum",
         routed_fixed_sum(segment(addresses=ROUTE_ADDRESSES[:2], lastentry=1), 1)),
        ("segment routing segments left 1, last entry sum",
         routed_raw(routing_header(4, 1, ROUTE_ADDRESSES[:2]), ROUTE_ADDRESSES[1])),
        ("segment routing segments left 1, entry 0 sum",
         routed_raw(routing_header(4, 1, ROUTE_ADDRESSES[:2]), ROUTE_ADDRESSES[0])),
        ("routing type 2 segments left 0", routed(type0(type=2, addresses=[final0],
                                                        segleft=0))),
        ("routing type 2 segments left 1", routed(type0(type=2, addresses=[final0],
                                                        segleft=1))),
        ("routing type 3 segments left 1",
         routed_raw(routing_header(3, 1, ROUTE_ADDRESSES[:2]), ROUTE_ADDRESSES[1])),
        ("routing type 253 segments left 4",
         routed_raw(routing_header(253, 4, ROUTE_ADDRESSES), IPV6_HOSTS[1])),
        ("routing type 2 segments left 1, tcp data offset 4",
         routed_raw(routing_header(2, 1, [final0]), IPV6_HOSTS[1],
                    segment=tcp_header_bytes(4) + b"r" * 20)),
        ("routing type 2 segments left 1 on udp",
         bytes(ethernet(()) / IPv6(src=IPV6_HOSTS[0], dst=IPV6_HOSTS[1])
               / type0(type=2, addresses=[final0], segleft=1) / UDP(sport=5, dport=53)
               / Raw(b"u" * 8))),
        ("routing type 2 segments left 1, first fragment",
         bytes(ethernet(()) / IPv6(src=IPV6_HOSTS[0], dst=IPV6_HOSTS[1])
               / type0(type=2, addresses=[final0], segleft=1)
               / IPv6ExtHdrFragment(nh=6, offset=0, m=1, id=9) / Raw(tcp_header_bytes()))),
        ("hop, routing type 0 segments left 1, dest",
         routed(type0(addresses=ROUTE_ADDRESSES[:2], segleft=1), before=[IPv6ExtHdrHopByHop()],
                after=[IPv6ExtHdrDestOpt()])),
        ("hop, routing type 0 segments left 0, dest",
         routed(type0(segleft=0), before=[IPv6ExtHdrHopByHop()], after=[IPv6ExtHdrDestOpt()])),
    ]
    return frames


ROUTING_OUTCOMES = {
    "routing type 0 segments left 0": L.REASON_NONE,
    "routing type 0 segments left 1": L.REASON_NONE,
    "routing type 0 segments left 3 of 3": L.REASON_NONE,
    "routing type 0 segments left 255": L.REASON_NONE,
    "routing type 0 segments left 1, fixed destination sum": L.REASON_TCP_CHECKSUM,
    "routing type 0 segments left 1, no address": L.REASON_SEGMENTS_LEFT,
    "routing type 0 segments left 2, odd length": L.REASON_NONE,
    "routing type 0 segments left 2, odd length, padding sum": L.REASON_TCP_CHECKSUM,
    "segment routing segments left 0": L.REASON_NONE,
    "segment routing segments left 1": L.REASON_NONE,
    "segment routing segments left 2 of 3": L.REASON_NONE,
    "segment routing segments left 1, fixed destination sum": L.REASON_TCP_CHECKSUM,
    "segment routing segments left 1, last entry sum": L.REASON_TCP_CHECKSUM,
    "segment routing segments left 1, entry 0 sum": L.REASON_NONE,
    "routing type 2 segments left 0": L.REASON_NONE,
    "routing type 2 segments left 1": L.REASON_SEGMENTS_LEFT,
    "routing type 3 segments left 1": L.REASON_SEGMENTS_LEFT,
    "routing type 253 segments left 4": L.REASON_SEGMENTS_LEFT,
    "routing type 2 segments left 1, tcp data offset 4": L.REASON_MALFORMED,
    "routing type 2 segments left 1 on udp": L.REASON_NON_TCP,
    "routing type 2 segments left 1, first fragment": L.REASON_FRAGMENT,
    "hop, routing type 0 segments left 1, dest": L.REASON_NONE,
    "hop, routing type 0 segments left 0, dest": L.REASON_NONE,
}


def tcp_header_bytes(data_offset=5, options=b"", sport=4100, dport=443, seq=0x01020304,
                     ack=0x0A0B0C0D, flags=0x18, window=0x1234):
    header = (sport.to_bytes(2, "big") + dport.to_bytes(2, "big") + seq.to_bytes(4, "big")
              + ack.to_bytes(4, "big") + bytes([data_offset << 4, flags])
              + window.to_bytes(2, "big") + b"\x00\x00\x00\x00")
    return header + options


def first_fragment(body, ipv6=False, ident=0x3333):
    if ipv6:
        network = (IPv6(src=IPV6_HOSTS[2], dst=IPV6_HOSTS[0])
                   / IPv6ExtHdrFragment(nh=6, offset=0, m=1, id=ident))
    else:
        network = IP(src=IPV4_HOSTS[2], dst=IPV4_HOSTS[1], id=ident, proto=6, flags="MF")
    return bytes(ethernet(()) / network / Raw(body))


def bad_first_fragments():
    wscale_then_zero_length = b"\x03\x03\x07\x02\x00\x00\x00\x00"
    return [
        ("first fragment of 12 tcp bytes", first_fragment(tcp_header_bytes()[:12])),
        ("first fragment data offset 4", first_fragment(tcp_header_bytes(4) + b"d" * 16)),
        ("first fragment data offset past fragment",
         first_fragment(tcp_header_bytes(15) + b"d" * 16)),
        ("first fragment bad option",
         first_fragment(tcp_header_bytes(7, wscale_then_zero_length) + b"d" * 16)),
        ("ipv6 first fragment of 16 tcp bytes",
         first_fragment(tcp_header_bytes()[:16], ipv6=True)),
        ("ipv6 first fragment data offset 3",
         first_fragment(tcp_header_bytes(3) + b"d" * 20, ipv6=True)),
    ]


def spec_frames():
    frames = [("ipv6 payload length 0", jumbogram_frame()),
              ("ipv6 payload length 0 with a tag", jumbogram_frame(tags=("q",)))]
    for value in (50, 51, 135, 139, 140, 253, 254):
        frames.append((f"ipv6 next header {value} first", next_header_frame(value)))
        frames.append((f"ipv6 next header {value} after routing",
                       next_header_frame(value, IPv6ExtHdrRouting)))
    frames.append(("ipv6 next header 200", next_header_frame(200)))

    # chain length around the walker limit
    frames.append(("ipv6 eight extension headers", frame(ipv6=True, ext=chain(8),
                                                         payload=b"8" * 10)))
    frames.append(("ipv6 hop and seven more", frame(ipv6=True, payload=b"8" * 10,
                                                    ext=[IPv6ExtHdrHopByHop()] + chain(7))))
    frames.append(("ipv6 nine extension headers", frame(ipv6=True, ext=chain(9),
                                                        payload=b"9" * 10)))
    frames.append(("ipv6 twelve extension headers",
                   frame(ipv6=True, ext=chain(6) + chain(6, IPv6ExtHdrRouting),
                         payload=b"c" * 10)))
    frames.append(("ipv6 eight headers then udp",
                   bytes(ethernet(()) / IPv6(src=IPV6_HOSTS[0], dst=IPV6_HOSTS[1])
                         / IPv6ExtHdrDestOpt() / IPv6ExtHdrDestOpt() / IPv6ExtHdrDestOpt()
                         / IPv6ExtHdrDestOpt() / IPv6ExtHdrDestOpt() / IPv6ExtHdrDestOpt()
                         / IPv6ExtHdrDestOpt() / IPv6ExtHdrDestOpt()
                         / UDP(sport=5, dport=53) / Raw(b"u" * 8))))

    # routing headers of each type, with and without segments left
    frames += routing_frames()

    # hop-by-hop anywhere but first
    for label, headers in (("after dest", [IPv6ExtHdrDestOpt(), IPv6ExtHdrHopByHop()]),
                           ("after hop", [IPv6ExtHdrHopByHop(), IPv6ExtHdrHopByHop()]),
                           ("after routing", [IPv6ExtHdrRouting(segleft=0),
                                              IPv6ExtHdrHopByHop()]),
                           ("after atomic fragment", [IPv6ExtHdrFragment(offset=0, m=0, id=5),
                                                      IPv6ExtHdrHopByHop()]),
                           ("last of eight", chain(7) + [IPv6ExtHdrHopByHop()])):
        frames.append((f"ipv6 hop-by-hop {label}", frame(ipv6=True, ext=headers,
                                                          payload=b"h" * 12)))
    frames += bad_first_fragments()
    return frames


def multi_fault_frames():
    base4 = frame(payload=b"m" * 20)
    base6 = frame(ipv6=True, payload=b"m" * 20)
    udp = bytes(ethernet(()) / IP(src=IPV4_HOSTS[0], dst=IPV4_HOSTS[1]) / UDP(sport=5, dport=53)
                / Raw(b"q" * 30))
    fragment = ipv4_fragments(b"f" * 40, 3, ident=0x999)[1]
    l3 = 14

    def spoil_ip_sum(data):
        return patch(data, l3 + 10, bytes([data[l3 + 10] ^ 0x21]))

    def spoil_tcp_sum(data):
        return patch(data, len(data) - 1, bytes([data[-1] ^ 0x40]))

    dest_past_packet = bytes(ethernet(()) / IPv6(src=IPV6_HOSTS[0], dst=IPV6_HOSTS[1], plen=24)
                             / IPv6ExtHdrDestOpt(nh=50, len=3) / Raw(b"\x00" * 16))
    return [
        # (label, frame, mac error)
        ("oversize with mac error", frame(payload=bytes(9700)), 1),
        ("mac error on a short frame", base4[:30], 1),
        ("mac error on a bad ip checksum", spoil_ip_sum(base4), 1),
        ("mac error on arp", bytes(ethernet(()) / ARP()), 1),
        ("third tag with a bad ip checksum",
         spoil_ip_sum(bytes(ethernet(("q", "q", "q")) / IP() / TCP() / Raw(b"x" * 8))), 0),
        ("ipv4 version 5 with a bad checksum", patch(base4, l3, bytes([0x55])), 0),
        ("ipv4 ihl 4 with a bad checksum", patch(base4, l3, bytes([0x44])), 0),
        ("ipv4 length past frame with a bad checksum",
         patch(base4, l3 + 2, (len(base4) - l3 + 9).to_bytes(2, "big")), 0),
        ("ipv6 version 4 with payload length 0",
         patch(patch(base6, l3, bytes([0x40])), l3 + 4, b"\x00\x00"), 0),
        ("bad ip checksum on udp", spoil_ip_sum(udp), 0),
        ("bad ip checksum on a fragment", spoil_ip_sum(fragment), 0),
        ("bad ip checksum on tcp data offset 4", spoil_ip_sum(_data_offset_frame(4)), 0),
        ("ipv6 dest options past packet before esp", dest_past_packet, 0),
        ("ipv6 payload length 0 before esp",
         patch(next_header_frame(50), l3 + 4, b"\x00\x00"), 0),
        ("ipv6 nine headers with hop-by-hop last",
         frame(ipv6=True, ext=chain(8) + [IPv6ExtHdrHopByHop()], payload=b"z" * 4), 0),
        ("udp fragment with a bad ip checksum",
         spoil_ip_sum(bytes(ethernet(()) / IP(src=IPV4_HOSTS[0], dst=IPV4_HOSTS[1], flags="MF",
                                              proto=17) / Raw(b"u" * 48))), 0),
        ("fragment with a bad tcp checksum", spoil_tcp_sum(fragment), 0),
        ("first fragment data offset 4 with a bad checksum",
         spoil_tcp_sum(first_fragment(tcp_header_bytes(4) + b"d" * 16)), 0),
        ("tcp data offset 4 with a bad tcp checksum", spoil_tcp_sum(_data_offset_frame(4)), 0),
        ("bad option with a bad tcp checksum",
         spoil_tcp_sum(frame(raw_options=b"\x02\x00\x05\xb4", payload=b"o" * 12)), 0),
    ]
