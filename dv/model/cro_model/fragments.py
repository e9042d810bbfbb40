import logging

from . import layout as L
from .parse_model import parse_frame

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

from scapy.layers.inet import IP  # noqa: E402
from scapy.layers.inet6 import IPv6, IPv6ExtHdrFragment  # noqa: E402
from scapy.layers.l2 import Ether  # noqa: E402
from scapy.packet import Raw  # noqa: E402

MAX_DATAGRAM = 9216
UNIT = 8


def fragment_detail(offset_units, length, more):
    return (offset_units & 0x1FFF) | ((-(-length // UNIT) & 0x7FF) << 13) | (more << 24)


def segment_blocks(model):
    """Blocks held by the segment arrays of the model's flows, open datagrams left out."""
    return sum(side.array.blocks for flow in model.flows.values() for side in flow.sides)


class Reassembly:
    """IP fragment reassembly as the fragment table does it, feeding the model's lookup.

    Blocks of open datagrams are taken from the model's pool, so a fragment that needs more
    than the free blocks is refused. A complete datagram hands its blocks on with its chain."""

    def __init__(self, model):
        self.model = model
        self.table = FragmentTable()
        self.idents = {}
        self.completed = []
        self.verdicts = []

    def held_blocks(self):
        return sum(len(FragmentTable.blocks(entry)) for entry in self.table.open.values())

    def free_blocks(self):
        return self.model.cfg["pool_blocks"] - segment_blocks(self.model) - self.held_blocks()

    def count(self, name):
        self.model.counters[f"frag_{name}"] += 1

    def add(self, port, data, result, now, outcome):
        packet = Ether(data)
        if packet.haslayer(IPv6ExtHdrFragment):
            network = packet[IPv6]
            header = packet[IPv6ExtHdrFragment]
            key = (1, network.src, network.dst, header.id)
            offset_units, more, ident = header.offset, header.m, header.id
            payload = bytes(header.payload)
        else:
            network = packet[IP]
            key = (0, network.src, network.dst, network.id, network.proto)
            offset_units, more, ident = network.frag, int(network.flags.MF), network.id
            payload = bytes(network.payload)[:network.len - 4 * network.ihl]
        detail = fragment_detail(offset_units, len(payload), more)
        meta = getattr(result, "frag_meta", None)
        data_offset = (meta["offset"] >> 8) & 0xF if meta else 0
        self.count("fragments")

        before = self.table.open.get(key)
        had = set(FragmentTable.blocks(before)) if before is not None else set()
        verdict, entry = self.table.check(key, offset_units, more, payload, data_offset)
        if verdict == OVERSIZE:
            # the open datagram is discarded with its blocks
            self.table.open.pop(key, None)
            self.idents.pop(key, None)
        if verdict == ACCEPTED:
            start = offset_units * UNIT
            wanted = set(range(start // 256, (start + len(payload) - 1) // 256 + 1))
            if len(wanted - had) > self.free_blocks():
                verdict = POOL_EMPTY
        if verdict == ACCEPTED:
            verdict, entry = self.table.add(key, offset_units, more, payload, data_offset, now)
            self.idents[key] = ident
            if len(wanted - had):
                self.model.empty_raised["blocks"] = False
        self.count(COUNTER_OF.get(verdict, "accepted"))
        self.verdicts.append((key, offset_units, more, verdict))
        if verdict in OUTCOME_EVENTS:
            self.model._event(outcome, OUTCOME_EVENTS[verdict], None, 0, ident, detail)
        if verdict == POOL_EMPTY and not self.model.empty_raised["blocks"]:
            # the pool's own event, raised once per run-out
            self.model._event(outcome, L.EVENT_POOL_EMPTY, None, 0, ident, 0)
            self.model.empty_raised["blocks"] = True
        if verdict == COMPLETE:
            self.idents.pop(key, None)
            self._complete(port, key, FragmentTable.body(entry), now)
        return verdict

    def expire(self, now, timeout=None):
        """Discards the datagrams the fragment table's own sweep times out."""
        if timeout is None:
            timeout = self.model.cfg["frag_timeout"]
        gone = self.table.expire(now, timeout)
        for key in gone:
            self.count("timeouts")
            self.model._event(None, L.EVENT_FRAG_TIMEOUT, None, 0, self.idents.pop(key, 0), 0)
        return gone

    def _complete(self, port, key, body, now):
        if key[0]:
            rebuilt = Ether() / IPv6(src=key[1], dst=key[2], nh=6) / Raw(body)
        else:
            rebuilt = Ether() / IP(src=key[1], dst=key[2], proto=key[4]) / Raw(body)
        result = parse_frame(bytes(rebuilt), False, self.model.cfg, port)
        from .top_model import Outcome
        outcome = Outcome(port, bytes(rebuilt))
        outcome.reason = result.reason
        if result.kind == "tcp":
            self.count("datagrams")
            outcome.desc = result.desc
            self.model._lookup(result, port, now, outcome, datagram=True)
            # a datagram is stored whatever port completed it
            if outcome.reason == L.REASON_OTHER_LANE:
                outcome.reason = L.REASON_NONE
        self.completed.append((key, outcome))
        self.model.counters[f"reason{outcome.reason}"] += 1


# fragment table outcomes, in the order cro_frag checks them
MALFORMED = "malformed"
TINY = "tiny"
OVERSIZE = "oversize"
OVERLAP = "overlap"
SECOND_LAST = "second_last"
TABLE_FULL = "table_full"
POOL_EMPTY = "pool_empty"
ACCEPTED = "accepted"
COMPLETE = "complete"

OUTCOME_EVENTS = {
    TINY: L.EVENT_FRAG_TINY,
    OVERSIZE: L.EVENT_FRAG_OVERSIZE,
    OVERLAP: L.EVENT_FRAG_OVERLAP,
    SECOND_LAST: L.EVENT_FRAG_OVERLAP,
    TABLE_FULL: L.EVENT_FRAG_TABLE_FULL,
}


# statistics counter of each outcome, by the name of STAT_FRAG_<name>
COUNTER_OF = {
    MALFORMED: "malformed",
    TINY: "tiny",
    OVERSIZE: "oversize",
    OVERLAP: "overlaps",
    SECOND_LAST: "second_last",
    TABLE_FULL: "table_full",
    POOL_EMPTY: "pool_empty",
}
FRAG_COUNTERS = {
    "frag_fragments": 20, "frag_datagrams": 21, "frag_overlaps": 22, "frag_tiny": 23,
    "frag_oversize": 24, "frag_timeouts": 25, "frag_table_full": 26, "frag_pool_empty": 27,
    "frag_second_last": 28, "frag_malformed": 29,
}


class TableEntry:
    def __init__(self, first_seen):
        self.first_seen = first_seen
        self.units = set()
        self.pieces = {}
        self.total = None
        self.max_end = 0
        self.header = 0


class FragmentTable:
    """The datagram table of cro_frag: which fragments it keeps, drops or completes."""

    def __init__(self, capacity=4096, limit=MAX_DATAGRAM):
        self.capacity = capacity
        self.limit = limit
        self.open = {}

    def check(self, key, offset_units, more, payload, data_offset):
        """The outcome add would give, without changing the table (ACCEPTED for both accepted
        and completing fragments)."""
        verdict, entry = self._decide(key, offset_units, more, payload, data_offset)
        return verdict, entry

    def _decide(self, key, offset_units, more, payload, data_offset):
        length = len(payload)
        start = offset_units * UNIT
        stop = start + length
        entry = self.open.get(key)
        if length == 0 or (more and length % UNIT):
            return MALFORMED, None
        if offset_units == 0 and (length < 20 or data_offset == 0 or length < 4 * data_offset):
            return TINY, None
        if stop > self.limit:
            return OVERSIZE, entry
        units = set(range(offset_units, -(-stop // UNIT)))
        if entry is not None:
            if entry.units & units:
                return OVERLAP, None
            known = entry.total is not None
            if (not more and known) or (known and stop > entry.total) or \
                    (not more and stop < entry.max_end):
                return SECOND_LAST, None
        elif len(self.open) >= self.capacity:
            return TABLE_FULL, None
        return ACCEPTED, entry

    def add(self, key, offset_units, more, payload, data_offset, now=0):
        length = len(payload)
        start = offset_units * UNIT
        stop = start + length
        entry = self.open.get(key)
        if length == 0 or (more and length % UNIT):
            return MALFORMED, None
        if offset_units == 0 and (length < 20 or data_offset == 0 or length < 4 * data_offset):
            return TINY, None
        if stop > self.limit:
            if entry is not None:
                del self.open[key]
            return OVERSIZE, entry
        units = set(range(offset_units, -(-stop // UNIT)))
        if entry is not None:
            if entry.units & units:
                return OVERLAP, None
            known = entry.total is not None
            if (not more and known) or (known and stop > entry.total) or \
                    (not more and stop < entry.max_end):
                return SECOND_LAST, None
        elif len(self.open) >= self.capacity:
            return TABLE_FULL, None
        else:
            entry = self.open[key] = TableEntry(now)
        entry.units |= units
        entry.pieces[start] = payload
        entry.max_end = max(entry.max_end, stop)
        if offset_units == 0:
            entry.header = 4 * data_offset
        if not more:
            entry.total = stop
        if entry.total is not None and len(entry.units) == -(-entry.total // UNIT):
            del self.open[key]
            return COMPLETE, entry
        return ACCEPTED, entry

    def expire(self, now, timeout):
        gone = [key for key, entry in self.open.items()
                if timeout and ((now - entry.first_seen) % (1 << 24)) > timeout]
        for key in gone:
            del self.open[key]
        return gone

    @staticmethod
    def body(entry):
        data = bytearray(entry.total)
        for start, piece in entry.pieces.items():
            data[start:start + len(piece)] = piece
        return bytes(data)

    @staticmethod
    def blocks(entry):
        return sorted({start // 256 for start in entry.pieces} | {
            (start + len(piece) - 1) // 256 for start, piece in entry.pieces.items()} | {
            block for start, piece in entry.pieces.items()
            for block in range(start // 256, (start + len(piece) - 1) // 256 + 1)})


def frag_key_word(key):
    """The 289-bit datagram key of cro_frag from (is_ipv6, source, destination, identification)."""
    import ipaddress
    is_ipv6, source, destination, ident = key
    return (is_ipv6 << 288) | (int(ipaddress.ip_address(source)) << 160) | \
        (int(ipaddress.ip_address(destination)) << 32) | ident


def frag_rows(digest_key, key):
    """Tag rows in tables A and B and the signature of a datagram key."""
    from .toeplitz import toeplitz
    value = toeplitz(digest_key, 384, frag_key_word(key), 289, 64)
    return (value >> 55) & 0x1FF, (value >> 39) & 0x1FF, value & 0x7FFF


def row_sharing_keys(digest_key, source, destination, count):
    """IPv4 datagram keys (source, identification) that share both tag rows.

    The hash is linear, so keys differing by a vector of the kernel of its bits 63:32 over the
    identification and the low 32 source address bits share both rows."""
    import ipaddress
    from .toeplitz import toeplitz
    base = int(ipaddress.ip_address(source))

    def image(bit):
        word = 1 << bit if bit < 16 else 1 << (160 + bit - 16)
        return toeplitz(digest_key, 384, word, 289, 64) >> 32

    # gaussian elimination, the dependent combinations form the kernel
    pivots = {}
    kernel = []
    for bit in range(48):
        value, combination = image(bit), 1 << bit
        for pivot, (pivot_value, pivot_combination) in pivots.items():
            if value >> pivot & 1:
                value ^= pivot_value
                combination ^= pivot_combination
        if value:
            pivot = value.bit_length() - 1
            for other, (other_value, other_combination) in list(pivots.items()):
                if other_value >> pivot & 1:
                    pivots[other] = (other_value ^ value, other_combination ^ combination)
            pivots[pivot] = (value, combination)
        else:
            kernel.append(combination)
    keys = []
    for index in range(1, count + 1):
        combination = 0
        for position, vector in enumerate(kernel):
            if index >> position & 1:
                combination ^= vector
        keys.append((str(ipaddress.ip_address(base ^ (combination >> 16))),
                     0x4000 ^ (combination & 0xFFFF)))
    return keys
