"""Plan encoding and a reference store for the store engine bench."""

LINE = 64
BLOCK = 256
NODE_WORDS = 32

KIND_WRITE, KIND_COMPARE, KIND_OVERWRITE, KIND_WORD, KIND_COPY = range(5)
EVENT_RETRANS_DIFFER = 4


def pack(fields):
    """Pack (value, width) pairs, most significant first."""
    value = 0
    for field, width in fields:
        assert 0 <= field < (1 << width), (field, width)
        value = (value << width) | field
    return value


def leaf_entry(block, first, nbytes, span):
    return pack([(0, 11), (span, 13), (nbytes & 0x1FF, 9), (first, 8), (block, 23)])


def leaf_header(count, next_leaf=0, next_valid=0):
    return pack([(0, 37), (next_valid, 1), (next_leaf, 21), (count, 5)])


def root_entry(leaf, start, count):
    return pack([(0, 6), (count, 5), (start & 0xFFFFFFFF, 32), (leaf, 21)])


def unpack_leaf_entry(word):
    return {"block": word & 0x7FFFFF, "first": (word >> 23) & 0xFF,
            "bytes": (word >> 31) & 0x1FF, "span": (word >> 40) & 0x1FFF}


def unpack_root_entry(word):
    return {"leaf": word & 0x1FFFFF, "start": (word >> 21) & 0xFFFFFFFF,
            "count": (word >> 53) & 0x1F}


class Item:
    def __init__(self, kind, **fields):
        self.kind = kind
        self.fields = fields

    def encode(self):
        f = self.fields
        if self.kind == KIND_WRITE:
            body = pack([(0, 2), (f.get("fresh", 0), 1), (f["leaf"], 21), (f["word"], 5),
                         (f["entry"], 64), (f["offset"], 8), (f["bytes"] & 0x1FF, 9),
                         (f["src"], 14)])
        elif self.kind in (KIND_COMPARE, KIND_OVERWRITE):
            body = pack([(0, 43), (f["root"], 21), (f["seq"] & 0xFFFFFFFF, 32),
                         (f["bytes"], 14), (f["src"], 14)])
        elif self.kind == KIND_WORD:
            body = pack([(0, 33), (f.get("fresh", 0), 1), (f["node"], 21), (f["word"], 5),
                         (f["value"], 64)])
        else:
            body = pack([(0, 59), (f.get("span", 0), 13), (f["src_root"], 21),
                         (f["dst_root"], 21), (f["at"], 5), (f["count"], 5)])
        return pack([(self.kind, 3), (body, 124)])


class Plan:
    def __init__(self, seq, port, payload, items, flow_id=0, direction=0, policy=0,
                 after=None, array=0):
        self.seq = seq
        self.index = seq & 0xFF
        self.port = port
        self.payload = bytes(payload)
        self.items = items
        self.flow_id = flow_id
        self.direction = direction
        self.policy = policy
        self.after = after
        self.array = array
        self.first = 0

    @property
    def overlap(self):
        return any(i.kind in (KIND_COMPARE, KIND_OVERWRITE) for i in self.items)

    def encode_head(self):
        after_valid = self.after is not None
        return pack([(self.flow_id, 32), (self.direction, 1), (self.array, 18), (0, 32),
                     (len(self.payload), 14), (self.policy, 1), (int(self.overlap), 1),
                     (self.first, 10), (len(self.items), 6), (int(after_valid), 1),
                     ((self.after or 0) & 0x1FF, 9)])


HEAD_BITS = 125
ITEM_BITS = 127


