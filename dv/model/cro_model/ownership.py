from collections import Counter

LINE_BYTES = 64
STACK_ENTRY_BYTES = 4
ARRAY_BYTES = 256
ARRAY_ENTRIES = 9
SEGMENT_LIMIT = 8
SEGMENT_BLOCKS_MAX = 961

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
        self.counts = Counter()
        self.reset()

    def reset(self):
        self.entries = {kind: {} for kind in POOLS}
        self.free = {kind: Counter() for kind in POOLS}

    def configure(self, regions, counts):
        """regions maps a region name to (base, size), counts a pool kind to its size."""
        self.regions = sorted((base, base + size, name) for name, (base, size) in regions.items())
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
            released = not self._check_array(cycle, offset // ARRAY_BYTES,
                                             int.from_bytes(image, "little"))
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

        if not bits(11, 11):
            return False
        count = bits(191, 188)
        where = f"segment array {pointer} written at cycle {cycle}"
        if count > ARRAY_ENTRIES:
            self.error(f"{where}: count {count}")
            return True
        previous_end = None
        waiting = 0
        for index in range(count):
            base = 290 + 192 * index
            draining = bits(191, 191, base)
            blocks = bits(190, 181, base)
            start = bits(180, 149, base)
            length = bits(148, 131, base)
            if draining and index:
                self.error(f"{where}: entry {index} drains, only entry 0 may")
            waiting += not draining
            if not length:
                self.error(f"{where}: entry {index} is empty")
            if blocks > SEGMENT_BLOCKS_MAX or 256 * blocks < length:
                self.error(f"{where}: entry {index} holds {length} bytes in {blocks} blocks")
            if previous_end is not None:
                distance = (start - previous_end) & 0xFFFFFFFF
                if distance == 0 or distance >= 1 << 31:
                    self.error(f"{where}: entry {index} at {start:#x} is not after the previous "
                               f"segment's end {previous_end:#x} with a gap")
            previous_end = (start + length) & 0xFFFFFFFF
        if waiting > SEGMENT_LIMIT:
            self.error(f"{where}: {waiting} segments besides a draining head")
        self.counts["arrays_checked"] += 1
        return True
