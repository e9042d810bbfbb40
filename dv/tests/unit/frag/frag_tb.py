import logging
import os

import cocotb

from frag_bench import FragBench, Fragment  # noqa: F401

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

from scapy.layers.inet import IP, TCP, fragment  # noqa: E402
from scapy.layers.inet6 import IPv6, IPv6ExtHdrFragment, fragment6  # noqa: E402
from scapy.layers.l2 import Ether  # noqa: E402
from scapy.packet import Raw  # noqa: E402

RESULTS = os.environ.get("FRAG_RESULTS")
ETHER = Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
V4 = ["10.0.0.1", "10.0.0.2", "192.168.7.9", "172.16.3.4"]
V6 = ["2001:db8::1", "2001:db8::2", "2001:db8:77::9", "fd00::1234"]


def segment(rng, size, options=True):
    opts = [("MSS", 1460), ("WScale", 7), ("NOP", None), ("Timestamp", (rng.getrandbits(32), 0))]
    return TCP(sport=rng.randrange(1, 65536), dport=rng.randrange(1, 65536),
               seq=rng.getrandbits(32), ack=rng.getrandbits(32), flags="PA",
               window=rng.getrandbits(16), options=opts if options else []) / Raw(
        rng.randbytes(size))


# at least two fragments, so the packet is never left whole
def fit(size, units):
    return max(1, min(units, (size + 39) // 8))


def datagram_v4(rng, ident, size, units):
    units = fit(size, units)
    packet = IP(src=rng.choice(V4), dst=rng.choice(V4), id=ident) / segment(rng, size)
    return [bytes(ETHER / piece) for piece in fragment(packet, fragsize=8 * units)]


def datagram_v6(rng, ident, size, units):
    units = fit(size, units)
    packet = IPv6(src=rng.choice(V6), dst=rng.choice(V6)) / IPv6ExtHdrFragment(id=ident) / \
        segment(rng, size)
    return [bytes(ETHER / piece) for piece in fragment6(packet, 48 + 8 * units)]


def datagram(rng, ident, size, units):
    if rng.random() < 0.5:
        return datagram_v4(rng, ident & 0xFFFF, size, units)
    return datagram_v6(rng, ident, size, units)


def report(line):
    cocotb.log.info(line)
    if RESULTS:
        with open(RESULTS, "a") as out:
            out.write(line + "\n")


def finish(bench, fragments):
    bench.check_datagrams(fragments)
    bench.check_events()
    bench.check_stats()
    bench.check_levels()
    bench.check()


def sent_fragments(bench):
    return bench.sent_log


async def run(bench, frames_by_port, quiet=400):
    fragments = []
    for port, frames in frames_by_port:
        for frame in frames:
            fragments.append(bench.send(frame, port))
    await bench.drain(quiet=quiet)
    return fragments


@cocotb.test()
async def first_cycle_after_reset(dut):
    bench = FragBench(dut, "first_cycle")
    await bench.start()
    frames = datagram_v4(bench.rng, 0x101, 300, 8)
    fragments = [bench.send(frame, 0) for frame in frames]
    await bench.drain()
    finish(bench, fragments)
    assert len(bench.completed) == 1


@cocotb.test()
async def orders_ipv4_ipv6(dut):
    bench = FragBench(dut, "orders")
    await bench.start()
    rng = bench.rng
    fragments = []
    ident = 0x200
    for order in ("in order", "reversed", "shuffled"):
        for maker in (datagram_v4, datagram_v6):
            for size in (60, 700, 3000):
                ident += 1
                frames = maker(rng, ident, size, rng.choice([6, 23, 60]))
                if order == "reversed":
                    frames.reverse()
                elif order == "shuffled":
                    rng.shuffle(frames)
                fragments += [bench.send(frame, rng.randrange(2)) for frame in frames]
    await bench.drain()

    # interleaved across many datagrams and both ports, with backpressure
    for port in bench.ports:
        port.rate = 0.6
        port.pay_rate = 0.7
    mixed = []
    for _ in range(48):
        ident += 1
        mixed += datagram(rng, ident, rng.randrange(40, 1500), rng.choice([8, 30, 90]))
    rng.shuffle(mixed)
    fragments += [bench.send(frame, rng.randrange(2)) for frame in mixed]
    await bench.drain()
    finish(bench, fragments)
    assert len(bench.completed) == 66


@cocotb.test()
async def drops_and_events(dut):
    bench = FragBench(dut, "drops")
    await bench.start()
    rng = bench.rng
    fragments = []

    # exact duplicate and partial overlap
    frames = datagram_v4(rng, 0x301, 400, 8)
    fragments += [bench.send(frame) for frame in frames[:3] + [frames[1]]]
    overlapping = Ether(frames[2])
    overlapping[IP].frag = overlapping[IP].frag - 2
    del overlapping[IP].chksum
    fragments.append(bench.send(bytes(overlapping)))
    fragments += [bench.send(frame) for frame in frames[3:]]

    # tiny first fragments: under 20 bytes, and shorter than the header it announces
    frames = datagram_v6(rng, 0x302, 300, 2)
    fragments += [bench.send(frame) for frame in frames]
    fragments += [bench.send(frame) for frame in datagram_v4(rng, 0x303, 200, 3)[:1]]
    frames = datagram_v4(rng, 0x304, 300, 5)
    fragments += [bench.send(frame) for frame in frames[1:]]

    # a datagram that grows past 9,216 bytes is discarded with its blocks
    frames = datagram_v4(rng, 0x305, 9300, 150)
    fragments += [bench.send(frame) for frame in frames]

    # a duplicate last fragment, a second last fragment ending elsewhere, and one past the
    # known end
    frames = datagram_v6(rng, 0x306, 500, 16)
    fragments += [bench.send(frame) for frame in frames[:1] + frames[-1:] + frames[-1:]]
    late = Ether(frames[-1])
    late[IPv6ExtHdrFragment].offset += 4
    fragments.append(bench.send(bytes(late)))

    # a middle fragment whose length is not a multiple of eight
    frames = datagram_v4(rng, 0x307, 300, 8)
    odd = Ether(frames[1])
    odd[IP].remove_payload()
    odd[IP].add_payload(Raw(bytes(Ether(frames[1])[IP].payload)[:61]))
    del odd[IP].len
    del odd[IP].chksum
    fragments.append(bench.send(bytes(odd)))
    fragments += [bench.send(frame) for frame in frames]

    # a datagram whose bytes were changed in flight fails its tcp checksum and is discarded
    frames = datagram_v6(rng, 0x308, 400, 10)
    damaged = bytearray(frames[1])
    damaged[-3] ^= 0x40
    frames[1] = bytes(damaged)
    bad = [bench.send(frame) for frame in frames]
    fragments += bad
    await bench.drain()
    key = bad[0].key
    if bench.expected_done.pop(key, 0) == 1:
        bench.done_fragments.pop(key)
        bench.expected_stats["datagrams"] -= 1
        bench.expected_stats["checksum"] += 1
    else:
        bench.error("the damaged datagram was not completed by the model")
    finish(bench, fragments)
    kinds = {event["kind"] for event in bench.events}
    assert {6 + 1, 8, 9} <= kinds


@cocotb.test()
async def timeout(dut):
    bench = FragBench(dut, "timeout", timeout=3)
    bench.tick = 40
    await bench.start()
    rng = bench.rng
    fragments = []
    for ident in range(20):
        frames = datagram(rng, 0x400 + ident, 600, 16)
        fragments += [bench.send(frame) for frame in frames[:-1]]
    await bench.drain(quiet=100)

    # every datagram expires within about two sweeps of its timeout, each sweep 1,296 positions
    # of four cycles plus the release of the expired datagrams
    for _ in range(300):
        await bench.step(100)
        if int(dut.frag_used.value) == 0:
            break

    # a further sweep of every row and stash entry finds nothing more to expire
    await bench.step(7000)
    gone = set(bench.table.expire(bench.now, 3))
    idents = {fragment.key: fragment.ident for fragment in fragments}
    if gone != set(idents):
        bench.error(f"model expired {len(gone)} of {len(idents)} datagrams")
    for key in gone:
        bench.expected_events[(10, idents[key], 0)] += 1
        bench.expected_stats["timeout"] += 1
    bench.pool_free = bench.pool_blocks
    finish(bench, fragments)
    assert len(bench.events) == 20


@cocotb.test()
async def timeout_under_traffic(dut):
    bench = FragBench(dut, "timeout_traffic", latency=40, timeout=40)
    bench.tick = 64
    await bench.start()
    rng = bench.rng
    fragments = []
    for ident in range(20):
        frames = datagram(rng, 0x500 + ident, 100, 8)
        fragments += [bench.send(frame) for frame in frames[:-1]]
    await bench.drain(quiet=100)
    stale = {fragment.key: fragment.ident for fragment in fragments}

    # both ports stay loaded for longer than the timeout and one pass of the sweep
    for ident in range(800):
        port = rng.randrange(2)
        fragments += [bench.send(frame, port) for frame in datagram(rng, 0x1000 + ident, 40, 8)]
    expired_under_traffic = False
    for _ in range(4000):
        await bench.step(50)
        expired = sum(1 for event in bench.events if event["kind"] == 10)
        if expired == len(stale) and any(port.busy() for port in bench.ports):
            expired_under_traffic = True
        if not bench.busy():
            break
    await bench.drain(quiet=400)
    if not expired_under_traffic:
        bench.error("the stale datagrams did not all expire while fragments kept arriving")

    gone = set(bench.table.expire(bench.now, 40))
    if gone != set(stale):
        bench.error(f"model expired {len(gone)} datagrams, {len(stale)} were left open")
    for key in gone:
        bench.expected_events[(10, stale[key], 0)] += 1
        bench.expected_stats["timeout"] += 1
    finish(bench, fragments)


@cocotb.test()
async def chain_return(dut):
    bench = FragBench(dut, "chain_return")
    bench.return_chains = True
    await bench.start()
    rng = bench.rng
    frames_by_port = []
    for ident in range(24):
        size = rng.choice([100, 1500, 3000, 9000])
        frames_by_port.append((ident & 1, datagram(rng, 0x700 + ident, size, 185)))
    fragments = await run(bench, frames_by_port)
    if len(bench.completed) != 24 or bench.held_blocks or bench.held_nodes:
        bench.error(f"{len(bench.completed)} datagrams offered, {bench.held_blocks} blocks and "
                    f"{bench.held_nodes} nodes not returned")
    finish(bench, fragments)


@cocotb.test()
async def datagram_9216_in_8_byte_fragments(dut):
    bench = FragBench(dut, "big", latency=40)
    await bench.start()
    rng = bench.rng
    # the first fragment carries the 40-byte tcp header, every other one 8 bytes
    packet = IP(src=V4[0], dst=V4[1], id=0x501) / segment(rng, 9216 - 40)
    body = bytes(packet)[20:]
    assert len(body) == 9216
    frames = []
    start = 0
    while start < len(body):
        size = 40 if start == 0 else 8
        more = "MF" if start + size < len(body) else 0
        piece = IP(src=V4[0], dst=V4[1], id=0x501, proto=6, flags=more, frag=start // 8) / Raw(
            body[start:start + size])
        frames.append(bytes(ETHER / piece))
        start += size
    assert len(frames) == 1148
    rng.shuffle(frames)
    fragments = [bench.send(frame, rng.randrange(2)) for frame in frames]
    await bench.drain()
    finish(bench, fragments)
    assert len(bench.completed) == 1


@cocotb.test()
async def open_4096(dut):
    bench = FragBench(dut, "open_4096", latency=16, mem_ready=1.0, req_ready=1.0)
    await bench.start()
    rng = bench.rng
    halves = []
    fragments = []
    for ident in range(4096):
        frames = datagram(rng, 0x10000 + ident, rng.randrange(20, 120), 8)
        halves.append(frames)
        fragments.append(bench.send(frames[0]))
    extra = datagram_v4(rng, 0x9999, 100, 8)
    fragments.append(bench.send(extra[0]))
    await bench.drain()
    if int(dut.frag_used.value) != 4096:
        bench.error(f"{int(dut.frag_used.value)} datagrams open, expected 4096")
    for frames in halves:
        fragments += [bench.send(frame) for frame in frames[1:]]
    await bench.drain()
    finish(bench, fragments)
    assert len(bench.completed) == 4096


@cocotb.test()
async def full_pool(dut):
    bench = FragBench(dut, "full_pool", pool_blocks=256)
    await bench.start()
    rng = bench.rng
    fragments = []
    rest = []
    for ident in range(100):
        frames = datagram_v4(rng, 0x600 + ident, 1500, 96)
        fragments.append(bench.send(frames[0]))
        rest.append(frames[1:])
    await bench.drain()
    if not bench.stats["pool_empty"]:
        bench.error("the pool never ran out")
    if not any(event["kind"] == 13 for event in bench.buf_events):
        bench.error("no EVENT_POOL_EMPTY from the pool")

    # a refused fragment names no flow, and its identification is the sequence number
    idents = {fragment.ident for fragment in fragments}
    for event in bench.buf_events:
        if event["kind"] == 13 and (any(event["flow_id"].values()) or event["dir"] != 0
                                    or event["seq"] not in idents or event["detail"] != 0):
            bench.error(f"EVENT_POOL_EMPTY {dict(event)}, expected flow 0, direction 0, the "
                        f"identification and detail 0")
    finish(bench, fragments)


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = FragBench(dut, "reset")
    await bench.start()
    rng = bench.rng
    for ident in range(30):
        for frame in datagram(rng, 0x700 + ident, 800, 10):
            bench.send(frame, rng.randrange(2))
    await bench.step(700)
    await bench.reset(3)
    bench.forget()
    fragments = []
    for ident in range(10):
        fragments += [bench.send(frame, rng.randrange(2))
                      for frame in datagram(rng, 0x800 + ident, 500, 12)]
    await bench.drain()
    finish(bench, fragments)
    assert len(bench.completed) == 10


# both ports send two-fragment datagrams of 40 payload bytes back to back (frames of 74 bytes
# for ipv4 and 102 for ipv6), with the dram and the request slot always ready
async def small_fragment_rate(dut, latency):
    bench = FragBench(dut, f"rate_{latency}", latency=latency, mem_ready=1.0, req_ready=1.0)
    await bench.start()
    rng = bench.rng
    fragments = []
    for ident in range(300):
        port = ident & 1
        fragments += [bench.send(frame, port) for frame in datagram(rng, 0x2000 + ident, 40, 5)]
    assert len(fragments) == 600
    begin = bench.cycle
    while bench.taken < len(fragments):
        await bench.step()
        if bench.cycle - begin > 200000:
            raise AssertionError(f"{bench.taken} of {len(fragments)} fragments taken")
    cycles = bench.cycle - begin
    report(f"small fragments, {latency}-cycle dram: {len(fragments)} fragments in {cycles} "
           f"cycles, {len(fragments) / cycles:.4f} fragments per cycle")
    await bench.drain()
    finish(bench, fragments)
    assert len(bench.completed) == 300


@cocotb.test()
async def small_fragments_latency_40(dut):
    await small_fragment_rate(dut, 40)


@cocotb.test()
async def small_fragments_latency_120(dut):
    await small_fragment_rate(dut, 120)


# ipv4 keys whose hashes agree in bits 63:32, found through the kernel of the linear hash over
# the identification and source address bits
def colliding_keys(digest_key, source, destination, count):
    import ipaddress
    from cro_model.toeplitz import toeplitz
    base = int(ipaddress.ip_address(source))
    width = 48

    def contribution(bit):
        if bit < 16:
            word = 1 << bit
        else:
            word = 1 << (160 + bit - 16)
        return toeplitz(digest_key, 384, word, 289, 64) >> 32

    rows = []
    for bit in range(width):
        rows.append((contribution(bit), 1 << bit))
    basis = []
    pivots = {}
    for value, combo in rows:
        for pivot, (pivot_value, pivot_combo) in pivots.items():
            if value >> pivot & 1:
                value ^= pivot_value
                combo ^= pivot_combo
        if value:
            pivot = value.bit_length() - 1
            for other in list(pivots):
                other_value, other_combo = pivots[other]
                if other_value >> pivot & 1:
                    pivots[other] = (other_value ^ value, other_combo ^ combo)
            pivots[pivot] = (value, combo)
        else:
            basis.append(combo)
    keys = []
    for index in range(1, count + 1):
        combo = 0
        for position, vector in enumerate(basis):
            if index >> position & 1:
                combo ^= vector
        ident = 0x4000 ^ (combo & 0xFFFF)
        address = base ^ (combo >> 16)
        keys.append((str(ipaddress.ip_address(address)), ident))
    return keys


@cocotb.test()
async def stash_and_full_rows(dut):
    from cro_model.fragments import frag_rows
    bench = FragBench(dut, "stash", latency=40)
    await bench.start()
    rng = bench.rng
    keys = colliding_keys(bench.cfg["digest_key"], V4[2], V4[3], 28)
    rows = {frag_rows(bench.cfg["digest_key"], (0, source, V4[3], ident))[:2]
            for source, ident in keys}
    assert len(rows) == 1, "the keys do not share their rows"
    signatures = {frag_rows(bench.cfg["digest_key"], (0, source, V4[3], ident))[2]
                  for source, ident in keys}
    assert len(signatures) == len(keys), "two keys share their signature as well as their rows"

    # ten ways and sixteen stash entries hold 26 of them, and the last two are refused
    bench.table.capacity = 26
    seconds = []
    fragments = []
    for source, ident in keys:
        packet = IP(src=source, dst=V4[3], id=ident) / segment(rng, 300)
        frames = [bytes(ETHER / piece) for piece in fragment(packet, fragsize=160)]
        fragments.append(bench.send(frames[0]))
        seconds.append(frames[1:])
    await bench.drain()
    if int(dut.frag_used.value) != 26:
        bench.error(f"{int(dut.frag_used.value)} datagrams open, expected 26")
    bench.table.capacity = 4096
    for frames in seconds[:26]:
        fragments += [bench.send(frame) for frame in frames]
    await bench.drain()
    finish(bench, fragments)
    assert len(bench.completed) == 26
