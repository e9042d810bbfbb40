from cro_model.ownership import OwnershipShadow

POOL = 0x1000_0000
STACK = 0x2000_0000


def shadow():
    watch = OwnershipShadow()
    watch.configure({"block_pool": (POOL, 256 * 64), "block_stack": (STACK, 4 * 64)},
                    {"block": 64})
    return watch


def spill(watch, entry, pointers):
    data = 0
    strb = 0
    for slot, pointer in enumerate(pointers):
        data |= pointer << (32 * slot)
        strb |= 0xF << (4 * slot)
    watch.write(0, STACK + 4 * entry, [(data, strb, 1)])


def test_write_to_spilled_block_is_reported():
    watch = shadow()
    spill(watch, 0, [5, 6])
    watch.write(1, POOL + 256 * 7, [(0, 0xFF, 1)])
    assert not watch.errors
    watch.write(2, POOL + 256 * 6 + 64, [(0, 0xFF, 1)])
    assert len(watch.errors) == 1 and "block 6" in watch.errors[0]


def test_refill_read_returns_pointers():
    watch = shadow()
    spill(watch, 0, [5, 6])
    watch.read(3, STACK, 0)
    watch.write(4, POOL + 256 * 5, [(0, 1, 1)])
    assert not watch.errors


def test_double_free_and_stray_access():
    watch = shadow()
    spill(watch, 0, [9])
    spill(watch, 16, [9])
    watch.write(5, 0x10, [(0, 1, 1)])
    watch.read(6, 0x20, 0)
    assert len(watch.errors) == 3
    assert "freed twice" in watch.errors[0]
    assert all("outside every region" in text for text in watch.errors[1:])


def test_pointer_beyond_pool():
    watch = shadow()
    spill(watch, 0, [64])
    watch.write(7, POOL + 256 * 64 - 64, [(0, 1, 1)])
    assert len(watch.errors) == 1 and "holds 64" in watch.errors[0]


def array_image(entries, live=1, flow_id=0, direction=0, point=0):
    image = live << 29 | len(entries) << 206 | point << 210 | direction << 275 | flow_id << 276
    for index, entry in enumerate(entries):
        start, length, blocks, draining = entry[:4]
        fields = entry[4] if len(entry) > 4 else 0
        base = 308 + 192 * index
        image |= (draining << 191 | blocks << 181 | start << 149 | length << 131 | fields) << base
    data = image.to_bytes(256, "little")
    return [(int.from_bytes(data[64 * beat:64 * beat + 64], "little"), (1 << 64) - 1, beat == 3)
            for beat in range(4)]


def test_segment_array_write_back():
    watch = OwnershipShadow()
    watch.configure({"seg_array": (0x3000_0000, 256 * 16)}, {"array": 16})
    good = [(0xFFFFFF00, 0x100, 1, 1), (0x10, 0x20, 1, 0), (0x40, 600, 3, 0)]
    watch.write(1, 0x3000_0000, array_image(good))
    assert not watch.errors and watch.counts["arrays_checked"] == 1
    adjacent = [(0x10, 0x20, 1, 0), (0x30, 0x10, 1, 0)]
    watch.write(2, 0x3000_0100, array_image(adjacent))
    overlapping = [(0x10, 0x20, 1, 0), (0x20, 0x10, 1, 1)]
    watch.write(3, 0x3000_0200, array_image(overlapping))
    watch.write(4, 0x3000_0300, array_image(adjacent, live=0))
    assert len(watch.errors) == 3


def test_segments_closed_before_the_point():
    watch = OwnershipShadow()
    watch.configure({"seg_array": (0x3000_0000, 256 * 16)}, {"array": 16})
    closed = [(0x100, 261_000, 1_020, 1), (0x100 + 261_000, 0x2000, 32, 0),
              (0x100 + 270_000, 0x100, 1, 0)]
    point = 0x100 + 261_000 + 0x2000
    watch.write(1, 0x3000_0000, array_image(closed, point=point))
    assert not watch.errors

    # past the point the segments stay apart and within one root
    watch.write(2, 0x3000_0100, array_image(closed, point=0x100 + 261_000 - 1))
    after = [(0x100, 0x100, 1, 1), (0x1000, 246_016, 962, 0)]
    watch.write(3, 0x3000_0200, array_image(after, point=0x200))
    assert len(watch.errors) == 2
    assert "is not after" in watch.errors[0] and "962 blocks" in watch.errors[1]


