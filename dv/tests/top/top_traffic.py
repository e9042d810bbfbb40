import ipaddress
import logging
from collections import Counter

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

from scapy.layers.inet import IP, TCP, UDP, fragment  # noqa: E402
from scapy.layers.inet6 import IPv6, IPv6ExtHdrFragment, fragment6  # noqa: E402
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether  # noqa: E402
from scapy.packet import Raw  # noqa: E402

MASK32 = 0xFFFFFFFF


class Item:
    """One frame of a script: the port it enters on and what it is for."""

    __slots__ = ("port", "data", "mac_error", "conversation", "note", "outcome", "index")

    def __init__(self, port, data, conversation=None, note="", mac_error=False):
        self.port = port
        self.data = bytes(data)
        self.mac_error = mac_error
        self.conversation = conversation
        self.note = note
        self.outcome = None
        self.index = None

    def __repr__(self):
        name = self.conversation.name if self.conversation else "-"
        return f"Item({name} {self.note} port {self.port}, {len(self.data)} bytes)"


def ethernet(tags):
    layer = Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
    for index, tag in enumerate(tags):
        layer = layer / (Dot1AD(vlan=100 + index) if tag == "ad" else Dot1Q(vlan=200 + index))
    return layer


class Conversation:
    """A TCP connection between a client and a server, producing its frames in order."""

    def __init__(self, rng, name, ipv6=False, tags=(), client_port=0, server_port=0,
                 wscale=(7, 7), timestamps=False, client=None, server=None,
                 client_isn=None, server_isn=None, window=65535):
        self.rng = rng
        self.name = name
        self.ipv6 = ipv6
        self.tags = tuple(tags)
        self.ports = (client_port, server_port)
        self.wscale = wscale
        self.timestamps = timestamps
        self.window = window
        if client is None:
            client = self.random_endpoint()
        if server is None:
            server = self.random_endpoint(port=rng.choice((80, 443, 8080, 25)))
        self.endpoints = (client, server)
        isn0 = rng.getrandbits(32) if client_isn is None else client_isn
        isn1 = rng.getrandbits(32) if server_isn is None else server_isn
        self.isn = [isn0, isn1]
        self.next = [isn0, isn1]
        self.ts = [rng.randrange(1, 1 << 30), rng.randrange(1, 1 << 30)]
        self.sent = [bytearray(), bytearray()]
        self.clean = True
        self.outstanding = Counter()

    def random_endpoint(self, port=None):
        rng = self.rng
        if self.ipv6:
            address = str(ipaddress.IPv6Address((0x20010DB8 << 96) | rng.getrandbits(64)))
        else:
            address = str(ipaddress.IPv4Address((10 << 24) | rng.getrandbits(24)))
        return address, port if port is not None else rng.randrange(1024, 65536)

    def frame(self, side, flags, seq=None, ack=None, payload=b"", options=None, window=None,
              ts=None):
        source, destination = self.endpoints[side], self.endpoints[side ^ 1]
        if options is None:
            options = []
            if self.timestamps:
                self.ts[side] += 1
                value = self.ts[side] if ts is None else ts
                options.append(("Timestamp", (value, self.ts[side ^ 1])))
        if self.ipv6:
            network = IPv6(src=source[0], dst=destination[0])
        else:
            network = IP(src=source[0], dst=destination[0])
        if seq is None:
            seq = self.next[side]
        if ack is None:
            ack = self.next[side ^ 1]
        segment = TCP(sport=source[1], dport=destination[1], seq=seq & MASK32, ack=ack & MASK32,
                      flags=flags, window=self.window if window is None else window,
                      options=options)
        packet = ethernet(self.tags) / network / segment
        if payload:
            packet = packet / Raw(payload)
        return bytes(packet)

    def item(self, side, data, note, port=None):
        return Item(self.ports[side] if port is None else port, data, self, note)

    # handshake

    def syn(self, side=0, length=0, window=None):
        options = []
        if self.wscale[side] is not None:
            options.append(("WScale", self.wscale[side]))
        if self.timestamps:
            options.append(("Timestamp", (self.ts[side], 0)))
        payload = self.payload(length) if length else b""
        data = self.frame(side, "S", ack=0, options=options, payload=payload, window=window)
        self.sent[side] += payload
        self.next[side] = (self.next[side] + 1 + len(payload)) & MASK32
        return self.item(side, data, "syn")

    def syn_ack(self, side=1, length=0, window=None):
        options = []
        if self.wscale[side] is not None:
            options.append(("WScale", self.wscale[side]))
        if self.timestamps:
            options.append(("Timestamp", (self.ts[side], self.ts[side ^ 1])))
        payload = self.payload(length) if length else b""
        data = self.frame(side, "SA", seq=self.isn[side], options=options, payload=payload,
                          window=window)
        self.sent[side] += payload
        self.next[side] = (self.isn[side] + 1 + len(payload)) & MASK32
        return self.item(side, data, "syn-ack")

    def handshake(self):
        return [self.syn(0), self.syn_ack(1), self.ack(0)]

    def ack(self, side):
        return self.item(side, self.frame(side, "A"), "ack")

    # data

    def payload(self, length):
        return self.rng.randbytes(length)

    def data(self, side, length=None, payload=None, port=None, flags="PA", note="data"):
        if payload is None:
            payload = self.payload(length)
        data = self.frame(side, flags, payload=payload)
        self.sent[side] += payload
        self.next[side] = (self.next[side] + len(payload)) & MASK32
        return self.item(side, data, note, port)

    def raw(self, side, seq_delta=0, payload=b"", flags="PA", note="raw", port=None, **fields):
        """A frame at next + seq_delta that does not move the script's sequence numbers."""
        data = self.frame(side, flags, seq=(self.next[side] + seq_delta) & MASK32,
                          payload=payload, **fields)
        return self.item(side, data, note, port)

    def fin(self, side, length=0):
        payload = self.payload(length) if length else b""
        data = self.frame(side, "FA", payload=payload)
        self.sent[side] += payload
        self.next[side] = (self.next[side] + len(payload) + 1) & MASK32
        return self.item(side, data, "fin")

    def rst(self, side, seq_delta=0):
        data = self.frame(side, "R", seq=(self.next[side] + seq_delta) & MASK32, ack=0,
                          options=[])
        return self.item(side, data, "rst")

    def offset(self, side):
        return (self.next[side] - self.isn[side] - 1) & MASK32

    def at(self, side, offset, payload, note="at", port=None, flags="PA"):
        """A frame at a stream offset, leaving the script's sequence numbers alone."""
        data = self.frame(side, flags, seq=(self.isn[side] + 1 + offset) & MASK32,
                          payload=payload)
        return self.item(side, data, note, port)

    def resend(self, side, start, end, port=None):
        """The bytes already sent at [start, end), as one frame with the same contents."""
        return self.at(side, start, bytes(self.sent[side][start:end]), "resend", port)

    def fragments(self, side, length, size):
        """An in-order segment sent as IP fragments of about size bytes each."""
        payload = self.payload(length)
        source, destination = self.endpoints[side], self.endpoints[side ^ 1]
        segment = TCP(sport=source[1], dport=destination[1], seq=self.next[side],
                      ack=self.next[side ^ 1], flags="PA", window=self.window) / Raw(payload)
        if self.ipv6:
            packet = IPv6(src=source[0], dst=destination[0]) / IPv6ExtHdrFragment(
                id=self.rng.getrandbits(32)) / segment
            pieces = fragment6(packet, size + 48)
        else:
            packet = IP(src=source[0], dst=destination[0], id=self.rng.getrandbits(16)) / segment
            pieces = fragment(packet, fragsize=size)
        self.sent[side] += payload
        self.next[side] = (self.next[side] + len(payload)) & MASK32
        return [self.item(side, bytes(ethernet(self.tags) / piece), "fragment")
                for piece in pieces]


