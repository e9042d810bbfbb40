from collections import Counter

LINE_BYTES = 64
STACK_ENTRY_BYTES = 4
ARRAY_BYTES = 256
ARRAY_ENTRIES = 9
SEGMENT_LIMIT = 8
SEGMENT_BLOCKS_MAX = 961
ENTRY_BLOCKS_MAX = 1023
NODE_WORDS = 32

# segment-array image (doc/seg.rst, "Segment array")
ARRAY_LIVE = 29
ARRAY_COUNT = (209, 206)
ARRAY_NEXT_SEQ = (241, 210)
ARRAY_DIR = 275
ARRAY_FLOW_ID = (307, 276)
ENTRY_BASE = 308
ENTRY_BITS = 192

# owned region, its free stack and the size register behind both
POOLS = {
    "block": ("block_pool", "block_stack", 256),
    "node": ("link_table", "node_stack", 256),
    "array": ("seg_array", "seg_stack", 256),
}


class OwnershipShadow:
    """Free or owned, never both, as far as the DRAM traffic shows it.

    A pointer is known to be free from the moment a free-stack entry holding it is written until
    a read covers that entry. A write to the block, node or array it names in that time is a
    block that is free and owned at once. The on-chip part of each free stack is not visible, so
    a pointer freed and reused without a spill is not checked."""

    def __init__(self):
        self.regions = []
        self.limits = {}
        self.errors = []
        self.leaf_counts = {}
        self.counts = Counter()
        self.reset()

    def reset(self):
        self.entries = {kind: {} for kind in POOLS}
        self.free = {kind: Counter() for kind in POOLS}
        # array pointer to its last whole write-back, None once read again
        self.written_back = {}
        # beats still to come of a freed array's write-back that the controller split
        self.releasing = {}

    def configure(self, regions, counts):
        """regions maps a region name to (base, size), counts a pool kind to its size."""
        self.regions = sorted((base, base + size, name) for name, (base, size) in regions.items())
        self.bases = {name: base for name, (base, _) in regions.items()}
        self.limits = dict(counts)
        self.reset()

    def error(self, text):
        if len(self.errors) < 30:
            self.errors.append(f"ownership: {text}")

    def region_of(self, addr):
        for low, high, name in self.regions:
            if low <= addr < high:
                return name, addr - low
        return None, None

    def write(self, cycle, addr, beats):
        if not self.regions:
            return
        name, offset = self.region_of(addr)
        released = False
        if name == "seg_array" and offset % ARRAY_BYTES == 0 and len(beats) == 4 and all(
                strb == (1 << LINE_BYTES) - 1 for _, strb, _ in beats):
            image = b"".join(data.to_bytes(LINE_BYTES, "little") for data, _, _ in beats)
            value = int.from_bytes(image, "little")
            released = not self._check_array(cycle, offset // ARRAY_BYTES, value)
            self.written_back[offset // ARRAY_BYTES] = None if released else value
        elif name == "seg_array":
            pointer = offset // ARRAY_BYTES
            self.written_back.pop(pointer, None)
            released = self._split_release(pointer, offset % ARRAY_BYTES, beats)
        for index, (data, strb, _) in enumerate(beats):
            line = addr + LINE_BYTES * index
            if not strb:
                continue
            name, offset = self.region_of(line)
            if name is None:
                self.error(f"write at {line:#x} outside every region (cycle {cycle})")
                continue
            for kind, (owned, stack, unit) in POOLS.items():
                if name == stack:
                    self._spill(kind, cycle, offset, data, strb)
                elif name == owned and not released:
                    self._use(kind, cycle, offset // unit)

    def read(self, cycle, addr, length):
        if not self.regions:
            return
        for index in range(length + 1):
            line = addr + LINE_BYTES * index
            name, offset = self.region_of(line)
            if name is None:
                self.error(f"read at {line:#x} outside every region (cycle {cycle})")
                continue
            if name == "seg_array":
                self.written_back.pop(offset // ARRAY_BYTES, None)
            for kind, (_, stack, _) in POOLS.items():
                if name != stack:
                    continue
                # a refill read takes the entries it covers out of the known-free set
                first = offset // STACK_ENTRY_BYTES
                for entry in range(first, first + LINE_BYTES // STACK_ENTRY_BYTES):
                    pointer = self.entries[kind].pop(entry, None)
                    if pointer is not None:
                        self.free[kind][pointer] -= 1
                        if not self.free[kind][pointer]:
                            del self.free[kind][pointer]
                self.counts[f"{kind}_refills"] += 1

    def _split_release(self, pointer, first, beats):
        """A freed array's write-back that reached DRAM in more than one burst.

        Its first beat carries the header with live clear, and the later beats of the same
        write-back follow in order, so none of them is a use of the free array."""
        full = (1 << LINE_BYTES) - 1
        if any(strb != full for _, strb, _ in beats):
            self.releasing.pop(pointer, None)
            return False
        index = first // LINE_BYTES
        if index == 0:
            if (beats[0][0] >> ARRAY_LIVE) & 1:
                self.releasing.pop(pointer, None)
                return False
            self.releasing[pointer] = len(beats)
            return True
        if self.releasing.get(pointer) != index:
            self.releasing.pop(pointer, None)
            return False
        self.releasing[pointer] = index + len(beats)
        if self.releasing[pointer] >= ARRAY_BYTES // LINE_BYTES:
            del self.releasing[pointer]
        return True

    def _spill(self, kind, cycle, offset, data, strb):
        for slot in range(LINE_BYTES // STACK_ENTRY_BYTES):
            enables = (strb >> (STACK_ENTRY_BYTES * slot)) & 0xF
            if not enables:
                continue
            entry = offset // STACK_ENTRY_BYTES + slot
            if enables != 0xF:
                self.error(f"{kind} stack entry {entry} written in part (strobes {enables:#x})")
                continue
            pointer = (data >> (32 * slot)) & 0xFFFFFFFF
            limit = self.limits.get(kind)
            if limit is not None and pointer >= limit:
                self.error(f"{kind} stack entry {entry} holds {pointer}, the pool has {limit}")
            previous = self.entries[kind].get(entry)
            if previous is not None:
                self.free[kind][previous] -= 1
                if not self.free[kind][previous]:
                    del self.free[kind][previous]
            if self.free[kind][pointer]:
                self.error(f"{kind} {pointer} freed twice: already in stack entries "
                           f"{sorted(e for e, p in self.entries[kind].items() if p == pointer)}, "
                           f"again in entry {entry} (cycle {cycle})")
            self.entries[kind][entry] = pointer
            self.free[kind][pointer] += 1
            self.counts[f"{kind}_spills"] += 1

    def _use(self, kind, cycle, pointer):
        limit = self.limits.get(kind)
        if limit is not None and pointer >= limit:
            self.error(f"write to {kind} {pointer}, beyond the configured {limit}")
        if self.free[kind][pointer]:
            self.error(f"{kind} {pointer} written at cycle {cycle} while its pointer lies in "
                       f"the free stack")
        self.counts[f"{kind}_writes"] += 1

    def _check_array(self, cycle, pointer, image):
        """A whole segment array written back: its valid segments sorted, disjoint and apart.

        Returns whether the array is live. A freed array's line may still be written back on
        eviction, so that write is no use of a free array."""

        def bits(high, low, base=0):
            return (image >> (base + low)) & ((1 << (high - low + 1)) - 1)

        if not bits(ARRAY_LIVE, ARRAY_LIVE):
            return False
        count = bits(*ARRAY_COUNT)
        where = f"segment array {pointer} written at cycle {cycle}"
        if count > ARRAY_ENTRIES:
            self.error(f"{where}: count {count}")
            return True
        point = bits(*ARRAY_NEXT_SEQ)
        previous_end = None
        waiting = 0
        for index in range(count):
            base = ENTRY_BASE + ENTRY_BITS * index
            draining = bits(191, 191, base)
            blocks = bits(190, 181, base)
            start = bits(180, 149, base)
            length = bits(148, 131, base)
            if draining and index:
                self.error(f"{where}: entry {index} drains, only entry 0 may")
            waiting += not draining
            if not length:
                self.error(f"{where}: entry {index} is empty")

            # a segment before the in-order point is closed at the range of its entry, and the
            # next one starts where it ends
            queued = (point - start) & 0xFFFFFFFF < 1 << 31
            limit = ENTRY_BLOCKS_MAX if queued else SEGMENT_BLOCKS_MAX
            if blocks > limit or 256 * blocks < length:
                self.error(f"{where}: entry {index} holds {length} bytes in {blocks} blocks")
            if previous_end is not None:
                distance = (start - previous_end) & 0xFFFFFFFF
                if (distance == 0 and not queued) or distance >= 1 << 31:
                    self.error(f"{where}: entry {index} at {start:#x} is not after the previous "
                               f"segment's end {previous_end:#x} with a gap")
            previous_end = (start + length) & 0xFFFFFFFF
        if waiting > SEGMENT_LIMIT:
            self.error(f"{where}: {waiting} segments besides a draining head")
        self.counts["arrays_checked"] += 1
        return True

    def walk(self, memory):
        """Segments of the arrays whose DRAM copy is current, read down to their blocks.

        An array is current in DRAM when its last access was a whole live write-back, so the
        walk is only meaningful with the memory quiet. Index nodes are never cached on chip.
        Returns (flow_id, dir, start, length, [(block, first, bytes)], data) per segment. A block
        or node listed twice, or listed while its pointer lies in a spilled free-stack entry, is
        an error."""
        found = []
        blocks_seen = {}
        nodes_seen = {}
        self.leaf_counts = {}
        for pointer, image in sorted(self.written_back.items()):
            if image is None or self.free["array"][pointer]:
                continue

            def bits(high, low, base=0):
                return (image >> (base + low)) & ((1 << (high - low + 1)) - 1)

            flow_id = bits(*ARRAY_FLOW_ID)
            direction = bits(ARRAY_DIR, ARRAY_DIR)
            for index in range(min(bits(*ARRAY_COUNT), ARRAY_ENTRIES)):
                base = ENTRY_BASE + ENTRY_BITS * index
                start = bits(180, 149, base)
                length = bits(148, 131, base)
                count = bits(190, 181, base)
                where = f"array {pointer} entry {index} (seq {start:#x})"
                listed, leaves = self._walk_chain(memory, bits(191, 0, base), where, nodes_seen)
                self.leaf_counts[(flow_id, direction, start)] = leaves
                for block, _, _ in listed:
                    owner = blocks_seen.get(block)
                    if owner is not None:
                        self.error(f"block {block} is listed by {owner} and by {where}")
                    blocks_seen[block] = where
                    if block >= self.limits.get("block", 1 << 23):
                        self.error(f"{where}: block {block} beyond the pool")
                    elif self.free["block"][block]:
                        self.error(f"{where}: block {block} is listed while its pointer lies in "
                                   f"the free stack")
                if len(listed) != count:
                    self.error(f"{where}: {len(listed)} blocks listed, the entry says {count}")
                pool = self.bases["block_pool"]
                data = b"".join(memory.read_bytes(pool + 256 * block + first, size)
                                for block, first, size in listed)
                found.append((flow_id, direction, start, length, listed, data))
                self.counts["segments_walked"] += 1
        return found

    def _walk_chain(self, memory, entry, where, nodes_seen):
        """Follows the leaf chain from the head leaf as a drain does, the tail from the array."""

        def bits(high, low):
            return (entry >> low) & ((1 << (high - low + 1)) - 1)

        def node_words(pointer):
            raw = memory.read_bytes(self.bases["link_table"] + 256 * pointer, 256)
            return [int.from_bytes(raw[8 * word:8 * word + 8], "little")
                    for word in range(NODE_WORDS)]

        def claim(pointer, role):
            owner = nodes_seen.get(pointer)
            if owner is not None:
                self.error(f"node {pointer} is {owner} and the {role} of {where}")
            nodes_seen[pointer] = f"the {role} of {where}"
            if pointer >= self.limits.get("node", 1 << 21):
                self.error(f"{where}: {role} node {pointer} beyond NODE_COUNT")
            elif self.free["node"][pointer]:
                self.error(f"{where}: {role} node {pointer} while its pointer lies in the free "
                           f"stack")

        length = bits(148, 131)
        root = bits(130, 110)
        tail_leaf = bits(83, 63)
        tail = (bits(39, 17), bits(16, 9), bits(8, 0))
        claim(root, "root")
        root_words = node_words(root)
        if root_words[0] & 0x1F != bits(109, 105):
            self.error(f"{where}: root {root} lists {root_words[0] & 0x1F} leaves, the entry "
                       f"says {bits(109, 105)}")
        in_root = {word & ((1 << 21) - 1) for word in root_words[1:1 + (root_words[0] & 0x1F)]}

        listed = []
        chain = []
        leaves = []
        leaf = bits(104, 84)
        total = 0
        while True:
            if leaf in chain or len(chain) > 31:
                self.error(f"{where}: leaf chain loops at {leaf}")
                break
            chain.append(leaf)
            claim(leaf, "leaf")
            words = node_words(leaf)
            count = bits(62, 58) if leaf == tail_leaf else words[0] & 0x1F
            leaves.append(count)
            for position, word in enumerate(words[1:1 + count], 1):
                block = (word & ((1 << 23) - 1), (word >> 23) & 0xFF, (word >> 31) & 0x1FF)
                if leaf == tail_leaf and position == count:
                    block = tail
                listed.append(block)
                total += block[2]
            if leaf == tail_leaf or total >= length or not (words[0] >> 26) & 1:
                break
            leaf = (words[0] >> 5) & ((1 << 21) - 1)
        if chain[-1] != tail_leaf:
            self.error(f"{where}: leaf chain ends at {chain[-1]}, the tail leaf is {tail_leaf}")
        if total != length:
            self.error(f"{where}: blocks listed hold {total} bytes, the segment {length}")
        if set(chain) != in_root:
            self.error(f"{where}: chain {chain} and root {root} leaves {sorted(in_root)} differ")
        return listed, leaves