class Image:
    """Byte image of DRAM, kept in 64-byte lines."""

    def __init__(self):
        self.lines = {}

    def copy(self):
        other = Image()
        other.lines = {k: bytearray(v) for k, v in self.lines.items()}
        return other

    def line(self, addr):
        key = addr // LINE
        if key not in self.lines:
            self.lines[key] = bytearray(LINE)
        return self.lines[key]

    def read(self, addr, n):
        out = bytearray()
        for i in range(n):
            out.append(self.line(addr + i)[(addr + i) % LINE])
        return bytes(out)

    def write(self, addr, data):
        for i, b in enumerate(data):
            self.line(addr + i)[(addr + i) % LINE] = b

    def write_strobed(self, addr, data, strb):
        line = self.line(addr)
        for i in range(LINE):
            if (strb >> i) & 1:
                line[i] = (data >> (8 * i)) & 0xFF

    def beat(self, addr):
        return int.from_bytes(bytes(self.line(addr)), "little")

    def word(self, addr):
        return int.from_bytes(self.read(addr, 8), "little")

    def set_word(self, addr, value):
        self.write(addr, value.to_bytes(8, "little"))


class Reference:
    """Applies plans to an image by the rules of the plan table, one plan at a time."""

    def __init__(self, image, pool_base, link_base):
        self.image = image
        self.pool = pool_base
        self.link = link_base

    def node_word_addr(self, node, word):
        return self.link + BLOCK * node + 8 * word

    def clear_if_fresh(self, node, fields):
        if fields.get("fresh"):
            self.image.write(self.node_word_addr(node, 0), bytes(BLOCK))

    def byte_map(self, root):
        """Sequence number to DRAM address of every byte of the segment under root."""
        where = {}
        count = self.image.word(self.node_word_addr(root, 0)) & 0x1F
        for i in range(1, count + 1):
            entry = unpack_root_entry(self.image.word(self.node_word_addr(root, i)))
            leaf = entry["leaf"]
            entries = self.image.word(self.node_word_addr(leaf, 0)) & 0x1F
            for k in range(1, entries + 1):
                e = unpack_leaf_entry(self.image.word(self.node_word_addr(leaf, k)))
                for b in range(e["bytes"]):
                    seq = (entry["start"] + e["span"] + b) & 0xFFFFFFFF
                    where[seq] = self.pool + BLOCK * e["block"] + e["first"] + b
        return where

    def apply(self, plan):
        """Returns the expected event (seq, detail) or None."""
        differ = False
        first_seq = None
        overlap = 0
        for item in plan.items:
            f = item.fields
            if item.kind in (KIND_COMPARE, KIND_OVERWRITE):
                where = self.byte_map(f["root"])
                if first_seq is None:
                    first_seq = f["seq"]
                overlap += f["bytes"]
                for i in range(f["bytes"]):
                    addr = where[(f["seq"] + i) & 0xFFFFFFFF]
                    new = plan.payload[f["src"] + i]
                    if self.image.read(addr, 1)[0] != new:
                        differ = True
                    if item.kind == KIND_OVERWRITE:
                        self.image.write(addr, bytes([new]))
        for item in plan.items:
            f = item.fields
            if item.kind == KIND_WRITE:
                block = unpack_leaf_entry(f["entry"])["block"]
                addr = self.pool + BLOCK * block + f["offset"]
                self.image.write(addr, plan.payload[f["src"]:f["src"] + f["bytes"]])
                self.clear_if_fresh(f["leaf"], f)
                self.image.set_word(self.node_word_addr(f["leaf"], f["word"]), f["entry"])
            elif item.kind == KIND_WORD:
                self.clear_if_fresh(f["node"], f)
                self.image.set_word(self.node_word_addr(f["node"], f["word"]), f["value"])
            elif item.kind == KIND_COPY:
                words = [self.image.word(self.node_word_addr(f["src_root"], 1 + k))
                         for k in range(f["count"])]
                # the span offset of a leaf entry sits in bits 52:40
                words = [(word & ~(0x1FFF << 40))
                         | (((((word >> 40) & 0x1FFF) + f.get("span", 0)) & 0x1FFF) << 40)
                         for word in words]
                for k, value in enumerate(words):
                    self.image.set_word(self.node_word_addr(f["dst_root"], f["at"] + k), value)
        if not differ:
            return None
        return first_seq, (overlap & 0x3FFF) | (plan.policy << 14)
