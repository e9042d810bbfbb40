import os
import random
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles

from cro_model import layout as L
from cro_model.top_model import FULL_DESIGN

from top_bench import Bench
from top_frag_tb import Datagram, check_fragment_counters, check_reference, check_tshark
from top_traffic import MASK32, Conversation
from top_tb import finish_body, spans, with_body

# CRO_STIMULUS_SEED changes the traffic and keeps the initial state of CRO_SEED
SEED = int(os.environ.get("CRO_STIMULUS_SEED", os.environ.get("CRO_SEED", "12345")))
MEASURE = os.environ.get("CRO_MEASURE", "0") == "1"
SCALE = float(os.environ.get("CRO_TOP_SCALE", "1"))
SEGMENTS = 8
POLICY_ENTRIES = 16


def scaled(count):
    return max(1, int(count * SCALE))


def segments(sent, count):
    """Runs of sent pieces beyond the first piece not sent, as a segment array holds them."""
    first = 0
    while first in sent:
        first += 1
    runs = 0
    for index in range(first + 1, count):
        runs += index in sent and index - 1 not in sent
    return runs


class Side:
    """One direction's body, cut into pieces, and what of it has been sent."""

    def __init__(self, conversation, index):
        self.conversation = conversation
        self.index = index
        self.body = bytearray()
        self.pieces = []
        self.sent = set()
        self.ack = conversation.next[index ^ 1]

    def add(self, count, fragments):
        """count new pieces, a share of them long enough to be cut into fragments."""
        rng = self.conversation.rng
        start = len(self.pieces)
        for _ in range(count):
            length = rng.randint(1500, 5000) if fragments and rng.random() < 0.2 else \
                rng.randint(1, 1460)
            offset = len(self.body)
            self.body += self.conversation.payload(length)
            self.pieces.append((offset, offset + length))
        return list(range(start, len(self.pieces)))

    def point(self):
        """Index of the first piece not sent, where the in-order point lies."""
        index = 0
        while index in self.sent:
            index += 1
        return index

    def segments(self):
        return segments(self.sent, len(self.pieces))

    def frame(self, start, end, data=None, note="piece", port=None):
        conversation = self.conversation
        payload = bytes(self.body[start:end]) if data is None else data
        seq = (conversation.isn[self.index] + 1 + start) & MASK32
        # tshark takes bytes acked before it saw them as lost, so data acks only what the other
        # side had sent when the phase began
        frame = conversation.frame(self.index, "PA", seq=seq, ack=self.ack, payload=payload)
        return conversation.item(self.index, frame, note, port)


