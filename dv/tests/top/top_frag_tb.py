import logging
import os
import shutil
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cro_model import layout as L
from cro_model.fragments import FRAG_COUNTERS, Reassembly, row_sharing_keys, segment_blocks
from cro_model.streams import ABORT, END_OF_STREAM
from cro_model.top_model import Features

import cro_sim
import top_bench as B
from top_bench import Bench
from top_traffic import MASK32, Conversation, Item, ethernet

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

from scapy.layers.inet import IP, TCP, defragment, fragment  # noqa: E402
from scapy.layers.inet6 import IPv6, IPv6ExtHdrFragment, defragment6, fragment6  # noqa: E402
from scapy.layers.l2 import Ether  # noqa: E402
from scapy.packet import Raw  # noqa: E402
from scapy.utils import wrpcap  # noqa: E402

# CRO_STIMULUS_SEED changes the traffic and keeps the initial state of CRO_SEED
SEED = int(os.environ.get("CRO_STIMULUS_SEED", os.environ.get("CRO_SEED", "12345")))
FRAGMENTS = Features(out_of_order_buffer=True, fragment_reassembly=True)
FRAG_TIMEOUT = 0x0210
# make measure runs the later cases with more flows
MEASURE = os.environ.get("CRO_MEASURE", "0") == "1"