REGIONS = {"block_pool": (0x1000_0000, 256 * 64), "block_stack": (0x2000_0000, 4 * 64),
           "link_table": (0x4000_0000, 256 * 64), "node_stack": (0x5000_0000, 4 * 64),
           "seg_array": (0x3000_0000, 256 * 16), "seg_stack": (0x6000_0000, 4 * 16)}


def node(memory, pointer, words):
    raw = b"".join(word.to_bytes(8, "little") for word in words)
    memory.write_bytes(REGIONS["link_table"][0] + 256 * pointer, raw + bytes(256 - len(raw)))


def leaf_entry(block, first, size):
    return block | first << 23 | size << 31


def segment_in_memory(memory, payload):
    """A 700-byte segment at seq 0x100: root 1, leaves 2 and 3, blocks 10, 11 and 12."""
    node(memory, 1, [2, 2 | 0x100 << 21 | 2 << 53, 3 | 0x2A4 << 21 | 1 << 53])
    node(memory, 2, [2 | 3 << 5 | 1 << 26, leaf_entry(10, 0, 256), leaf_entry(11, 0, 256)])
    node(memory, 3, [1, leaf_entry(12, 0, 0)])
    for index, block in enumerate((10, 11, 12)):
        memory.write_bytes(REGIONS["block_pool"][0] + 256 * block,
                           payload[256 * index:256 * index + 256])
    # root 1, root count 2, head leaf 2, tail leaf 3 with one entry, tail block 12 of 188 bytes
    return 1 << 110 | 2 << 105 | 2 << 84 | 3 << 63 | 1 << 58 | 12 << 17 | 188


def walker():
    watch = OwnershipShadow()
    watch.configure(REGIONS, {"block": 64, "node": 64, "array": 16})
    return watch


def test_walk_reads_segment_down_to_blocks():
    from cro_model.dram import Memory
    memory = Memory()
    payload = bytes(range(256)) * 3
    fields = segment_in_memory(memory, payload)
    watch = walker()
    watch.write(1, REGIONS["seg_array"][0] + 256 * 4,
                array_image([(0x100, 700, 3, 0, fields)], flow_id=0x55, direction=1))
    found = watch.walk(memory)
    assert not watch.errors
    assert len(found) == 1
    flow_id, direction, start, length, listed, data = found[0]
    assert (flow_id, direction, start, length) == (0x55, 1, 0x100, 700)
    assert listed == [(10, 0, 256), (11, 0, 256), (12, 0, 188)]
    assert watch.leaf_counts[(0x55, 1, 0x100)] == [2, 1]
    assert data == payload[:700]

    # a fetch of the array makes its DRAM copy stale
    watch.read(2, REGIONS["seg_array"][0] + 256 * 4, 3)
    assert watch.walk(memory) == []


def test_walk_reports_shared_and_free_blocks():
    from cro_model.dram import Memory
    memory = Memory()
    fields = segment_in_memory(memory, bytes(768))
    watch = walker()
    for index in (4, 5):
        watch.write(1, REGIONS["seg_array"][0] + 256 * index,
                    array_image([(0x100, 700, 3, 0, fields)], flow_id=index))
    spill(watch, 0, [11])
    watch.walk(memory)
    assert any("block 10 is listed by" in text for text in watch.errors)
    assert any("node 1 is" in text for text in watch.errors)
    assert any("block 11 is listed while its pointer lies in the free stack" in text
               for text in watch.errors)


def test_walk_reports_short_chain():
    from cro_model.dram import Memory
    memory = Memory()
    fields = segment_in_memory(memory, bytes(768))
    watch = walker()
    watch.write(1, REGIONS["seg_array"][0], array_image([(0x100, 800, 3, 0, fields)]))
    watch.walk(memory)
    assert any("hold 700 bytes, the segment 800" in text for text in watch.errors)


def test_split_write_back_of_freed_array():
    watch = walker()
    array = REGIONS["seg_array"][0] + 256 * 5
    spill = [(5, 0xF, 1)]
    watch.write(1, REGIONS["seg_stack"][0], spill)
    freed = array_image([], live=0)
    watch.write(2, array, freed[:1])
    watch.write(3, array + 64, freed[1:])
    assert not watch.errors

    # a live header split the same way is a use of the free array
    live = array_image([(0x10, 0x20, 1, 0)])
    watch.write(4, array, live[:2])
    watch.write(5, array + 128, live[2:])
    assert len(watch.errors) == 4 and all("array 5" in text for text in watch.errors)