class Mixed:
    """One connection of the mixed traffic and its script, built phase by phase."""

    def __init__(self, rng, name, fragments, last_wins):
        placement = rng.choice(((0, 0), (1, 1), (0, 1), (1, 0)))
        self.conversation = Conversation(
            rng, name, ipv6=rng.random() < 0.4, tags=rng.choice(((), ("q",), ("ad", "q"))),
            client_port=placement[0], server_port=placement[1],
            wscale=rng.choice(((7, 7), (None, None), (2, 9), (14, 3))), timestamps=False)
        self.rng = rng
        self.fragments = fragments
        self.last_wins = last_wins
        self.sides = [Side(self.conversation, index) for index in (0, 1)]
        self.datagrams = []
        self.altered = False
        self.cases = Counter()

    @property
    def name(self):
        return self.conversation.name

    def move_next(self, side):
        conversation = self.conversation
        point = side.point()
        end = side.pieces[point - 1][1] if point else 0
        conversation.sent[side.index] = bytearray(side.body[:end])
        conversation.next[side.index] = (conversation.isn[side.index] + 1 + end) & MASK32

    def order(self, side, indices, withheld=(), late=()):
        """A send order with at most eight segments buffered at any time, split where the walk
        waits. Pieces in late are left out, to be sent at the end of a part."""
        rng = self.rng
        count = len(side.pieces)
        for _ in range(20):
            waiting = [index for index in indices if index not in withheld and index not in late]
            sent = set(side.sent)
            order = []
            fits = True
            while waiting:
                choice = waiting[0]
                if len(waiting) > 1 and rng.random() < 0.3:
                    choice = rng.choice(waiting[1:min(len(waiting), 7)])
                waiting.remove(choice)
                sent.add(choice)
                order.append(choice)
                fits = fits and segments(sent, count) <= SEGMENTS
            if fits:
                break
        else:
            order = [index for index in indices if index not in withheld and index not in late]
        split = rng.randint(len(order) // 3, max(len(order) // 3, 2 * len(order) // 3))
        return order[:split], order[split:]

    def part(self, side, order, differ=0.0, resend=0.0, other_port=0.0):
        rng = self.rng
        items = []
        for index in order:
            start, end = side.pieces[index]
            port = None
            if index and rng.random() < other_port:
                port = self.conversation.ports[side.index] ^ 1
            items.append(side.frame(start, end, port=port))
            side.sent.add(index)
            if rng.random() < differ:
                items += self.differing(side)
            if rng.random() < resend:
                items += self.resent(side)
        self.move_next(side)
        return items

    def differing(self, side):
        """Bytes of a buffered piece sent again with some of them changed."""
        rng = self.rng
        point = side.point()
        choices = [index for index in sorted(side.sent) if index > point]
        if not choices:
            return []
        start, end = side.pieces[rng.choice(choices)]
        low = rng.randrange(start, end)
        high = rng.randint(low + 1, end)
        data = bytearray(side.body[low:high])
        for position in range(rng.randrange(high - low), high - low, rng.randint(1, 40)):
            data[position] ^= 0xA5
        self.conversation.clean = False
        self.altered = True
        self.cases[f"differing retransmission, {'last' if self.last_wins else 'first'}-wins"] += 1
        return [side.frame(low, high, bytes(data), "differ")]

    def resent(self, side):
        """Bytes already sent, again with the same contents, across two pieces where both are."""
        rng = self.rng
        if not side.sent:
            return []
        index = rng.choice(sorted(side.sent))
        start, end = side.pieces[index]
        if index + 1 in side.sent and rng.random() < 0.5:
            end = rng.randint(side.pieces[index + 1][0] + 1, side.pieces[index + 1][1])
        start = rng.randrange(start, side.pieces[index][1])
        self.cases["equal retransmission"] += 1
        return [side.frame(start, end, note="resend")]

    def datagram(self, side, index):
        """A piece as IP fragments, now and then after differing bytes inside it."""
        rng = self.rng
        start, end = side.pieces[index]
        point = side.point()
        above = any(other > index for other in side.sent)
        if index > point:
            self.cases["datagram behind a hole"] += 1
        elif above:
            self.cases["datagram fills the hole at the in-order point"] += 1
        else:
            self.cases["datagram in order"] += 1
        items = []
        if end - start > 64 and side.segments() <= SEGMENTS - 2 and rng.random() < 0.4:
            low = rng.randrange(start + 1, end - 32)
            high = rng.randint(low + 1, min(end - 1, low + 600))
            data = bytes(byte ^ 0x3C for byte in side.body[low:high])
            items.append(side.frame(low, high, data, "inside datagram"))
            self.conversation.clean = False
            self.altered = True
            self.cases[f"datagram surrounds differing bytes, "
                       f"{'last' if self.last_wins else 'first'}-wins"] += 1
        conversation = self.conversation
        gram = Datagram(conversation, side.index, start, bytes(side.body[start:end]),
                        rng.getrandbits(32 if conversation.ipv6 else 16), ack=side.ack)
        order = rng.choice(("in order", "reversed", "shuffled"))
        pieces = gram.pieces(8 * rng.randint(8, max(8, len(gram) // 16)), order, rng)
        if rng.random() < 0.3:
            for item in pieces:
                item.port = rng.randint(0, 1)
        self.datagrams.append(gram)
        side.sent.add(index)
        self.move_next(side)
        return items + pieces


def interleave(rng, first, second):
    out = []
    first, second = list(first), list(second)
    while first or second:
        source = first if first and (not second or rng.random() < 0.5) else second
        out.append(source.pop(0))
    return out


class MixedRun:
    def __init__(self, bench, fragments, flows, phases):
        self.bench = bench
        self.rng = bench.rng
        self.fragments = fragments
        self.phases = phases
        self.evictors = []
        self.flows = []
        for index in range(flows):
            last_wins = index % 3 == 1 and index // 3 < POLICY_ENTRIES
            self.flows.append(Mixed(self.rng, f"mixed{index}", fragments, last_wins))

        # every ending at least once in a short run
        self.endings = [("fin", "rst", "recreate", "open", "fin")[index % 5]
                        for index in range(flows)]
        self.rng.shuffle(self.endings)

    async def policies(self):
        bench = self.bench
        slot = 0
        for flow in self.flows:
            if flow.last_wins:
                conversation = flow.conversation
                await bench.set_policy(slot, conversation.endpoints[1][0],
                                       128 if conversation.ipv6 else 32, True,
                                       ipv6=conversation.ipv6)
                slot += 1

    def phase(self, last):
        """Both parts of one phase of every flow, and the endings of the last one.

        A datagram is processed in a free order against later packets of its flow, so it ends
        its flow's part and the next part waits for quiescence."""
        rng = self.rng
        first, second, endings = [], [], []
        for flow, ending in zip(self.flows, self.endings):
            parts = [[], []]
            grams = [None, None]
            fragments = [[], []]
            ending = ending if last else None
            for side in flow.sides:
                side.ack = flow.conversation.next[side.index ^ 1]
            for side in flow.sides:
                indices = side.add(rng.randint(4, 12) if side.index == 0 else rng.randint(2, 6),
                                   self.fragments)
                withheld = ()
                if ending == "rst" and side.index == 1 and len(indices) > 1:
                    # the reset finds the pieces above this one buffered behind its hole
                    withheld = (rng.choice(indices[:-1]),)
                late = ()
                where = rng.randint(0, 1)
                if self.fragments and grams[where] is None and rng.random() < 0.7:
                    # long enough for two fragments at least
                    choices = [index for index in indices if index not in withheld
                               and side.pieces[index][1] - side.pieces[index][0] >= 200]
                    if choices:
                        late = (rng.choice(choices),)
                        grams[where] = (side, late[0])
                orders = flow.order(side, indices, withheld, late)
                for position, order in enumerate(orders):
                    parts[position].append(flow.part(side, order, differ=0.08, resend=0.05,
                                                     other_port=0.05))
                    if grams[position] is not None and grams[position][0] is side:
                        fragments[position] = flow.datagram(side, grams[position][1])
            first.append(interleave(rng, *parts[0]) + fragments[0])
            second.append(interleave(rng, *parts[1]) + fragments[1])
            if last:
                endings.append(self.ending(flow, ending))
        return first, second, endings

    def ending(self, flow, ending):
        rng = self.rng
        conversation = flow.conversation
        if ending == "open":
            return []
        flow.cases[f"ends by {ending}"] += 1
        if ending == "rst":
            conversation.clean = False
            return [conversation.rst(0)]
        script = [conversation.fin(0), conversation.fin(1), conversation.ack(0)]
        if ending == "recreate":
            # a new connection on the same 5-tuple, which tshark cannot tell from the old one
            conversation.clean = False
            again = Conversation(rng, f"{flow.name}_again", ipv6=conversation.ipv6,
                                 tags=conversation.tags, client_port=conversation.ports[0],
                                 server_port=conversation.ports[1], wscale=conversation.wscale,
                                 client=conversation.endpoints[0],
                                 server=conversation.endpoints[1])
            again.outstanding = conversation.outstanding
            again.clean = False
            script += again.handshake() + [again.data(0, rng.randint(1, 1400)),
                                           again.data(1, rng.randint(1, 1400)),
                                           again.fin(0), again.fin(1), again.ack(0)]
        return script

    async def run(self):
        bench = self.bench
        # the handshakes are built first, because a syn takes the script's next sequence number
        opening = [flow.conversation.handshake() for flow in self.flows]
        for phase in range(self.phases):
            first, second, endings = self.phase(phase == self.phases - 1)
            if not phase:
                first = [hello + script for hello, script in zip(opening, first)]
            for part, scripts in enumerate((first, second, endings)):
                if any(scripts):
                    await bench.run(scripts)
                    await bench.settle()
                if not phase and not part:
                    await self.evict()
        if self.evictors:
            await bench.run([self.close_evictor(other) for other in self.evictors])
            await bench.settle()

    async def evict(self):
        """Pushes the arrays of the first part's holes out of the 32-line cache.

        One held segment in each of 40 other directions needs a line each, so arrays are written
        back and their order is checked in DRAM however soon the flows' own drains end. The
        directions take their own generator, so the flows' stimulus is that of a run without them."""
        rng = random.Random(f"{self.bench.name}-evict")
        self.evictors = [with_body(Conversation(rng, f"evict{index}", client_port=index & 1,
                                                server_port=index & 1), (1000, 0))
                         for index in range(40)]
        await self.bench.run([other.handshake() + spans(other, 0, [(0, 100), (500, 800)])
                              for other in self.evictors])
        await self.bench.settle()

    @staticmethod
    def close_evictor(other):
        script = spans(other, 0, [(100, 500), (800, 1000)])
        finish_body(other, 0)
        return script + [other.fin(0), other.fin(1), other.ack(0)]

    def report(self):
        cases = Counter()
        for flow in self.flows:
            cases.update(flow.cases)
        for name, count in sorted(cases.items()):
            cocotb.log.info(f"stimulus: {name} {count}")
        wanted = ["differing retransmission, first-wins", "differing retransmission, last-wins",
                  "equal retransmission", "ends by rst",
                  "ends by recreate", "ends by fin"]
        if self.fragments:
            wanted += ["datagram in order", "datagram behind a hole",
                       "datagram fills the hole at the in-order point",
                       "datagram surrounds differing bytes, first-wins",
                       "datagram surrounds differing bytes, last-wins"]
        for name in wanted:
            if not cases[name]:
                self.bench.error(f"the stimulus never reaches the case: {name}")
        model = self.bench.model
        for kind, name in ((L.EVENT_RETRANS_DIFFER, "EVENT_RETRANS_DIFFER"),
                           (L.EVENT_RST_VALID, "EVENT_RST_VALID")):
            count = sum(1 for event in model.events if event.kind == kind)
            cocotb.log.info(f"model events: {name} {count}")
            if not count:
                self.bench.error(f"the model raises no {name}, the stimulus asks for some")
        if any(event.kind == L.EVENT_NINTH_HOLE for event in model.events):
            self.bench.error("the model refuses a ninth segment, which the stimulus never sends")
        held = sum(1 for event in model.events
                   if event.kind == L.EVENT_RETRANS_DIFFER and event.detail >> 14 & 1)
        if not held:
            self.bench.error("no EVENT_RETRANS_DIFFER under last-wins in the model")


async def mixed(dut, seed, name, fragments, flows, phases):
    # the scanner pauses and DRAM takes writes slowly, so stores and drains back up
    bench = Bench(dut, seed=seed, features=FULL_DESIGN, name=name, scan_ready=0.7,
                  pt_ready=0.9, ctx_latency=30, scan_pauses=(1 / 2000, 50, 400))
    for dram in bench.drams:
        dram.aw_rate = 0.5
        dram.w_rate = 0.6
        dram.b_rate = 0.7
    await bench.start()
    await bench.bring_up(pool=16384, nodes=16384)
    run = MixedRun(bench, fragments, flows, phases)
    await run.policies()
    await run.run()
    run.report()
    if not bench.shadow.counts["arrays_checked"]:
        bench.error("no segment array was written back, so the array order was never checked "
                    "in DRAM")
    cocotb.log.info(f"arrays checked at write-back {bench.shadow.counts['arrays_checked']}, "
                    f"segments walked {bench.walked}")
    # where bytes that differ were sent, the model alone gives the delivered bytes
    datagrams = [gram for flow in run.flows if not flow.altered for gram in flow.datagrams]
    check_reference(bench, datagrams)
    conversations = [flow.conversation for flow in run.flows] + run.evictors
    if fragments:
        await check_fragment_counters(bench)

        # the fragment bench's tshark check finds the ports of IPv6 fragments
        check_tshark(bench, [conversation for conversation in conversations
                             if conversation.clean][:48])
        conversations = []
    await bench.finish(conversations)


@cocotb.test()
async def mixed_plain(dut):
    await mixed(dut, SEED + 60, "mixed_plain", False, scaled(64 if MEASURE else 16),
                6 if MEASURE else 3)


# traffic of stimulus seed 90210 that once cut a FIN through on the wrong lane
@cocotb.test()
async def mixed_plain_90210(dut):
    await mixed(dut, 90210 + 60, "mixed_plain_90210", False, scaled(16), 3)


@cocotb.test()
async def mixed_fragments(dut):
    await mixed(dut, SEED + 61, "mixed_fragments", True, scaled(64 if MEASURE else 12),
                6 if MEASURE else 3)


@cocotb.test()
async def wrap_edge_scale_14(dut):
    bench = Bench(dut, seed=SEED + 62, features=FULL_DESIGN, name="wrap_edge", scan_ready=0.9)
    await bench.start()
    await bench.bring_up()
    rng = bench.rng
    conversation = Conversation(rng, "wrap_edge", client_port=0, server_port=1,
                                wscale=(14, 14), client_isn=(1 << 32) - 5000,
                                server_isn=(1 << 32) - 100)
    conversation.clean = False
    window = conversation.window << 14
    body = conversation.payload(6000)
    server = conversation.payload(300)

    # a hole across the wrap, a segment that ends at the right edge of the scaled window, and
    # one byte beyond that edge
    point = 1000
    far = conversation.payload(700)
    script = conversation.handshake() + [conversation.at(0, 0, body[:point]),
                                         conversation.at(1, 0, server)]
    script += [conversation.at(0, 4500, body[4500:6000], "past the wrap"),
               conversation.at(0, point + window - len(far), far, "window edge"),
               conversation.at(0, point + window, b"x", "beyond the window")]
    await bench.run([script])
    await bench.settle()

    # the fill drains up to the far segment, which a valid reset flushes behind a gap
    conversation.next[0] = (conversation.isn[0] + 1 + len(body)) & MASK32
    conversation.next[1] = (conversation.isn[1] + 1 + len(server)) & MASK32
    await bench.run([[conversation.at(0, point, body[point:4500], "fill"),
                      conversation.rst(0)]])
    await bench.settle()

    # STAT_GAP_BYTES takes up to 65,535 bytes of a gap a cycle
    await ClockCycles(dut.clk, window // 65535 + 100)
    outside = [event for event in bench.model.events if event.kind == L.EVENT_OUT_OF_WINDOW]
    if len(outside) != 1:
        bench.error(f"the model raises {len(outside)} EVENT_OUT_OF_WINDOW, the stimulus asks "
                    f"for one")
    seen = bench.delivered_bytes(conversation, 0)
    if seen != body + far:
        bench.error(f"client stream of {None if seen is None else len(seen)} bytes, expected "
                    f"the {len(body)} bytes up to the hole's end and the {len(far)} at the edge")
    await bench.finish()
