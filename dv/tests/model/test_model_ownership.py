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


def array_image(entries, live=1):
    image = live << 11 | len(entries) << 188
    for index, (start, length, blocks, draining) in enumerate(entries):
        base = 290 + 192 * index
        image |= (draining << 191 | blocks << 181 | start << 149 | length << 131) << base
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