class Datagram:
    """One TCP segment of a conversation, cut into IP fragments at chosen byte ranges."""

    def __init__(self, conversation, side, offset, payload, ident, port=None, corrupt=False,
                 flags="PA", options=(), ack=None):
        self.conversation = conversation
        self.side = side
        self.offset = offset
        self.payload = bytes(payload)
        self.ident = ident
        self.port = conversation.ports[side] if port is None else port
        self.clean = not corrupt
        self.good = []
        # stream ranges where buffered bytes win over the datagram's
        self.wins = []
        source, destination = conversation.endpoints[side], conversation.endpoints[side ^ 1]
        self.addresses = (source[0], destination[0])
        # the payload of a syn starts one sequence number after it
        seq = (conversation.isn[side] + 1 + offset - int("S" in flags)) & MASK32
        if ack is None:
            ack = conversation.next[side ^ 1] if "A" in flags else 0
        segment = TCP(sport=source[1], dport=destination[1], seq=seq, ack=ack, flags=flags,
                      window=conversation.window, options=list(options)) / Raw(self.payload)
        if conversation.ipv6:
            self.whole = IPv6(src=source[0], dst=destination[0]) / segment
            self.transport = bytearray(bytes(self.whole)[40:])
        else:
            self.whole = IP(src=source[0], dst=destination[0], id=ident) / segment
            self.transport = bytearray(bytes(self.whole)[20:])
        if corrupt:
            self.transport[-1] ^= 0x5A

    def __len__(self):
        return len(self.transport)

    def network(self, start, data, more):
        if self.conversation.ipv6:
            return (IPv6(src=self.addresses[0], dst=self.addresses[1], nh=44)
                    / IPv6ExtHdrFragment(nh=6, id=self.ident, offset=start // 8, m=int(more))
                    / Raw(data))
        return (IP(src=self.addresses[0], dst=self.addresses[1], id=self.ident, proto=6,
                   flags="MF" if more else 0, frag=start // 8) / Raw(data))

    def piece(self, start, stop, more=None, port=None, good=True, note="fragment", data=None):
        if more is None:
            more = stop < len(self.transport)
        if data is None:
            data = bytes(self.transport[start:stop])
        frame = bytes(ethernet(self.conversation.tags) / self.network(start, data, more))
        if good:
            self.good.append(frame)
        return Item(self.port if port is None else port, frame, self.conversation, note)

    def bounds(self, size):
        return [(start, min(start + size, len(self))) for start in range(0, len(self), size)]

    def pieces(self, size, order="in order", rng=None, port=None):
        items = [self.piece(start, stop, port=port) for start, stop in self.bounds(size)]
        return arrange(items, order, rng)

    def scapy_pieces(self, size, order="in order", rng=None):
        """scapy's own fragmentation of the whole segment."""
        if self.conversation.ipv6:
            packet = IPv6(src=self.addresses[0], dst=self.addresses[1]) / IPv6ExtHdrFragment(
                nh=6, id=self.ident) / Raw(bytes(self.transport))
            parts = fragment6(packet, size + 48)
        else:
            packet = IP(src=self.addresses[0], dst=self.addresses[1], id=self.ident,
                        proto=6) / Raw(bytes(self.transport))
            parts = fragment(packet, fragsize=size)
        items = []
        for part in parts:
            frame = bytes(ethernet(self.conversation.tags) / part)
            self.good.append(frame)
            items.append(Item(self.port, frame, self.conversation, "fragment"))
        return arrange(items, order, rng)

    def reference(self):
        """The TCP segment as scapy's defragment rebuilds it from the accepted fragments."""
        if self.conversation.ipv6:
            packets = [Ether(frame)[IPv6] for frame in self.good]
            whole = defragment6(packets)
            # scapy leaves the rebuilt payload raw, so it is dissected again
            whole = IPv6(bytes(whole)) if whole is not None else None
        else:
            packets = [Ether(frame)[IP] for frame in self.good]
            rebuilt = [packet for packet in defragment(packets)
                       if not packet.flags.MF and packet.frag == 0]
            whole = rebuilt[0] if len(rebuilt) == 1 else None
        if whole is None or not whole.haslayer(TCP):
            return None
        segment = whole[TCP]
        return (segment.seq + int(segment.flags.S)) & MASK32, bytes(segment.payload)


def arrange(items, order, rng):
    if order == "reversed":
        return items[::-1]
    if order == "shuffled":
        items = list(items)
        rng.shuffle(items)
    return items


def conversation_at(rng, name, index, ipv6=None, **options):
    placement = ((0, 0), (1, 1), (0, 1), (1, 0))[index % 4]
    settings = dict(ipv6=bool(index & 1) if ipv6 is None else ipv6,
                    tags=((), ("q",), ("ad", "q"))[index % 3], client_port=placement[0],
                    server_port=placement[1], wscale=(7, 7), timestamps=False)
    settings.update(options)
    return Conversation(rng, name, **settings)


def send_datagram(conversation, side, datagram):
    """Moves the script past a datagram sent in order."""
    conversation.sent[side] += datagram.payload
    conversation.next[side] = (conversation.next[side] + len(datagram.payload)) & MASK32


async def setup(dut, seed, name, **options):
    bench = Bench(dut, seed=seed, features=FRAGMENTS, name=name, **options)
    await bench.start()
    return bench


async def phases(bench, *steps):
    for scripts in steps:
        await bench.run([script for script in scripts if script])
        await bench.quiesce()


def reassembly(bench):
    return bench.model.datagrams.get("engine")


def frag_held(bench):
    engine = reassembly(bench)
    return engine.held_blocks() if engine else 0


def expire(bench, timeout):
    engine = reassembly(bench)
    return engine.expire(bench.now(), timeout) if engine else []


def delivered_at(bench, conversation, side, offset, length):
    """Bytes the scanner saw for a stream range, None where a byte was not delivered."""
    flow = None
    for item in bench.items:
        if item.conversation is conversation and item.outcome.flow is not None:
            flow = item.outcome.flow
            break
    if flow is None or flow.sides[side].stream is None:
        return None
    flow_id = bench.binding.get(flow.number)
    seen = bench.lanes[flow.sides[side].stream.lane].streams.get((flow_id, side))
    if seen is None:
        return None
    out = bytearray()
    for position in range(offset, offset + length):
        for start, data in seen.runs:
            if start <= position < start + len(data):
                out.append(data[position - start])
                break
        else:
            return None
    return bytes(out)


def check_reference(bench, datagrams):
    """Each clean datagram as scapy reassembles it must sit in its delivered stream."""
    for datagram in datagrams:
        if not datagram.clean:
            continue
        conversation = datagram.conversation
        reference = datagram.reference()
        label = f"{conversation.name} datagram {datagram.ident:#x}"
        if reference is None:
            bench.error(f"{label}: scapy could not reassemble its accepted fragments")
            continue
        seq, payload = reference
        offset = (seq - conversation.isn[datagram.side] - 1) & MASK32
        if payload != datagram.payload:
            bench.error(f"{label}: scapy's reassembly differs from the segment sent")
        payload = bytearray(payload)
        for start, data in datagram.wins:
            payload[start - offset:start - offset + len(data)] = data
        payload = bytes(payload)
        seen = delivered_at(bench, conversation, datagram.side, offset, len(payload))
        if seen != payload:
            bench.error(f"{label}: {len(payload)} bytes at offset {offset} not delivered as "
                        f"scapy reassembles them")


def stream_numbers(frames, wanted):
    """tshark's TCP stream numbers of the wanted conversations, fragments' headers skipped."""
    numbers = {}
    chosen = []
    for data in frames:
        packet = Ether(data)
        if not packet.haslayer(TCP):
            continue
        network = packet[IPv6] if packet.haslayer(IPv6) else packet[IP]
        segment = packet[TCP]
        ends = tuple(sorted(((network.src, segment.sport), (network.dst, segment.dport))))
        if ends not in numbers:
            numbers[ends] = len(numbers)
            pair = (f"{network.src}:{segment.sport}", f"{network.dst}:{segment.dport}")
            if pair in wanted:
                chosen.append(numbers[ends])
    return chosen


def check_tshark(bench, conversations):
    """tshark's follow-TCP, which reassembles the fragments itself, against the scanner."""
    if shutil.which("tshark") is None:
        bench.error("tshark is not installed, the follow-TCP check cannot run")
        return
    folder = cro_sim.BUILD / "sim" / "top_pcap"
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"{bench.name}_{bench.seed}.pcap"
    wrpcap(str(path), [Ether(data) for data in bench.pcap])
    wanted = {bench.endpoint_pair(conversation): conversation for conversation in conversations}
    streams = B.parse_follow(B.run_tshark(path, stream_numbers(bench.pcap, wanted)))
    found = 0
    for pair, both in streams.items():
        conversation = wanted.get(pair)
        if conversation is None:
            continue
        found += 1
        for index, data in enumerate(both):
            delivered = bench.delivered_bytes(conversation, index)
            if delivered is not None and delivered != data:
                bench.error(f"{conversation.name} dir {index}: scanner stream of "
                            f"{len(delivered)} bytes differs from tshark's {len(data)}")
    if found < len(wanted):
        bench.error(f"tshark followed {found} of {len(wanted)} conversations")


async def check_fragment_counters(bench):
    for name, index in FRAG_COUNTERS.items():
        low = await bench.read(B.STATS + 8 * index)
        high = await bench.read(B.STATS + 8 * index + 4)
        seen = (high << 32) | low
        expected = bench.model.counters[name]
        if seen != expected:
            bench.error(f"counter {name}: expected {expected}, seen {seen}")


async def check_pool(bench):
    """Blocks held by buffered data and incomplete datagrams, nothing else."""
    expected = bench.model.cfg["pool_blocks"] - segment_blocks(bench.model) - frag_held(bench)
    seen = await bench.read_counter("free_blocks")
    if seen != expected:
        bench.error(f"gauge free_blocks: expected {expected}, seen {seen} "
                    f"({frag_held(bench)} blocks in open datagrams)")
    if not frag_held(bench) and not segment_blocks(bench.model):
        for name, size in (("free_nodes", "node_count"), ("free_seg_arrays", "seg_arrays")):
            seen = await bench.read_counter(name)
            if seen != bench.model.cfg[size]:
                bench.error(f"gauge {name}: expected {bench.model.cfg[size]}, seen {seen}")


async def finish(bench, datagrams=(), conversations=(), differ=None):
    await bench.quiesce()
    bench.check_streams()
    check_reference(bench, datagrams)
    await check_pool(bench)
    await check_fragment_counters(bench)
    await bench.check_counter_values()
    popped = await bench.pop_events()
    if differ is not None:
        check_differ(bench, popped, differ)
    await bench.check_events(popped)
    if conversations:
        check_tshark(bench, conversations)
    if bench.errors:
        raise AssertionError(f"{len(bench.errors)} errors, first: " + "; ".join(bench.errors[:8]))


def flow_of(bench, conversation):
    for item in bench.items:
        if item.conversation is conversation and item.outcome.flow is not None:
            return item.outcome.flow
    return None


def check_differ(bench, popped, differ):
    """EVENT_RETRANS_DIFFER of each named conversation, as (dir, seq, detail), against the list
    the test gives, whatever the model raises."""
    for conversation, wanted in differ.items():
        flow = flow_of(bench, conversation)
        flow_id = bench.binding.get(flow.number) if flow is not None else None
        if flow_id is None:
            bench.error(f"{conversation.name}: no flow ID seen, its events cannot be checked")
            continue
        seen = sorted((direction, seq, detail) for kind, flow, direction, seq, detail in popped
                      if kind == L.EVENT_RETRANS_DIFFER and flow == flow_id)
        if seen != sorted(wanted):
            bench.error(f"{conversation.name}: EVENT_RETRANS_DIFFER (dir, seq, detail) "
                        f"{[tuple(hex(value) for value in event) for event in seen]}, expected "
                        f"{[tuple(hex(value) for value in event) for event in sorted(wanted)]}")


def check_body(bench, conversation, expected):
    """The whole client stream as the test builds it, apart from the model."""
    seen = bench.delivered_bytes(conversation, 0)
    if seen is None or seen != bytes(expected):
        first = None if seen is None else next(
            (position for position, (a, b) in enumerate(zip(seen, expected)) if a != b),
            min(len(seen), len(expected)))
        bench.error(f"{conversation.name}: client stream of "
                    f"{None if seen is None else len(seen)} bytes differs from the "
                    f"{len(expected)} expected from byte {first}")


def opened(rng, conversations, side=0, length=100):
    scripts = []
    for conversation in conversations:
        script = conversation.handshake()
        if length:
            script.append(conversation.data(side, length))
        scripts.append(script)
    return scripts


def closed(conversations):
    return [[conversation.data(0, 60), conversation.fin(0), conversation.fin(1),
             conversation.ack(0)] for conversation in conversations]


# orders, families and ports

@cocotb.test()
async def frag_orders(dut):
    bench = await setup(dut, SEED + 40, "frag_orders", scan_ready=0.8, pt_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    conversations = [conversation_at(rng, f"order{index}", index) for index in range(12)]
    opening = opened(rng, conversations)
    datagrams = []

    # one datagram per flow, cut by scapy, in order, reversed or shuffled, flows interleaved
    first = []
    for index, conversation in enumerate(conversations):
        side = index % 2
        datagram = Datagram(conversation, side, conversation.offset(side),
                            conversation.payload(rng.randint(60, 3000)), rng.getrandbits(16))
        order = ("in order", "reversed", "shuffled")[index % 3]
        first.append(datagram.scapy_pieces(8 * rng.randint(8, 60), order, rng))
        send_datagram(conversation, side, datagram)
        datagrams.append(datagram)

    # a second datagram spread over both ports, its last fragment sent once the rest is taken
    spread = []
    last = []
    for index, conversation in enumerate(conversations):
        side = index % 2
        datagram = Datagram(conversation, side, conversation.offset(side),
                            conversation.payload(rng.randint(200, 2400)), rng.getrandbits(16))
        items = [datagram.piece(start, stop, port=rng.randint(0, 1))
                 for start, stop in datagram.bounds(8 * rng.randint(6, 40))]
        rng.shuffle(items)
        spread.append(items[:-1])
        last.append(items[-1:])
        send_datagram(conversation, side, datagram)
        datagrams.append(datagram)

    await phases(bench, opening, first, spread, last, closed(conversations))
    await finish(bench, datagrams, conversations)


# drops with their events, counters and returned blocks

@cocotb.test()
async def frag_drops(dut):
    bench = await setup(dut, SEED + 41, "frag_drops")
    await bench.bring_up()
    rng = bench.rng
    cases = ("duplicate", "partial_overlap", "tiny_first", "short_header_first",
             "duplicate_last", "second_last", "beyond_end", "last_before_received",
             "malformed", "checksum")
    conversations = [conversation_at(rng, name, index, ipv6=index % 2 == 1)
                     for index, name in enumerate(cases)]
    opening = opened(rng, conversations)
    datagrams = []
    scripts = []
    for conversation in conversations:
        case = conversation.name
        datagram = Datagram(conversation, 0, conversation.offset(0),
                            conversation.payload(rng.randint(600, 1600)), rng.getrandbits(16),
                            corrupt=case == "checksum")
        cut = datagram.bounds(8 * rng.randint(10, 25))
        good = [datagram.piece(start, stop) for start, stop in cut]
        end = len(datagram)
        head, middle, tail = cut[0], cut[1], cut[-1]
        bad = []
        if case == "duplicate":
            bad = [(2, datagram.piece(*middle, good=False, note="duplicate"))]
        elif case == "partial_overlap":
            bad = [(2, datagram.piece(middle[0] + 8, middle[1] + 8, more=True, good=False,
                                      note="overlap"))]
        elif case == "tiny_first":
            bad = [(0, datagram.piece(0, 16, more=True, good=False, note="tiny"))]
        elif case == "short_header_first":
            # 24 bytes of a 20-byte header with options announced as 32 bytes
            data = bytearray(datagram.transport[:24])
            data[12] = (8 << 4) | (data[12] & 0xF)
            bad = [(0, datagram.piece(0, 24, more=True, good=False, data=bytes(data),
                                      note="tiny"))]
        elif case == "duplicate_last":
            good = good[1:] + good[:1]
            bad = [(len(good) - 1, datagram.piece(*tail, good=False, note="duplicate last"))]
        elif case == "second_last":
            good = [good[-1]] + good[:-1]
            bad = [(1, datagram.piece(middle[0], middle[0] + 8, more=False, good=False,
                                      note="second last"))]
        elif case == "beyond_end":
            good = [good[-1]] + good[:-1]
            bad = [(1, datagram.piece(end + 16, end + 32, more=True, good=False,
                                      data=bytes(16), note="beyond end"))]
        elif case == "last_before_received":
            # a last fragment in the hole before bytes already taken
            good = [good[0], good[2], good[1]] + good[3:]
            bad = [(2, datagram.piece(middle[0], middle[0] + 8, more=False, good=False,
                                      note="early last"))]
        elif case == "malformed":
            bad = [(1, datagram.piece(middle[0], middle[0] + 12, more=True, good=False,
                                      note="odd length")),
                   (1, datagram.piece(middle[0], middle[0], more=True, good=False,
                                      note="empty"))]
        script = list(good)
        for position, item in sorted(bad, key=lambda entry: -entry[0]):
            script.insert(position, item)
        scripts.append(script)
        if case != "checksum":
            send_datagram(conversation, 0, datagram)
        datagrams.append(datagram)

    await phases(bench, opening, scripts, closed(conversations))
    await finish(bench, datagrams)


# the size limit and the fragment timeout

@cocotb.test()
async def frag_size_limit(dut):
    bench = await setup(dut, SEED + 42, "frag_size_limit")
    await bench.bring_up()
    rng = bench.rng
    conversations = [conversation_at(rng, f"size{index}", index, ipv6=index >= 2)
                     for index in range(4)]
    opening = opened(rng, conversations)
    datagrams = []
    scripts = []
    for index, conversation in enumerate(conversations):
        # 9,216 bytes of IP payload exactly, then one that ends 8 bytes beyond
        limit = 9216 - 20 + (8 if index % 2 else 0)
        datagram = Datagram(conversation, 0, conversation.offset(0),
                            conversation.payload(limit), rng.getrandbits(16))
        order = "in order" if index < 2 else "shuffled"
        scripts.append(datagram.pieces(1480, order, rng))
        if index % 2:
            datagram.clean = False
        else:
            send_datagram(conversation, 0, datagram)
        datagrams.append(datagram)
    await phases(bench, opening, scripts, closed(conversations))
    await finish(bench, datagrams)


@cocotb.test()
async def frag_timeout(dut):
    bench = await setup(dut, SEED + 43, "frag_timeout")
    await bench.bring_up(tick_cycles=64)
    timeout = 200
    await bench.write(FRAG_TIMEOUT, timeout)
    bench.model.configure(frag_timeout=timeout)
    rng = bench.rng
    conversations = [conversation_at(rng, f"late{index}", index) for index in range(8)]
    opening = opened(rng, conversations)
    datagrams = []
    held = []
    missing = []
    for index, conversation in enumerate(conversations):
        datagram = Datagram(conversation, 0, conversation.offset(0),
                            conversation.payload(rng.randint(400, 2000)), rng.getrandbits(16))
        items = datagram.pieces(8 * rng.randint(30, 60), "shuffled", rng)
        if index < 6:
            # one fragment held back, so the datagram stays open until the timeout
            datagram.clean = False
            missing.append(items.pop())
        else:
            send_datagram(conversation, 0, datagram)
        held.append(items)
        datagrams.append(datagram)
    await phases(bench, opening, held)

    # nothing expires before the timeout
    early = await bench.read(B.STATS + 8 * FRAG_COUNTERS["frag_timeouts"])
    if early:
        bench.error(f"{early} datagrams timed out before FRAG_TIMEOUT")
    expected_free = bench.model.cfg["pool_blocks"] - frag_held(bench)
    seen = await bench.read_counter("free_blocks")
    if seen != expected_free:
        bench.error(f"free blocks {seen} while six datagrams are open, expected {expected_free}")

    # table sweep of about 5,200 cycles plus a descriptor read and frees per datagram
    await ClockCycles(dut.clk, 64 * (timeout + 2) + 5200 + 6 * 400)
    expire(bench, timeout)

    # a fragment held back opens a datagram of its own, which times out again
    await phases(bench, [missing[:1]])
    await ClockCycles(dut.clk, 64 * (timeout + 2) + 5200 + 400)
    expire(bench, timeout)
    await phases(bench, closed(conversations))
    await finish(bench, datagrams)


# datagrams against buffered bytes

@cocotb.test()
async def frag_placement(dut):
    bench = await setup(dut, SEED + 44, "frag_placement", scan_ready=0.8)
    await bench.bring_up()
    rng = bench.rng
    names = ("lands_late", "fills_hole", "surrounds_first_wins", "surrounds_last_wins")
    conversations = [conversation_at(rng, name, index) for index, name in enumerate(names)]
    opening = opened(rng, conversations, length=0)
    for conversation in conversations:
        conversation.body = [conversation.payload(6000), b""]
    for conversation in conversations[2:]:
        server = conversation.endpoints[1][0]
        await bench.set_policy(conversations.index(conversation), server,
                               128 if conversation.ipv6 else 32,
                               conversation.name.endswith("last_wins"),
                               ipv6=conversation.ipv6)

    def at(conversation, start, end, data=None):
        payload = conversation.body[0][start:end] if data is None else data
        return conversation.at(0, start, payload, "range")

    def datagram(conversation, start, end, data=None):
        payload = conversation.body[0][start:end] if data is None else data
        gram = Datagram(conversation, 0, start, payload, rng.getrandbits(16))
        return gram, gram.pieces(8 * rng.randint(20, 60), "shuffled", rng)

    datagrams = []
    first, second, third = [], [], []

    # lands out of order, then in-order bytes reach it
    late = conversations[0]
    gram, items = datagram(late, 2000, 3500)
    datagrams.append(gram)
    first.append([at(late, 0, 1000)] + items)
    second.append([at(late, 1000, 2000)])
    third.append([at(late, 3500, 4000)])

    # fills the hole between the in-order point and a buffered segment
    hole = conversations[1]
    gram, items = datagram(hole, 1000, 2500)
    datagrams.append(gram)
    first.append([at(hole, 0, 1000), at(hole, 2500, 3200)])
    second.append(items)
    third.append([at(hole, 3200, 4000)])

    # surrounds a buffered segment whose bytes differ, under each policy
    for conversation in conversations[2:]:
        changed = bytes(byte ^ 0xFF for byte in conversation.body[0][1500:1800])
        gram, items = datagram(conversation, 1000, 2600)
        gram.clean = False
        datagrams.append(gram)
        first.append([at(conversation, 0, 800), at(conversation, 1500, 1800, changed)])
        second.append(items)
        third.append([at(conversation, 800, 1000), at(conversation, 2600, 4000)])

    for conversation in conversations:
        conversation.sent[0] = bytearray(conversation.body[0][:4000])
        conversation.next[0] = (conversation.isn[0] + 1 + 4000) & MASK32
    await phases(bench, opening, first, second, third,
                 closed(conversations))
    await finish(bench, datagrams)


# full descriptor table and full pool

@cocotb.test()
async def frag_open_4096(dut):
    bench = await setup(dut, SEED + 45, "frag_open_4096")
    await bench.bring_up(pool=8192, nodes=4096)
    rng = bench.rng
    owner = conversation_at(rng, "owner", 0, ipv6=False)
    conversations = [owner]
    await phases(bench, opened(rng, conversations))

    # 4,096 datagrams opened by their second fragment, then a 4,097th refused
    start = owner.offset(0)
    grams = []
    payload = owner.payload(64)
    for index in range(4097):
        grams.append(Datagram(owner, 0, start, payload, index, port=index & 1))
    opening = [gram.piece(32, 40, more=True) for gram in grams]
    grams[4096].good.clear()
    await phases(bench, [opening[0:4096:2], opening[1:4096:2]], [opening[4096:]])
    seen = await bench.read_counter("free_blocks")
    if seen != 8192 - 4096:
        bench.error(f"free blocks {seen} with 4,096 datagrams open, expected {8192 - 4096}")

    # the last opened datagram completes in order and frees its descriptor for a new one
    chosen = grams[4095]
    for gram in grams:
        gram.clean = False
    chosen.clean = True
    rest = [chosen.piece(0, 32), chosen.piece(40, len(chosen))]
    owner.sent[0] += payload
    owner.next[0] = (owner.next[0] + len(payload)) & MASK32
    late = Datagram(owner, 0, owner.offset(0), owner.payload(300), 0xF000)
    send_datagram(owner, 0, late)
    await phases(bench, [rest], [late.pieces(64)], closed(conversations))
    await finish(bench, [chosen, late])


@cocotb.test()
async def frag_table_full(dut):
    """Datagrams that share both tag rows fill the ten ways and the stash, then are refused."""
    bench = await setup(dut, SEED + 48, "frag_table_full")
    await bench.bring_up()
    rng = bench.rng
    engine = bench.model.datagrams.setdefault("engine", Reassembly(bench.model))
    destination = "10.77.0.9"
    keys = row_sharing_keys(bench.model.cfg["digest_key"], "10.66.0.0", destination, 28)
    grams = []
    for index, (source, ident) in enumerate(keys):
        stranger = Conversation(rng, f"rows{index}", client=(source, 40000 + index),
                                server=(destination, 80), wscale=(7, 7))
        stranger.next = [stranger.isn[0] + 1, stranger.isn[1] + 1]
        grams.append(Datagram(stranger, 0, 0, stranger.payload(300), ident, port=0))

    # one port, so that the last two to arrive are the ones refused
    engine.table.capacity = 26
    halves = [gram.pieces(160) for gram in grams]
    await phases(bench, [[half[0] for half in halves]])
    engine.table.capacity = 4096

    # the 26 held complete and find no flow, and give their blocks back
    await phases(bench, [[half[1] for half in halves[:26]]])
    await finish(bench)


@cocotb.test()
async def frag_full_pool(dut):
    bench = await setup(dut, SEED + 46, "frag_full_pool")
    await bench.bring_up(pool=256, tick_cycles=64)
    await bench.write(B.LOW_WATERMARK, 0)
    await bench.write(B.HIGH_WATERMARK, 1)
    timeout = 300
    await bench.write(FRAG_TIMEOUT, timeout)
    bench.model.configure(frag_timeout=timeout)
    rng = bench.rng
    conversations = [conversation_at(rng, f"pool{index}", index) for index in range(2)]
    await phases(bench, opened(rng, conversations))

    # datagrams of 9,216 bytes without their first fragment, 31 blocks each, run the pool out
    owner = conversations[0]
    grams = [Datagram(owner, 0, owner.offset(0), owner.payload(9196), 0x100 + index)
             for index in range(10)]
    for gram in grams:
        gram.clean = False
    holding = [gram.pieces(1480)[1:] for gram in grams[:9]]
    newcomer = [grams[9].piece(1480, 2960)]
    await phases(bench, [sum(holding, [])], [newcomer])
    seen = await bench.read_counter("free_blocks")
    expected = 256 - frag_held(bench)
    if seen != expected:
        bench.error(f"free blocks {seen} with the pool exhausted, expected {expected}")

    # every open datagram times out and the pool is whole again
    await ClockCycles(dut.clk, 64 * (timeout + 2) + 5200 + 9 * 600)
    expire(bench, timeout)
    whole = Datagram(owner, 0, owner.offset(0), owner.payload(3000), 0x200)
    send_datagram(owner, 0, whole)
    await phases(bench, [whole.pieces(8 * 100)], closed(conversations))
    await finish(bench, [whole])


# reset under fragment traffic

@cocotb.test()
async def frag_reset_in_traffic(dut):
    bench = await setup(dut, SEED + 47, "frag_reset", scan_ready=0.8)
    await bench.bring_up()
    rng = bench.rng
    before = [conversation_at(rng, f"cut{index}", index) for index in range(8)]
    opening = opened(rng, before)
    await phases(bench, opening)
    scripts = []
    for index, conversation in enumerate(before):
        datagram = Datagram(conversation, index % 2, conversation.offset(index % 2),
                            conversation.payload(rng.randint(1000, 4000)), rng.getrandbits(16))
        scripts.append(datagram.pieces(8 * rng.randint(20, 60), "shuffled", rng))
    task = cocotb.start_soon(bench.run(scripts))
    await ClockCycles(dut.clk, rng.randint(800, 2000))
    task.cancel()
    for source in bench.sources:
        source.clear()
    bench.dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    await bench.reset(cycles=1)

    # a whole datagram from the first cycle after reset finds no flow once the block is up
    early = conversation_at(rng, "early", 0)
    early.next = [early.isn[0] + 1, early.isn[1] + 1]
    stray = Datagram(early, 0, 0, early.payload(600), 0x1234)
    for item in stray.pieces(8 * 30):
        bench.send(item)
    await bench.bring_up()

    after = [conversation_at(rng, f"after{index}", index) for index in range(6)]
    opening = opened(rng, after)
    datagrams = []
    scripts = []
    for index, conversation in enumerate(after):
        datagram = Datagram(conversation, 0, conversation.offset(0),
                            conversation.payload(rng.randint(500, 3000)), rng.getrandbits(16))
        scripts.append(datagram.pieces(8 * rng.randint(20, 60), "shuffled", rng))
        send_datagram(conversation, 0, datagram)
        datagrams.append(datagram)
    await phases(bench, opening, scripts, closed(after))
    bench.check_archive()
    await finish(bench, datagrams)


# datagrams against buffered bytes, one arrangement per flow, with the arrays walked in DRAM

def bodied(rng, names, length):
    conversations = []
    for index, name in enumerate(names):
        conversation = conversation_at(rng, name, index)
        conversation.body = [conversation.payload(length), b""]
        conversations.append(conversation)
    return conversations


def part(conversation, start, end, data=None):
    payload = conversation.body[0][start:end] if data is None else data
    return conversation.at(0, start, payload, "range")


def gram(rng, conversation, start, end, order="shuffled", spread=False):
    datagram = Datagram(conversation, 0, start, conversation.body[0][start:end],
                        rng.getrandbits(16))
    items = datagram.pieces(8 * rng.randint(12, 40), order, rng)
    if spread:
        for position, item in enumerate(items):
            item.port = position & 1
    return datagram, items


def finished(conversation):
    length = len(conversation.body[0])
    conversation.sent[0] = bytearray(conversation.body[0])
    conversation.next[0] = (conversation.isn[0] + 1 + length) & MASK32
    return [conversation.fin(0), conversation.fin(1), conversation.ack(0)]


def crowd(rng, count):
    """Connections holding one segment in each direction. The segment-array cache is
    direct-mapped, so three arrays a line push the earlier arrays out of it."""
    conversations = bodied(rng, [f"crowd{index}" for index in range(count)], 900)
    opening = []
    closing = []
    for conversation in conversations:
        conversation.body[1] = conversation.payload(900)
        script = conversation.handshake()
        for side in (0, 1):
            body = conversation.body[side]
            script += [conversation.at(side, 0, body[:100], "range"),
                       conversation.at(side, 500, body[500:], "range")]
        opening.append(script)
        script = [conversation.at(side, 100, conversation.body[side][100:500], "range")
                  for side in (0, 1)]
        for side in (0, 1):
            conversation.sent[side] = bytearray(conversation.body[side])
            conversation.next[side] = (conversation.isn[side] + 1 + 900) & MASK32
        closing.append(script + [conversation.fin(0), conversation.fin(1), conversation.ack(0)])
    return conversations, opening, closing


async def walk(bench, conversations):
    """Walks the segment arrays in DRAM, which must include some of the conversations named.

    An array still cached, or read since its last write-back, is not current in DRAM and is
    skipped, so only a walk that reaches none of them fails."""
    await bench.settle()
    walked = {entry[0] for entry in bench.shadow.walk(bench.memory)}
    holding = []
    for conversation in conversations:
        flow = flow_of(bench, conversation)
        if flow is not None and flow.sides[0].array:
            holding.append((conversation.name, bench.binding.get(flow.number) in walked))
    missed = [name for name, found in holding if not found]
    cocotb.log.info(f"walk reached {len(holding) - len(missed)} of {len(holding)} arrays of "
                    f"the datagram flows, not {missed}")
    if holding and len(missed) == len(holding):
        bench.error(f"the walk reached no array of the datagram flows {missed}, so their blocks "
                    f"and segments were not checked in DRAM")


@cocotb.test()
async def frag_lands_late(dut):
    bench = await setup(dut, SEED + 49, "frag_lands_late", scan_ready=0.8, pt_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    conversations = bodied(rng, [f"late{index}" for index in range(4)], 8000)
    others, crowding, leaving = crowd(rng, 24)
    datagrams = []
    first, second, third = [], [], []

    # two datagrams behind two holes, the second spread over both ports
    for index, conversation in enumerate(conversations):
        early, early_items = gram(rng, conversation, 2000, 3500)
        later, later_items = gram(rng, conversation, 5000, 6200, "reversed", spread=index & 1)
        datagrams += [early, later]
        first.append(conversation.handshake() + [part(conversation, 0, 1000)] + early_items)
        second.append(later_items)
        third.append([part(conversation, 1000, 2000), part(conversation, 3500, 5000),
                      part(conversation, 6200, 8000)] + finished(conversation))
    await phases(bench, first, second, crowding)
    await walk(bench, conversations)
    await phases(bench, third + leaving)
    for conversation in conversations:
        check_body(bench, conversation, conversation.body[0])
    await finish(bench, datagrams, conversations + others,
                 differ={conversation: [] for conversation in conversations})


@cocotb.test()
async def frag_fills_hole(dut):
    bench = await setup(dut, SEED + 50, "frag_fills_hole", scan_ready=0.8, pt_ready=0.9)
    await bench.bring_up()
    rng = bench.rng

    # buffered ranges, the datagram, then the plain ranges that complete the body
    arrangements = {
        "at_point": ([(0, 1000), (2500, 3200)], (1000, 2500), [(3200, 6000)]),
        "between": ([(0, 800), (1500, 2400), (3000, 3600)], (2400, 3000),
                    [(800, 1500), (3600, 6000)]),
        "prepend": ([(0, 800), (2500, 3300)], (1700, 2500), [(800, 1700), (3300, 6000)]),
        "append": ([(0, 800), (1500, 2300)], (2300, 3100), [(800, 1500), (3100, 6000)]),
    }
    names = [f"{name}{family}" for name in arrangements for family in (4, 6)]
    conversations = bodied(rng, names, 6000)
    others, crowding, leaving = crowd(rng, 24)
    datagrams = []
    first, second = [], []
    for index, conversation in enumerate(conversations):
        buffered, (start, end), rest = list(arrangements.values())[index // 2]
        datagram, items = gram(rng, conversation, start, end, spread=index % 3 == 0)
        datagrams.append(datagram)
        first.append(conversation.handshake()
                     + [part(conversation, low, high) for low, high in buffered] + items)
        second.append([part(conversation, low, high) for low, high in rest]
                      + finished(conversation))
    await phases(bench, first, crowding)
    await walk(bench, conversations)
    await phases(bench, second + leaving)
    for conversation in conversations:
        check_body(bench, conversation, conversation.body[0])
    await finish(bench, datagrams, conversations + others,
                 differ={conversation: [] for conversation in conversations})


def flipped(data):
    return bytes(byte ^ 0x5A for byte in data)


async def surrounds(dut, seed, name, last_wins):
    bench = await setup(dut, seed, name, scan_ready=0.8, pt_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    policy = int(last_wins)

    # the other policy by default, so that each flow's own comes from the prefix table
    await bench.set_policy_default(not last_wins)

    # in-order bytes, buffered ranges with those that differ, the datagram, the rest
    arrangements = {
        "out_of_order": ([(0, 800)], [(1500, 1800)], (1000, 2600), [(800, 1000)]),
        "in_order": ([(0, 1000)], [(1500, 1800)], (1000, 2600), []),
        "head": ([(0, 800), (2200, 3000)], [(2000, 2200)], (1200, 2200), [(800, 1200)]),
        "tail": ([(0, 800), (1200, 1800)], [(1800, 2000)], (1800, 2600), [(800, 1200)]),
        "two": ([(0, 800), (1300, 1500)], [(1900, 2100)], (1000, 2600), [(800, 1000)]),
        "equal": ([(0, 800), (1500, 1800)], [], (1000, 2600), [(800, 1000)]),
    }
    names = [f"{name}{family}" for name in arrangements for family in (4, 6)]
    conversations = bodied(rng, names, 5000)
    for index, conversation in enumerate(conversations):
        server = conversation.endpoints[1][0]
        await bench.set_policy(index, server, 128 if conversation.ipv6 else 32, last_wins,
                               ipv6=conversation.ipv6)
    others, crowding, leaving = crowd(rng, 24)
    datagrams = []
    first, second = [], []
    differ = {}
    for index, conversation in enumerate(conversations):
        plain, changed, (start, end), rest = list(arrangements.values())[index // 2]
        body = conversation.body[0]
        expected = bytearray(body)
        script = conversation.handshake() + [part(conversation, low, high)
                                             for low, high in plain]
        datagram, items = gram(rng, conversation, start, end, spread=index % 3 == 0)
        for low, high in changed:
            script.append(part(conversation, low, high, flipped(body[low:high])))
            if not last_wins:
                expected[low:high] = flipped(body[low:high])
                datagram.wins.append((low, flipped(body[low:high])))

        # one event per datagram, at its first overlapped byte, with all overlapped bytes
        overlapped = [(max(low, start), min(high, end)) for low, high in plain + changed
                      if low < end and high > start and low >= 1000]
        if changed:
            first_byte = min(low for low, _ in overlapped)
            length = sum(high - low for low, high in overlapped)
            differ[conversation] = [(0, (conversation.isn[0] + 1 + first_byte) & MASK32,
                                     length | (policy << 14))]
        else:
            differ[conversation] = []
        conversation.expected = bytes(expected)
        datagrams.append(datagram)
        first.append(script + items)
        last = max([end] + [high for _, high in plain + changed])
        second.append([part(conversation, low, high) for low, high in rest]
                      + [part(conversation, last, 5000)] + finished(conversation))
    await phases(bench, first, crowding)
    await walk(bench, conversations)
    await phases(bench, second + leaving)
    for conversation in conversations:
        check_body(bench, conversation, conversation.expected)
    await finish(bench, datagrams, others, differ=differ)


@cocotb.test()
async def frag_surrounds_first_wins(dut):
    await surrounds(dut, SEED + 51, "frag_surrounds_first_wins", last_wins=False)


@cocotb.test()
async def frag_surrounds_last_wins(dut):
    await surrounds(dut, SEED + 52, "frag_surrounds_last_wins", last_wins=True)


# a syn in fragments that recreates an expired flow

def again(rng, old):
    """A new connection on the 5-tuple of an old one."""
    return Conversation(rng, f"{old.name}_again", ipv6=old.ipv6, tags=old.tags,
                        client_port=old.ports[0], server_port=old.ports[1], wscale=(7, 7),
                        client=old.endpoints[0], server=old.endpoints[1])


def syn_datagram(rng, conversation, length):
    datagram = Datagram(conversation, 0, 0, conversation.payload(length), rng.getrandbits(16),
                        flags="S", options=[("WScale", 7)])
    conversation.sent[0] += datagram.payload
    conversation.next[0] = (conversation.isn[0] + 1 + length) & MASK32
    return datagram


def accepted(conversation):
    """The syn-ack and ack of a connection whose syn carried data the server did not take."""
    sent = conversation.next[0]
    conversation.next[0] = (conversation.isn[0] + 1) & MASK32
    script = [conversation.syn_ack(1)]
    conversation.next[0] = sent
    return script + [conversation.ack(0)]


def check_recreated(bench, olds, news, end, cause=None):
    """Each old flow deleted and its streams ended as given, and each new flow under a flow ID of
    its own with its client stream delivered once from offset 0."""
    if bench.model.counters["flows_deleted"] != len(olds):
        bench.error(f"the model deletes {bench.model.counters['flows_deleted']} flows, the "
                    f"stimulus recreates {len(olds)}")
    for old, new in zip(olds, news):
        before = flow_of(bench, old)
        after = flow_of(bench, new)
        if before is None or after is None or before is after:
            bench.error(f"{new.name}: the model gives the new connection no flow of its own")
            continue
        for index, side in enumerate(before.sides):
            stream = side.stream
            if stream is None:
                bench.error(f"{old.name} dir {index}: the old flow has no stream")
            elif (stream.end, stream.cause) != (end, cause):
                bench.error(f"{old.name} dir {index}: old stream ends with "
                            f"{(stream.end, stream.cause)}, expected {(end, cause)}")
        old_id = bench.binding.get(before.number)
        new_id = bench.binding.get(after.number)
        if new_id is None or new_id == old_id:
            bench.error(f"{new.name}: flow ID {new_id} seen, the old flow had {old_id}")
        check_body(bench, new, new.sent[0])


def check_all_free(bench):
    """Nothing may be held at the end, or check_pool leaves the node and array gauges out."""
    held = segment_blocks(bench.model) + frag_held(bench)
    if held:
        bench.error(f"the model still holds {held} blocks at the end")


async def expire_all(bench, timeout):
    # tick_cycles is 64, and a margin of 15 ticks covers the tick boundaries
    await ClockCycles(bench.dut.clk, 64 * (timeout + 15))


@cocotb.test()
async def frag_recreate_half_open(dut):
    bench = await setup(dut, SEED + 53, "frag_recreate_half_open", scan_ready=0.8)
    timeout = 200
    await bench.bring_up(tick_cycles=64, timeouts={"half_open_timeout": timeout,
                                                   "idle_timeout": timeout})
    rng = bench.rng
    olds = [conversation_at(rng, f"half_open{index}", index) for index in range(4)]
    await phases(bench, [[old.syn()] for old in olds])
    await expire_all(bench, timeout)

    # the syn's payload is stored for the new flow and delivered from offset 0
    news = [again(rng, old) for old in olds]
    datagrams = [syn_datagram(rng, new, rng.randint(200, 1200)) for new in news]
    grams = [datagram.pieces(8 * rng.randint(10, 30), ("in order", "shuffled")[index % 2], rng)
             for index, datagram in enumerate(datagrams)]
    rest = [accepted(new) + [new.data(0, rng.randint(100, 900)), new.data(1, 300)]
            + [new.fin(0), new.fin(1), new.ack(0)] for new in news]
    await phases(bench, grams, rest)
    if bench.model.counters["flows_deleted"] != len(olds):
        bench.error(f"the model deletes {bench.model.counters['flows_deleted']} flows, the "
                    f"stimulus expires {len(olds)}")
    for new in news:
        check_body(bench, new, new.sent[0])
    await finish(bench, datagrams)


@cocotb.test()
async def frag_recreate_expired(dut):
    bench = await setup(dut, SEED + 54, "frag_recreate_expired", scan_ready=0.8)
    timeout = 200
    await bench.bring_up(tick_cycles=64, timeouts={"half_open_timeout": timeout,
                                                   "idle_timeout": timeout})
    rng = bench.rng
    olds = bodied(rng, [f"expired{index}" for index in range(4)], 3000)
    await phases(bench, [old.handshake() + [part(old, 0, 700), part(old, 1500, 2200),
                                            old.data(1, 200)] for old in olds])
    await expire_all(bench, timeout)

    # the old flow holds an open stream and a segment, and the datagram that deletes it is
    # stored for the new flow all the same
    news = [again(rng, old) for old in olds]
    datagrams = [syn_datagram(rng, new, rng.randint(200, 1200)) for new in news]
    grams = [datagram.pieces(8 * rng.randint(10, 30), ("shuffled", "reversed")[index % 2], rng)
             for index, datagram in enumerate(datagrams)]
    rest = [accepted(new) + [new.data(0, rng.randint(100, 900)), new.data(1, 300),
                             new.fin(0), new.fin(1), new.ack(0)] for new in news]
    await phases(bench, grams, rest)
    check_recreated(bench, olds, news, ABORT, "expiry")
    check_all_free(bench)
    await finish(bench, datagrams)


@cocotb.test()
async def frag_syn_unfragmented(dut):
    """The syns of frag_recreate_half_open as whole packets, cut through on new flows."""
    bench = await setup(dut, SEED + 55, "frag_syn_unfragmented", scan_ready=0.8)
    await bench.bring_up()
    rng = bench.rng
    conversations = [conversation_at(rng, f"syn_data{index}", index) for index in range(4)]
    scripts = []
    for conversation in conversations:
        payload = conversation.payload(rng.randint(200, 1200))
        syn = conversation.frame(0, "S", ack=0, payload=payload, options=[("WScale", 7)])
        conversation.sent[0] += payload
        conversation.next[0] = (conversation.isn[0] + 1 + len(payload)) & MASK32
        scripts.append([conversation.item(0, syn, "syn with data")] + accepted(conversation)
                       + [conversation.data(0, rng.randint(100, 900)), conversation.data(1, 300),
                          conversation.fin(0), conversation.fin(1), conversation.ack(0)])
    await phases(bench, scripts)
    for conversation in conversations:
        check_body(bench, conversation, conversation.sent[0])
    await finish(bench, (), conversations)


# a fin in a datagram whose bytes were all delivered before

@cocotb.test()
async def frag_fin_old_payload(dut):
    bench = await setup(dut, SEED + 56, "frag_fin_old_payload", scan_ready=0.8, pt_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    conversations = [conversation_at(rng, f"fin_old{index}", index) for index in range(6)]
    opening = [conversation.handshake() + [conversation.data(0, rng.randint(300, 1200)),
                                           conversation.data(1, 300)]
               for conversation in conversations]
    await phases(bench, opening)

    # the datagram repeats the end of the client's bytes and adds the fin, so none is kept
    datagrams = []
    grams = []
    for index, conversation in enumerate(conversations):
        sent = len(conversation.sent[0])
        length = rng.randint(100, min(sent, 600))
        datagram = Datagram(conversation, 0, sent - length, conversation.sent[0][-length:],
                            rng.getrandbits(16), flags="FA")
        items = datagram.pieces(8 * rng.randint(5, 12), ("in order", "shuffled")[index % 2], rng)
        if index >= 4:
            for position, item in enumerate(items):
                item.port = position & 1
        conversation.next[0] = (conversation.next[0] + 1) & MASK32
        datagrams.append(datagram)
        grams.append(items)
    closing = [[conversation.fin(1), conversation.ack(0)] for conversation in conversations]
    await phases(bench, grams, closing)
    ended = [stream for flow, index, stream in bench.model.streams()
             if index == 0 and stream.end == END_OF_STREAM]
    if len(ended) != len(conversations):
        bench.error(f"the model ends {len(ended)} client streams at a fin, the stimulus "
                    f"closes {len(conversations)}")
    for conversation in conversations:
        check_body(bench, conversation, conversation.sent[0])
    await finish(bench, datagrams, conversations)


# ipv6 atomic fragments, handled as whole packets

def atomic(conversation, start, end, ident):
    """The bytes at [start, end) in one frame with a fragment header of offset 0 and M clear."""
    item = part(conversation, start, end)
    network = Ether(item.data)[IPv6]
    frame = bytes(ethernet(conversation.tags)
                  / IPv6(src=network.src, dst=network.dst, nh=44)
                  / IPv6ExtHdrFragment(nh=6, id=ident, offset=0, m=0)
                  / Raw(bytes(network.payload)))
    return Item(item.port, frame, conversation, "atomic fragment")


@cocotb.test()
async def frag_atomic(dut):
    bench = await setup(dut, SEED + 57, "frag_atomic", scan_ready=0.8, pt_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    conversations = [conversation_at(rng, f"atomic{index}", index, ipv6=True)
                     for index in range(4 if MEASURE else 2)]
    for conversation in conversations:
        conversation.body = [conversation.payload(4000), b""]
    datagrams = []
    first, second, third, fourth = [], [], [], []
    for conversation in conversations:
        # a datagram left open under the identification that the atomic frames reuse
        ident = rng.getrandbits(32)
        datagram = Datagram(conversation, 0, 2400, conversation.body[0][2400:3400], ident)
        pieces = datagram.pieces(8 * rng.randint(20, 40), "shuffled", rng)
        datagrams.append(datagram)
        first.append(conversation.handshake()
                     + [atomic(conversation, 0, 600, rng.getrandbits(32)),
                        atomic(conversation, 1200, 1800, ident)] + pieces[:-1])
        second.append([atomic(conversation, 600, 1200, ident),
                       atomic(conversation, 1800, 2400, ident)])
        third.append(pieces[-1:])
        fourth.append([atomic(conversation, 3400, 4000, ident)] + finished(conversation))
    await phases(bench, first, second, third, fourth)
    for conversation in conversations:
        check_body(bench, conversation, conversation.body[0])
    await finish(bench, datagrams, conversations)


# the tcp checksum of a datagram, from the sums of its fragments

def spoiled(datagram, position):
    datagram.transport[position] ^= 0x5A
    datagram.clean = False


def balanced(datagram, low, high):
    """Adds one to a 16-bit word in the first fragment and takes one from a word in the last,
    so the ones-complement sum, and with it the checksum, stays valid."""
    words = list(range(low, len(datagram) - 1, 2))
    up = next(position for position in words[:8]
              if datagram.transport[position:position + 2] != b"\xff\xff")
    down = next(position for position in reversed([word for word in words if word >= high])
                if datagram.transport[position:position + 2] != b"\x00\x00")
    for position, step in ((up, 1), (down, -1)):
        value = int.from_bytes(datagram.transport[position:position + 2], "big") + step
        datagram.transport[position:position + 2] = value.to_bytes(2, "big")
    datagram.clean = False


@cocotb.test()
async def frag_checksum(dut):
    bench = await setup(dut, SEED + 58, "frag_checksum", scan_ready=0.8, pt_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    conversations = bodied(rng, [f"checksum{index}" for index in range(4 if MEASURE else 2)],
                           5000)
    header = 20
    steps = [[], [], []]
    datagrams = []
    for conversation in conversations:
        body = bytearray(conversation.body[0])

        def cut(start, end):
            datagram = Datagram(conversation, 0, start, body[start:end], rng.getrandbits(16))
            return datagram, datagram.bounds(8 * rng.randint(12, 30))

        # an odd length that passes
        good, bounds = cut(300, 1077)
        steps[0].append(conversation.handshake() + [part(conversation, 0, 300)]
                        + arrange([good.piece(*bound) for bound in bounds], "shuffled", rng))
        datagrams.append(good)

        # one byte changed in the first fragment, a middle one and the checksum field. These
        # datagrams never reach the lookup, so their bytes can go again whole in the same phase
        script = []
        for start, end, where, order in ((1077, 1877, "first", "reversed"),
                                         (1877, 2701, "middle", "shuffled"),
                                         (2701, 3300, "checksum", "in order")):
            datagram, bounds = cut(start, end)
            middle = bounds[len(bounds) // 2]
            position = {"first": header + 5, "middle": middle[0] + 3, "checksum": 17}[where]
            spoiled(datagram, position)
            script += arrange([datagram.piece(*bound) for bound in bounds], order, rng)
            script.append(part(conversation, start, end))
            datagrams.append(datagram)

        # two words changed by +1 and -1 in different fragments still pass, and are delivered
        datagram, bounds = cut(3300, 4400)
        balanced(datagram, header, bounds[-1][0])
        body[3300:4400] = datagram.transport[header:]
        datagram.payload = bytes(datagram.transport[header:])
        steps[1].append(script + arrange([datagram.piece(*bound) for bound in bounds],
                                         "shuffled", rng))
        datagrams.append(datagram)
        conversation.body[0] = bytes(body)
        steps[2].append([part(conversation, 4400, 5000)] + finished(conversation))
    await phases(bench, *steps)
    for conversation in conversations:
        check_body(bench, conversation, conversation.body[0])
    await finish(bench, datagrams)


# datagrams that partly overlap the first and last blocks of buffered segments

async def bridges(dut, seed, name, last_wins):
    bench = await setup(dut, seed, name, scan_ready=0.8, pt_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    policy = int(last_wins)
    await bench.set_policy_default(not last_wins)

    # buffered ranges, the parts of them that differ, the datagram
    arrangements = {
        "bridge": ([(1000, 1600), (2200, 2800)], [(1500, 1600), (2200, 2300)], (1500, 2300)),
        "bridge_tail": ([(1000, 1600), (2200, 2800)], [(2200, 2260)], (1560, 2260)),
        "first_block": ([(2000, 3000)], [(2000, 2100)], (1200, 2100)),
        "last_block": ([(1000, 2000)], [(1960, 2000)], (1960, 2600)),
        "in_order_head": ([(1300, 2000)], [(1300, 1400)], (800, 1400)),
        "two_leaves": ([(2000, 2500), (6000, 6300), (9100, 9400)], [(2000, 2500), (9100, 9200)],
                       (1000, 9200)),
    }
    # each arrangement over one family, or over both under make measure
    if MEASURE:
        chosen = [(name, family) for name in arrangements for family in (4, 6)]
    else:
        chosen = [(name, (4, 6)[index & 1]) for index, name in enumerate(arrangements)]
    conversations = []
    for index, (name, family) in enumerate(chosen):
        buffered, _, (_, end) = arrangements[name]
        conversation = conversation_at(rng, f"{name}{family}", index, ipv6=family == 6)
        conversation.body = [conversation.payload(max([end] + [high for _, high in buffered])
                                                  + 600), b""]
        conversations.append(conversation)
    for index, conversation in enumerate(conversations):
        server = conversation.endpoints[1][0]
        await bench.set_policy(index, server, 128 if conversation.ipv6 else 32, last_wins,
                               ipv6=conversation.ipv6)
    datagrams = []
    first, second = [], []
    differ = {}
    for index, conversation in enumerate(conversations):
        buffered, changed, (start, end) = arrangements[chosen[index][0]]
        body = conversation.body[0]
        length = len(body)
        sent = bytearray(body)
        for low, high in changed:
            sent[low:high] = flipped(body[low:high])
        expected = bytearray(body)
        script = conversation.handshake() + [part(conversation, 0, 800)]
        script += [part(conversation, low, high, bytes(sent[low:high])) for low, high in buffered]
        datagram = Datagram(conversation, 0, start, body[start:end], rng.getrandbits(16))
        size = 8 * (rng.randint(100, 180) if end - start > 4000 else rng.randint(12, 40))
        items = datagram.pieces(size, "shuffled", rng)
        if index % 3 == 0:
            for position, item in enumerate(items):
                item.port = position & 1
        if not last_wins:
            for low, high in changed:
                expected[low:high] = sent[low:high]
                datagram.wins.append((low, bytes(sent[low:high])))
        overlapped = [(max(low, start), min(high, end)) for low, high in buffered
                      if low < end and high > start]
        event = (0, (conversation.isn[0] + 1 + min(low for low, _ in overlapped)) & MASK32,
                 sum(high - low for low, high in overlapped) | (policy << 14))
        differ[conversation] = [event]
        conversation.expected = bytes(expected)
        datagrams.append(datagram)
        first.append(script + items)

        # the rest of the body in frames of up to 1,400 bytes
        covered = sorted([(0, 800), (start, end)] + buffered)
        rest = []
        position = 0
        for low, high in covered + [(length, length)]:
            for cursor in range(position, low, 1400):
                rest.append(part(conversation, cursor, min(cursor + 1400, low)))
            position = max(position, high)
        second.append(rest + finished(conversation))
    await phases(bench, first, second)
    for conversation in conversations:
        check_body(bench, conversation, conversation.expected)
    await finish(bench, datagrams, differ=differ)


@cocotb.test()
async def frag_bridges_first_wins(dut):
    await bridges(dut, SEED + 59, "frag_bridges_first_wins", last_wins=False)


@cocotb.test()
async def frag_bridges_last_wins(dut):
    await bridges(dut, SEED + 60, "frag_bridges_last_wins", last_wins=True)


# syn datagrams on the 5-tuple of a closed or reset flow

async def recreate_closed(dut, seed, name, reset):
    bench = await setup(dut, seed, name, scan_ready=0.8)
    await bench.bring_up()
    rng = bench.rng
    prefix = "reset" if reset else "closed"
    olds = bodied(rng, [f"{prefix}{index}" for index in range(4 if MEASURE else 2)], 2000)
    opening = []
    for old in olds:
        old.body[1] = old.payload(1500)
        script = old.handshake() + [part(old, 0, 700), old.at(1, 0, old.body[1][:300], "range")]
        if reset:
            # both directions hold a segment behind a hole when the rst comes
            script += [part(old, 1200, 2000), old.at(1, 800, old.body[1][800:], "range")]
            old.next = [(old.isn[0] + 1 + 700) & MASK32, (old.isn[1] + 1 + 300) & MASK32]
            script.append(old.rst(0))
        else:
            script += [part(old, 700, 2000), old.at(1, 300, old.body[1][300:], "range")]
            old.sent = [bytearray(old.body[0]), bytearray(old.body[1])]
            old.next = [(old.isn[side] + 1 + len(old.body[side])) & MASK32 for side in (0, 1)]
            script += [old.fin(0), old.fin(1), old.ack(0)]
        opening.append(script)
    await phases(bench, opening)

    # a reset record still names the peer's flushed array, so the datagram deletes the old flow
    # as well as being stored for the new one
    news = [again(rng, old) for old in olds]
    datagrams = [syn_datagram(rng, new, rng.randint(200, 1200)) for new in news]
    grams = [datagram.pieces(8 * rng.randint(10, 30), ("shuffled", "reversed")[index % 2], rng)
             for index, datagram in enumerate(datagrams)]
    rest = [accepted(new) + [new.data(0, rng.randint(100, 900)), new.data(1, 300),
                             new.fin(0), new.fin(1), new.ack(0)] for new in news]
    await phases(bench, grams, rest)
    if reset:
        check_recreated(bench, olds, news, ABORT, "rst")
    else:
        check_recreated(bench, olds, news, END_OF_STREAM)
    check_all_free(bench)
    await finish(bench, datagrams)


@cocotb.test()
async def frag_recreate_closed(dut):
    await recreate_closed(dut, SEED + 61, "frag_recreate_closed", reset=False)


@cocotb.test()
async def frag_recreate_reset(dut):
    await recreate_closed(dut, SEED + 63, "frag_recreate_reset", reset=True)


# a syn datagram that creates its flow again in the cache line of a deleted record

@cocotb.test()
async def frag_recreate_in_line(dut):
    bench = await setup(dut, SEED + 62, "frag_recreate_in_line", scan_ready=0.8)
    timeout = 40
    await bench.bring_up(tick_cycles=64, timeouts={"half_open_timeout": timeout,
                                                   "idle_timeout": timeout})
    rng = bench.rng
    olds = bodied(rng, [f"in_line{index}" for index in range(4 if MEASURE else 2)], 3000)
    opening = []
    for index, old in enumerate(olds):
        if index % 2 == 0:
            opening.append([old.syn()])
        else:
            opening.append(old.handshake() + [part(old, 0, 700), part(old, 1500, 2200),
                                              old.data(1, 200)])
    await phases(bench, opening)
    await expire_all(bench, timeout)

    # an ack finds each record expired and deletes it, and its line stays cached
    await phases(bench, [[old.ack(0)] for old in olds])

    # timeouts off, because a new flow that expired at a tick boundary could not be predicted
    for register in (B.IDLE_TIMEOUT, B.HALF_OPEN_TIMEOUT):
        await bench.write(register, 0)
    bench.model.configure(idle_timeout=0, half_open_timeout=0)

    news = [again(rng, old) for old in olds]
    datagrams = [syn_datagram(rng, new, rng.randint(200, 1200)) for new in news]
    grams = [datagram.pieces(8 * rng.randint(10, 30), ("in order", "shuffled")[index % 2], rng)
             for index, datagram in enumerate(datagrams)]
    rest = [accepted(new) + [new.data(0, rng.randint(100, 900)), new.data(1, 300),
                             new.fin(0), new.fin(1), new.ack(0)] for new in news]
    await phases(bench, grams, rest)
    if bench.model.counters["flows_deleted"] != len(olds):
        bench.error(f"the model deletes {bench.model.counters['flows_deleted']} flows, the "
                    f"stimulus expires {len(olds)}")
    for new in news:
        check_body(bench, new, new.sent[0])
    await finish(bench, datagrams)


# datagrams against the packets of their direction that follow them. Their processing order is
# free, so every stimulus here gives the same streams in any order

async def passed(bench):
    while bench.pending_pt():
        await RisingEdge(bench.dut.clk)


async def offered(bench, limit=20000):
    """Waits until STAT_FRAG_DATAGRAMS reaches the datagrams the model has offered."""
    wanted = bench.model.counters["frag_datagrams"]
    start = bench.cycle
    while await bench.read(B.STATS + 8 * FRAG_COUNTERS["frag_datagrams"]) < wanted:
        if bench.cycle - start > limit:
            bench.error(f"STAT_FRAG_DATAGRAMS short of {wanted} after {limit} cycles")
            return


def split(rng, datagram, count, port=None):
    """The datagram in count fragments, the first holding at least the TCP header."""
    cuts = sorted(rng.sample(range(24, len(datagram), 8), count - 1))
    bounds = zip([0] + cuts, cuts + [len(datagram)])
    return [datagram.piece(start, stop, port=rng.randint(0, 1) if port is None else port)
            for start, stop in bounds]


async def stuck(bench, limit=30000):
    # a deadlocked port never quiesces, so give up long before the default limit
    if not await bench.quiesce(limit=limit):
        raise AssertionError(f"{len(bench.errors)} errors, first: " + "; ".join(bench.errors[:8]))


@cocotb.test()
async def frag_next_segment_close(dut):
    bench = await setup(dut, SEED + 64, "frag_next_segment_close")
    timeout = 100
    await bench.bring_up(tick_cycles=64, timeouts={"idle_timeout": timeout})
    rng = bench.rng
    conversations = []
    datagrams = []

    # direction 0 starts with 1,779 bytes in two fragments, and 400 bytes follow the datagram
    # on the same port a set number of cycles after its last fragment has passed through
    for delay in (0, 40, 70, 100, 130, 200):
        conversation = Conversation(rng, f"close{delay}", client_port=1, server_port=1)
        conversations.append(conversation)
        await phases(bench, [conversation.handshake()])
        datagram = Datagram(conversation, 0, 0, conversation.payload(1779), rng.getrandbits(16))
        datagrams.append(datagram)
        for item in (datagram.piece(0, 368), datagram.piece(368, len(datagram))):
            bench.send(item)
        send_datagram(conversation, 0, datagram)
        await passed(bench)
        await ClockCycles(dut.clk, delay)
        bench.send(conversation.data(0, 400))
        await stuck(bench)

    # an ack finds each flow expired, so the deletion ends direction 0 with abort at 2,179
    await expire_all(bench, timeout)
    await phases(bench, [[conversation.ack(1)] for conversation in conversations])
    aborted = [flow_of(bench, conversation).sides[0].stream for conversation in conversations]
    if any(stream.end != ABORT or stream.end_offset != 2179 for stream in aborted):
        bench.error("the model does not end every direction 0 with abort at 2,179")
    check_all_free(bench)
    await finish(bench, datagrams, conversations)


@cocotb.test()
async def frag_extended_behind_hole(dut):
    bench = await setup(dut, SEED + 65, "frag_extended_behind_hole")
    await bench.bring_up()
    rng = bench.rng
    conversations = []
    datagrams = []
    for index in range(8):
        hole = rng.randint(8, 1400)
        length = rng.randint(40, 1460)
        follow = (rng.randint(100, 1460), rng.randint(100, 1460))
        start = 1000 + hole
        end = start + length
        conversation = conversation_at(rng, f"extend{index}", index)
        conversation.body = [conversation.payload(end + sum(follow)), b""]
        conversations.append(conversation)
        await phases(bench, [conversation.handshake() + [part(conversation, 0, 1000)]])

        # the datagram behind the hole in 2 to 4 fragments on either port, and as soon as it is
        # offered two segments that continue it on the lane's port, then the fill
        datagram = Datagram(conversation, 0, start, conversation.body[0][start:end],
                            rng.getrandbits(16))
        datagrams.append(datagram)
        pieces = split(rng, datagram, rng.randint(2, 4))
        rng.shuffle(pieces)
        cocotb.log.info(f"{conversation.name}: datagram at {start} to {end} in {len(pieces)} "
                        f"fragments on ports {[item.port for item in pieces]}, segments to "
                        f"{end + sum(follow)}")
        for item in pieces:
            bench.send(item)
        await offered(bench)
        middle = end + follow[0]
        for low, high in ((end, middle), (middle, middle + follow[1]), (1000, start)):
            bench.send(part(conversation, low, high))
        await stuck(bench)
        await bench.run([finished(conversation)])
    for conversation in conversations:
        check_body(bench, conversation, conversation.body[0])
    await finish(bench, datagrams, conversations)


@cocotb.test()
async def frag_sixteen_last_shuffled(dut):
    bench = await setup(dut, SEED + 66, "frag_sixteen_last_shuffled")
    await bench.bring_up()
    rng = bench.rng
    rounds = 6
    datagrams = []
    for round_index in range(rounds):
        conversation = Conversation(rng, f"sixteen{round_index}", client_port=round_index & 1,
                                    server_port=round_index & 1)
        await phases(bench, [conversation.handshake() + [conversation.data(0, 100)]])

        # sixteen datagrams of consecutive ranges, some with a tiny first fragment that is
        # dropped, so their datagram stays open and leaves a hole
        tiny = set(rng.sample(range(16), 3))
        offset = conversation.offset(0)
        lasts = []
        holes = []
        for index in range(16):
            datagram = Datagram(conversation, 0, offset,
                                conversation.payload(rng.randint(60, 1400)), rng.getrandbits(16))
            datagrams.append(datagram)
            offset += len(datagram.payload)
            if index in tiny:
                holes.append(datagram)
                datagram.clean = False
                first = rng.choice((8, 16))
                bench.send(datagram.piece(0, first, port=rng.randint(0, 1), good=False,
                                          note="tiny"))
            else:
                first = 8 * rng.randint(3, 8)
                bench.send(datagram.piece(0, first, port=rng.randint(0, 1)))
            lasts.append(datagram.piece(first, len(datagram), port=rng.randint(0, 1)))
        await passed(bench)

        # the last fragments in any order on either port with acks of the direction among
        # them, then, while the datagrams are still being copied, segments on the direction's
        # lane that continue the sixteen ranges
        for _ in range(4):
            ack = conversation.ack(0)
            ack.port = rng.randint(0, 1)
            lasts.append(ack)
        rng.shuffle(lasts)
        for item in lasts:
            bench.send(item)
            await ClockCycles(dut.clk, rng.randint(0, 40))
        conversation.next[0] = (conversation.isn[0] + 1 + offset) & MASK32
        await ClockCycles(dut.clk, rng.randint(100, 600))
        for _ in range(4):
            bench.send(conversation.data(0, rng.randint(100, 1460)))
            await ClockCycles(dut.clk, rng.randint(20, 200))
        await stuck(bench)

        # the open datagrams' ranges sent whole, so nothing stays buffered in any order
        for datagram in holes:
            bench.send(conversation.at(0, datagram.offset, datagram.payload, "hole"))
        await stuck(bench)
    tiny = [event for event in bench.model.events if event.kind == L.EVENT_FRAG_TINY]
    if len(tiny) != 3 * rounds:
        bench.error(f"the model drops {len(tiny)} tiny first fragments, the stimulus sends "
                    f"{3 * rounds}")
    await finish(bench, datagrams)


async def spray(bench, scripts, gap, depth=4):
    """Sends the scripts interleaved without holding a flow's frames for the other port."""
    rng = bench.rng
    queues = [deque(script) for script in scripts if script]
    while queues:
        queue = rng.choice(queues)
        item = queue[0]
        if bench.sources[item.port].queue_occupancy_frames < depth:
            bench.send(item)
            queue.popleft()
            if not queue:
                queues.remove(queue)
        await ClockCycles(bench.dut.clk, rng.randint(1, gap))


@cocotb.test()
async def frag_random_split(dut):
    bench = await setup(dut, SEED + 67, "frag_random_split", scan_ready=0.9)
    await bench.bring_up()
    rng = bench.rng
    conversations = [conversation_at(rng, f"split{index}", index + 2) for index in range(2)]
    await phases(bench, [conversation.handshake() + [conversation.data(0, 100),
                                                     conversation.data(1, 100)]
                         for conversation in conversations])

    # Every piece is sent in stream order, plain ones on the direction's lane. A datagram's
    # fragments go in any order over both ports, and a direction has at most eight datagrams
    # a phase, so no processing order can open a ninth hole.
    datagrams = []
    for _ in range(3):
        scripts = []
        for conversation in conversations:
            # data frames acknowledge only what the other side had sent when the phase began,
            # because tshark takes bytes acknowledged before it saw them as lost
            begun = list(conversation.next)
            for side in (0, 1):
                ended = conversation.next[side ^ 1]
                conversation.next[side ^ 1] = begun[side ^ 1]
                script = []
                grams = 0
                for _ in range(rng.randint(6, 14)):
                    payload = conversation.payload(rng.randint(100, 1460))
                    if grams < 8 and rng.random() < 0.5:
                        grams += 1
                        datagram = Datagram(conversation, side, conversation.offset(side),
                                            payload, rng.getrandbits(16))
                        datagrams.append(datagram)
                        pieces = split(rng, datagram, rng.randint(2, 4))
                        rng.shuffle(pieces)
                        script += pieces
                        send_datagram(conversation, side, datagram)
                    else:
                        script.append(conversation.data(side, payload=payload))
                conversation.next[side ^ 1] = ended
                scripts.append(script)
        await spray(bench, scripts, 120)
        await stuck(bench)
    await phases(bench, [[conversation.fin(0), conversation.fin(1), conversation.ack(0)]
                         for conversation in conversations])
    await finish(bench, datagrams, conversations)