def bypass_frames(port=0):
    """Frames that the parser decides, with their expected reason code."""
    client = ("10.9.0.1", 4000)
    server = ("10.9.0.2", 80)

    def tcp(**ip_fields):
        return (Ether(src="02:00:00:00:00:03", dst="02:00:00:00:00:04")
                / IP(src=client[0], dst=server[0], **ip_fields)
                / TCP(sport=client[1], dport=server[1], flags="PA", seq=7) / Raw(b"x" * 30))

    items = []

    def add(data, reason, note, mac_error=False):
        item = Item(port, data, None, note, mac_error)
        item.note = f"{note} ({reason})"
        items.append((item, reason))

    add(bytes(Ether() / IP(src=client[0], dst=server[0]) / UDP(sport=1, dport=2) / Raw(b"u" * 20)),
        1, "udp")
    add(bytes(Ether(type=0x0806) / Raw(b"\x00" * 46)), 1, "arp")
    add(bytes(Ether() / Dot1Q(vlan=1) / Dot1Q(vlan=2) / Dot1Q(vlan=3) / IP() / TCP()), 1,
        "third tag")
    add(bytes(tcp()), 2, "mac error", mac_error=True)

    bad_ip = bytearray(bytes(tcp()))
    bad_ip[24] ^= 0x01
    add(bytes(bad_ip), 3, "ip checksum")

    bad_tcp = bytearray(bytes(tcp()))
    bad_tcp[-1] ^= 0x55
    add(bytes(bad_tcp), 4, "tcp checksum")

    add(bytes(Ether(src="02:00:00:00:00:03", dst="02:00:00:00:00:04"))[:10], 5, "short")
    short_ip = bytearray(bytes(tcp()))
    short_ip[16:18] = (2000).to_bytes(2, "big")
    checksum_fix(short_ip, 14)
    add(bytes(short_ip), 5, "ip length past frame")
    add(bytes(Ether() / IPv6(src="2001:db8::1", dst="2001:db8::2", nh=50) / Raw(b"e" * 40)),
        6, "esp")
    jumbo = bytearray(bytes(Ether() / IPv6(src="2001:db8::1", dst="2001:db8::2")
                            / TCP(sport=5, dport=6, flags="S")))
    jumbo[18:20] = b"\x00\x00"
    add(bytes(jumbo), 6, "jumbogram")

    pieces = fragment(IP(src=client[0], dst=server[0], id=77)
                      / TCP(sport=client[1], dport=server[1], flags="PA", seq=9)
                      / Raw(b"f" * 200), fragsize=64)
    add(bytes(Ether() / pieces[0]), 7, "first fragment")
    add(bytes(Ether() / pieces[1]), 7, "second fragment")

    oversize = bytes(tcp() / Raw(b"o" * 9600))
    add(oversize, 12, "oversize")
    return items


def checksum_fix(frame, l3):
    header_len = 4 * (frame[l3] & 0xF)
    frame[l3 + 10:l3 + 12] = b"\x00\x00"
    total = 0
    for index in range(l3, l3 + header_len, 2):
        total += (frame[index] << 8) | frame[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    frame[l3 + 10:l3 + 12] = ((~total) & 0xFFFF).to_bytes(2, "big")


def reordered(rng, conversation, side, count, rate, sizes=(1, 1460), delay=(1, 6), holes=8,
              resend=0.0, port=None, other_port=0.0):
    """Data frames of one side, a share of them sent late behind later frames.

    At most holes frames are late at once, so the direction never buffers more than that many
    segments. A resend repeats bytes already sent, whole frames or a range across two of them,
    with equal contents."""
    late = []
    frames = []
    bounds = []

    def emit(item, start, end):
        frames.append(item)
        bounds.append((start, end))

    for position in range(count):
        start = conversation.offset(side)
        # the first frame binds the lane, so it is sent in order on the direction's own port
        chosen = port
        if position and rng.random() < other_port:
            chosen = conversation.ports[side] ^ 1
        item = conversation.data(side, rng.randint(*sizes), port=chosen)
        end = conversation.offset(side)
        if 0 < position < count - 1 and len(late) < holes and rng.random() < rate:
            late.append([position + rng.randint(*delay), item, start, end])
        else:
            emit(item, start, end)
        for entry in sorted(late, key=lambda entry: entry[0]):
            if entry[0] <= position:
                late.remove(entry)
                emit(*entry[1:])
        if bounds and rng.random() < resend:
            index = rng.randrange(max(0, len(bounds) - 8), len(bounds))
            first, stop = bounds[index]
            following = [bound for bound in bounds if bound[0] == stop]
            if following and rng.random() < 0.5:
                cut_start = rng.randrange(first, stop)
                cut_stop = rng.randrange(following[0][0], following[0][1]) + 1
                frames.append(conversation.resend(side, cut_start, cut_stop, port))
            else:
                frames.append(conversation.resend(side, first, stop, port))
    for entry in sorted(late, key=lambda entry: entry[0]):
        emit(*entry[1:])
    return frames
