import cocotb
from cocotb.clock import Clock

from cro_model import layout as L
from seg_bench import (ACTION_CUT, ACTION_NONE, ACTION_STORE, ITEM_COMPARE, ITEM_COPY,
                       ITEM_OVERWRITE, ITEM_WORD, ITEM_WRITE, SegBench, SegModel, leaf_entry_t)

ISN = 999
BASE = ISN + 1


async def setup(dut, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
    start = {name: kwargs.pop(name) for name in ("quota", "pool_blocks") if name in kwargs}
    bench = SegBench(dut, **kwargs)
    await bench.start(**start)
    cocotb.start_soon(bench.run())
    await bench.cycles(20)
    return bench


def check_store(bench, direction, model, seq, length, port=None, fin=0, policy=0, result=None):
    """Compare one result with the model, and the plan's items with the bytes it must move."""
    expect = model.data(seq, length, direction.lane if port is None else port, bool(fin))
    where = f"packet {seq - BASE}+{length}"
    bench.check(result["action"] == expect["action"],
                f"{where}: action {result['action']}, expected {expect['action']}")
    bench.check(result["reason"] == expect["reason"],
                f"{where}: reason {result['reason']}, expected {expect['reason']}")
    bench.check(result["next_seq"] == expect["next_seq"] & 0xFFFFFFFF,
                f"{where}: next_seq {result['next_seq'] - BASE}, expected "
                f"{expect['next_seq'] - BASE}")
    return expect


def check_ninth(bench, result, seq, length, what):
    """A ninth hole: refused, and its event on the result with the packet's own fields."""
    event = result["event_data"]
    bench.check(result["action"] == ACTION_NONE and result["reason"] == L.REASON_NO_BUFFER
                and result["event_valid"] and event["kind"] == L.EVENT_NINTH_HOLE
                and event["seq"] == seq & 0xFFFFFFFF and event["detail"] == length,
                f"{what}: {result}")


def check_plan(bench, result, expect, policy=0):
    items = bench.plan_items(result["plan"])
    if items is None:
        bench.check(False, f"plan {result['plan']} was never read")
        return []
    written = sum(item["bytes"] for item in items if item["kind"] == ITEM_WRITE)
    overlap_kind = ITEM_OVERWRITE if policy else ITEM_COMPARE
    overlapped = sum(item["bytes"] for item in items if item["kind"] == overlap_kind)
    bench.check(written == expect["new"],
                f"plan {result['plan']}: {written} bytes written, expected {expect['new']}")
    bench.check(overlapped == expect["overlap"],
                f"plan {result['plan']}: {overlapped} bytes compared, expected "
                f"{expect['overlap']}")
    for item in items:
        if item["kind"] == ITEM_WRITE:
            entry = item["entry"]
            bench.check(item["offset"] + item["bytes"] <= 256,
                        f"plan {result['plan']}: write past the end of block {entry['block']}")
            bench.check(entry["first"] <= item["offset"] and
                        item["offset"] + item["bytes"] <= entry["first"] + entry["bytes"],
                        f"plan {result['plan']}: write outside its leaf entry")
    return items


def check_drains(bench, expected):
    seen = [(d["start"] - BASE, d["stop"] - BASE, d["gap"]) for d in bench.drains]
    wanted = [(d["start"] - BASE, d["stop"] - BASE, d["gap"]) for d in expected]
    bench.check(seen == wanted, f"drains {seen}, expected {wanted}")


def finish(bench):
    if bench.failures:
        raise AssertionError(f"{len(bench.failures)} failures\n  " + "\n  ".join(bench.failures))


@cocotb.test()
async def five_cases(dut):
    bench = await setup(dut)
    direction = bench.direction(flow=0x10, dir=0, isn=ISN, lane=0)
    model = SegModel(BASE, lane=0)
    drains = []

    async def send(offset, length, port=None, policy=0, fin=0):
        result = await bench.data(direction, BASE + offset, length, port=port, policy=policy,
                                  fin=fin)
        expect = check_store(bench, direction, model, BASE + offset, length, port, fin,
                             policy, result)
        if expect["drain"]:
            drains.append(expect["drain"])
        return result, expect

    # a new segment, then a packet prepended and one appended to it
    stored, expect_new = await send(1000, 200)
    prepended, expect_pre = await send(900, 100)
    appended, expect_append = await send(1200, 300)
    await bench.quiet()
    check_plan(bench, stored, expect_new)
    items = check_plan(bench, prepended, expect_pre)
    writes = [item for item in items if item["kind"] == ITEM_WRITE]
    bench.check(writes and writes[-1]["offset"] + writes[-1]["bytes"] == 256,
                "prepended bytes do not end at a block boundary")
    check_plan(bench, appended, expect_append)

    # a second segment, and a packet that fills the hole between them: a merge
    second, expect_second = await send(1700, 100)
    merged, expect_merge = await send(1500, 200, policy=0)
    await bench.quiet()
    check_plan(bench, second, expect_second)
    items = check_plan(bench, merged, expect_merge)
    bench.check(any(item["kind"] == ITEM_COPY for item in items), "merge without a root copy")

    # narrow, then fill: both cut through, and the head segment drains after the fill
    narrow, _ = await send(0, 400)
    bench.check(narrow["action"] == ACTION_CUT, "narrow packet not cut through")
    fill, _ = await send(400, 500)
    bench.check(fill["action"] == ACTION_CUT and fill["count_needed"],
                "fill packet not cut through with a drain waiting for its count")
    await bench.quiet()
    check_drains(bench, drains)
    bench.check(bench.finishes, "the drain never finished")

    # a retransmission overlapping a new segment, under last-wins
    overlap_seg, expect_overlap = await send(2000, 100)
    retrans, expect_retrans = await send(1950, 100, policy=1)
    await bench.quiet()
    check_plan(bench, retrans, expect_retrans, policy=1)
    finish(bench)


@cocotb.test()
async def ninth_hole(dut):
    bench = await setup(dut)
    direction = bench.direction(flow=0x20, dir=1, isn=ISN, lane=1)
    model = SegModel(BASE, lane=1)
    for index in range(8):
        result = await bench.data(direction, BASE + 100 + 200 * index, 50)
        check_store(bench, direction, model, BASE + 100 + 200 * index, 50, result=result)
    result = await bench.data(direction, BASE + 2000, 50)
    expect = check_store(bench, direction, model, BASE + 2000, 50, result=result)
    bench.check(expect["ninth"], "model did not see a ninth hole")
    check_ninth(bench, result, BASE + 2000, 50, "ninth hole")

    # in-order bytes on the other port start a drain, which is no hole
    result = await bench.data(direction, BASE, 50, port=0)
    check_store(bench, direction, model, BASE, 50, port=0, result=result)
    bench.check(result["action"] == ACTION_STORE,
                "in-order bytes with eight holes buffered were not stored")

    # a packet that joins two segments still fits
    result = await bench.data(direction, BASE + 150, 150)
    check_store(bench, direction, model, BASE + 150, 150, result=result)
    await bench.quiet()
    bench.check(not bench.events and len(bench.result_events) == 1,
                f"events {bench.events}, result events {bench.result_events}")
    finish(bench)


@cocotb.test()
async def merge_racing_drain(dut):
    # a drain-done report at the old stop reaches cro_seg before the merging plan is issued
    bench = await setup(dut, store_delay=300, drain_delay=100)
    direction = bench.direction(flow=0x30, dir=0, isn=ISN, lane=0)
    model = SegModel(BASE, lane=0)
    drains = []
    for offset, length in ((1000, 300), (1500, 200)):
        result = await bench.data(direction, BASE + offset, length)
        check_store(bench, direction, model, BASE + offset, length, result=result)
    await bench.quiet()

    # the fill starts the head drain; once it runs, a packet merges the next segment into it
    result = await bench.data(direction, BASE, 1000)
    expect = check_store(bench, direction, model, BASE, 1000, result=result)
    drains.append(expect["drain"])
    while not bench.drains:
        await bench.cycles(1)
    result = await bench.data(direction, BASE + 1300, 200)
    expect = check_store(bench, direction, model, BASE + 1300, 200, result=result)
    bench.check("extend" in expect, "model saw no extension")
    await bench.quiet(timeout=40000)
    check_drains(bench, drains)
    stops = [extend["stop"] - BASE for extend in bench.extends]
    bench.check(stops == [1700], f"extensions {stops}, expected one to 1700")
    bench.check(len(bench.finishes) == 1, f"{len(bench.finishes)} finishes, expected 1")

    # the same merge while the drain is still queued is folded into the drain itself
    bench.drains.clear()
    bench.extends.clear()
    other = bench.direction(flow=0x31, dir=1, isn=ISN, lane=1)
    model = SegModel(BASE, lane=1)
    for offset, length in ((1000, 300), (1500, 200)):
        result = await bench.data(other, BASE + offset, length)
        check_store(bench, other, model, BASE + offset, length, result=result)
    await bench.quiet()
    bench.pops_held = True
    result = await bench.data(other, BASE, 1000)
    check_store(bench, other, model, BASE, 1000, result=result)
    result = await bench.data(other, BASE + 1300, 200)
    check_store(bench, other, model, BASE + 1300, 200, result=result)
    await bench.quiet()
    bench.pops_held = False
    await bench.quiet(timeout=40000)
    # the offered drain stays as it is and takes the merge as an extension once popped
    seen = [(d["start"] - BASE, d["stop"] - BASE) for d in bench.drains]
    stops = [d["stop"] - BASE for d in bench.drains] + [e["stop"] - BASE for e in bench.extends]
    bench.check([start for start, _ in seen] == [1000] and max(stops) == 1700,
                f"drains {seen}, extensions {stops}, expected one drain of 1000 to 1700")
    finish(bench)


@cocotb.test()
async def dying_array(dut):
    bench = await setup(dut, drain_delay=300)
    direction = bench.direction(flow=0x40, dir=0, isn=ISN, lane=0)
    peer = bench.direction(flow=0x40, dir=1, isn=ISN, lane=0)
    for offset in (1000, 2000):
        await bench.data(direction, BASE + offset, 100)
    await bench.data(direction, BASE, 1000)
    await bench.cycles(100)
    free_arrays = int(dut.free_seg_arrays.value)

    # the flow is deleted while its head drain runs
    done = bench.op(direction, L.SEG_DELETE, peer=peer)
    result = await bench.wait(done)
    bench.check(result["hold_handle"], "a deleted flow with a running drain returned its handle")
    await bench.quiet(timeout=60000)
    kinds = [(d["start"] - BASE, d["stop"] - BASE, d["gap"], d["abort"], d["dying"])
             for d in bench.drains]
    bench.check(kinds[-1][3] == 1, f"last drain {kinds[-1]} does not end the stream with abort")
    bench.check(len(bench.handles) == 1, f"{len(bench.handles)} handles returned, expected 1")
    if bench.handles:
        bench.check(bench.handles[0]["handle"] == 0x40 and bench.handles[0]["gen"] == 1,
                    f"handle {bench.handles[0]} returned, expected 0x40 generation 1")
    await bench.cycles(200)
    bench.check(int(dut.free_seg_arrays.value) == free_arrays + 1,
                "the dying array was not returned")
    finish(bench)


@cocotb.test()
async def dying_table_full(dut):
    # more deletions than the dying table holds, each with a running drain
    bench = await setup(dut, drain_delay=1500)
    flows = [0x80 + index for index in range(18)]
    directions = []
    for flow in flows:
        direction = bench.direction(flow=flow, dir=0, isn=ISN, lane=flow & 1)
        directions.append((direction, bench.direction(flow=flow, dir=1, isn=ISN, lane=flow & 1)))
        await bench.data(direction, BASE, 100, port=1 - (flow & 1))
    await bench.cycles(200)
    free_arrays = int(dut.free_seg_arrays.value)

    done = [bench.op(direction, L.SEG_DELETE, peer=peer) for direction, peer in directions]
    for index, item in enumerate(done):
        result = await bench.wait(item)
        bench.check(result["hold_handle"], f"deletion {index} returned its handle at once")
    await bench.quiet(timeout=200000)
    returned = sorted(handle["handle"] for handle in bench.handles)
    bench.check(returned == flows, f"handles returned {[hex(h) for h in returned]}")
    await bench.cycles(200)
    bench.check(int(dut.free_seg_arrays.value) == free_arrays + len(flows),
                "dying arrays were not returned")
    finish(bench)


@cocotb.test()
async def stream_ends(dut):
    # a valid rst and a deletion end open streams that have nothing buffered
    bench = await setup(dut)
    client = bench.direction(flow=0x90, dir=0, isn=ISN, lane=0)
    server = bench.direction(flow=0x90, dir=1, isn=ISN + 5000, lane=1)
    client.next_seq = BASE + 700
    server.next_seq = ISN + 5000 + 301
    client.open = server.open = 1
    result = await bench.wait(bench.op(client, L.SEG_FLUSH_ALL, peer=server))
    bench.check(not result["hold_handle"] and not result["seg_valid"], f"rst result {result}")
    await bench.quiet(timeout=20000)
    seen = sorted((d["lane"], d["dir"], d["entry"], d["start"], d["stop"], d["abort"],
                   d["offset"]) for d in bench.drains)
    bench.check(seen == [(0, 0, 0, BASE + 700, BASE + 700, 1, BASE + 700 - ISN - 1),
                         (1, 1, 0, ISN + 5301, ISN + 5301, 1, 300)],
                f"stream ends {seen}")
    bench.check(len(bench.finishes) == 2, f"{len(bench.finishes)} finishes, expected 2")

    # a deletion holds the handle until its stream end has finished
    open_side = bench.direction(flow=0x91, dir=1, isn=ISN, lane=1)
    ended = bench.direction(flow=0x91, dir=0, isn=ISN, lane=0)
    open_side.open = 1
    result = await bench.wait(bench.op(open_side, L.SEG_DELETE, peer=ended))
    bench.check(result["hold_handle"], "the deletion returned its handle at once")
    await bench.quiet(timeout=20000)
    ends = [d for d in bench.drains if d["flow_id"]["handle"] == 0x91]
    bench.check(len(ends) == 1 and ends[0]["dying"] and ends[0]["abort"],
                f"deletion stream ends {ends}")
    bench.check([handle["handle"] for handle in bench.handles] == [0x91],
                f"handles returned {bench.handles}")
    finish(bench)


@cocotb.test()
async def quota_flush(dut):
    bench = await setup(dut, quota=3)

    # an out-of-order packet over the quota: flush, then stored behind the new in-order point
    direction = bench.direction(flow=0x50, dir=1, isn=ISN, lane=1)
    for offset in (1000, 1400):
        await bench.data(direction, BASE + offset, 200)
    result = await bench.data(direction, BASE + 2000, 600)
    bench.check(result["action"] == ACTION_STORE and result["seg_valid"],
                f"packet after the quota flush not stored: {result}")
    bench.check(result["next_seq"] == BASE + 1600,
                f"in-order point {result['next_seq'] - BASE}, expected 1600 after the flush")
    await bench.quiet(timeout=40000)
    kinds = [event["kind"] for event in bench.events]
    bench.check(kinds == [L.EVENT_QUOTA_FLUSH], f"events {kinds}, expected one quota flush")
    seen = [(d["start"] - BASE, d["stop"] - BASE, d["gap"]) for d in bench.drains]
    bench.check(seen == [(1000, 1200, 1), (1400, 1600, 1)], f"flush drains {seen}")

    # the packet that continues the last segment is stored in order behind the flush
    other = bench.direction(flow=0x51, dir=0, isn=ISN, lane=0)
    for offset in (1000, 1400):
        await bench.data(other, BASE + offset, 200)
    result = await bench.data(other, BASE + 1600, 600, port=1)
    bench.check(result["action"] == ACTION_STORE and result["next_seq"] == BASE + 2200,
                f"continuing packet after the quota flush: {result}")
    await bench.quiet(timeout=40000)
    kinds = [event["kind"] for event in bench.events]
    bench.check(kinds == [L.EVENT_QUOTA_FLUSH] * 2, f"events {kinds}, expected two quota flushes")
    stops = [d["stop"] - BASE for d in bench.drains if d["flow_id"]["handle"] == 0x51]
    stops += [e["stop"] - BASE for e in bench.extends
              if L.flow_id_t.unpack(e["flow"])["handle"] == 0x51]
    bench.check(max(stops, default=0) == 2200, f"delivered up to {max(stops, default=0)}, "
                "expected 2200")
    finish(bench)


@cocotb.test()
async def quota_flush_straddle(dut):
    # a packet across the in-order point that its own quota flush sets is stored without its
    # bytes before that point, which the plan still counts on the store stream
    bench = await setup(dut, quota=3)
    direction = bench.direction(flow=0x52, dir=0, isn=ISN, lane=0)
    for offset in (1000, 1400):
        await bench.data(direction, BASE + offset, 200)
    result = await bench.data(direction, BASE + 1500, 600)
    bench.check(result["action"] == ACTION_STORE and result["seg_valid"] and
                result["next_seq"] == BASE + 2100,
                f"straddling packet after the quota flush: {result}")
    await bench.quiet(timeout=40000)
    kinds = [event["kind"] for event in bench.events]
    bench.check(kinds == [L.EVENT_QUOTA_FLUSH], f"events {kinds}, expected one quota flush")
    read = bench.plan_log.get(result["plan"])
    if read is None:
        bench.check(False, f"plan {result['plan']} was never read")
    else:
        head = read["head"]
        writes = [item for item in read["items"] if item["kind"] == ITEM_WRITE]
        bench.check((head["seq"] - BASE, head["length"]) == (1500, 600),
                    f"plan head {head['seq'] - BASE}+{head['length']}, expected the whole packet")
        bench.check(sum(item["bytes"] for item in writes) == 500 and
                    min(item["src"] for item in writes) == 100,
                    f"plan writes {[(item['src'], item['bytes']) for item in writes]}, expected "
                    "500 bytes from stream offset 100")
    seen = [(d["start"] - BASE, d["gap"]) for d in bench.drains]
    stops = [d["stop"] - BASE for d in bench.drains] + [e["stop"] - BASE for e in bench.extends]
    bench.check(seen == [(1000, 1), (1400, 1)] and max(stops) == 2100,
                f"drains {seen}, stops {stops}, expected the last flushed one extended to 2100")
    finish(bench)


@cocotb.test()
async def stale_array(dut):
    # drain-done reports find no record, so the array is freed behind the record's back
    bench = await setup(dut)
    bench.drain_end_record = False
    direction = bench.direction(flow=0x60, dir=0, isn=ISN, lane=0)
    free_arrays = int(dut.free_seg_arrays.value)
    result = await bench.data(direction, BASE + 1000, 100)
    bench.check(result["action"] == ACTION_STORE and result["seg_valid"],
                "out-of-order packet not stored in a new array")
    result = await bench.data(direction, BASE, 1000)
    bench.check(result["action"] == ACTION_CUT, "fill packet not cut through")
    await bench.quiet()
    bench.check(len(bench.finishes) == 1, f"{len(bench.finishes)} finishes, expected 1")
    await bench.cycles(50)
    bench.check(int(dut.free_seg_arrays.value) == free_arrays,
                "the emptied array was not returned")
    bench.check(direction.seg_valid == 1, "the record lost its array without a result")

    # the record still names the freed array: the packet is handled as for no array
    result = await bench.data(direction, BASE + 1100, 100)
    bench.check(result["action"] == ACTION_CUT and not result["seg_valid"] and
                result["next_seq"] == BASE + 1200,
                f"packet on a freed array: {result}")

    # a payload-less fin at the in-order point ends the stream without an array
    direction.seg_valid = 1
    result = await bench.data(direction, BASE + 1200, 0, fin=1)
    bench.check(result["action"] == ACTION_CUT and result["end_of_stream"] and
                not result["seg_valid"] and result["fin_reached"] and
                result["next_seq"] == BASE + 1201, f"fin on a freed array: {result}")
    finish(bench)


@cocotb.test()
async def fin_other_port(dut):
    # a payload-less fin in order on the other port ends the stream on the lane, never cut
    bench = await setup(dut)
    direction = bench.direction(flow=0x68, dir=1, isn=ISN, lane=1)
    free_arrays = int(dut.free_seg_arrays.value)
    await bench.data(direction, BASE + 1000, 100)
    result = await bench.data(direction, BASE, 1000)
    bench.check(result["action"] == ACTION_CUT, "fill packet not cut through")
    await bench.quiet()
    await bench.cycles(50)
    bench.check(int(dut.free_seg_arrays.value) == free_arrays,
                "the emptied array was not returned")

    async def fin_on_port_zero(seq, what):
        ends_before = len(bench.drains)
        result = await bench.data(direction, seq, 0, port=0, fin=1)
        bench.check(result["action"] != ACTION_CUT and not result["end_of_stream"] and
                    result["reason"] == L.REASON_OTHER_LANE and not result["seg_valid"] and
                    result["fin_reached"] and result["next_seq"] == seq + 1,
                    f"fin on the other port, {what}: {result}")
        await bench.quiet()
        ends = [(d["lane"], d["entry"], d["start"] - BASE, d["stop"] - BASE,
                 d["end_of_stream"], d["abort"]) for d in bench.drains[ends_before:]]
        bench.check(ends == [(1, 0, seq - BASE, seq - BASE, 1, 0)],
                    f"stream ends after the fin, {what}: {ends}")

    # the record still names the freed array, then names none
    direction.seg_valid = 1
    await fin_on_port_zero(BASE + 1100, "record naming a freed array")
    direction.seg_valid = 0
    direction.next_seq = BASE + 2000
    await fin_on_port_zero(BASE + 2000, "record without an array")
    bench.check(int(dut.free_seg_arrays.value) == free_arrays, "an array was taken for a fin")
    finish(bench)


@cocotb.test()
async def next_drain_count(dut):
    # a flush drains two segments, the second created by the first one's drain-done report,
    # whose cut_count belongs to the other lane
    bench = await setup(dut)
    bench.drain_end_cut_count = 5000
    direction = bench.direction(flow=0x6c, dir=1, isn=ISN, lane=1)
    for offset in (1000, 1500):
        await bench.data(direction, BASE + offset, 100)
    await bench.quiet()
    await bench.wait(bench.op(direction, L.SEG_FLUSH, cut_count=7))
    await bench.quiet()
    seen = [(d["start"] - BASE, d["cut_count"]) for d in bench.drains]
    bench.check(seen == [(1000, 7), (1500, 7)], f"drains and their counts {seen}")
    finish(bench)


@cocotb.test()
async def owed_gap(dut):
    # a pool of nine blocks, so that in-order stores are refused once another flow holds seven
    bench = await setup(dut, pool_blocks=9)
    skipped = bench.direction(flow=0xA0, dir=0, isn=ISN, lane=0)
    ending = bench.direction(flow=0xA1, dir=1, isn=ISN, lane=1)
    filler = bench.direction(flow=0xA2, dir=0, isn=ISN, lane=0)
    arrayless = bench.direction(flow=0xA3, dir=0, isn=ISN, lane=1)
    free_arrays = int(dut.free_seg_arrays.value)

    # two in-order stores from the other port, whose drains wait, then the pool fills
    bench.pops_held = True
    for direction in (skipped, ending):
        result = await bench.data(direction, BASE, 100, port=1 - direction.lane)
        bench.check(result["action"] == ACTION_STORE and result["seg_valid"],
                    f"first store of {direction.flow:#x}: {result}")
    result = await bench.data(filler, BASE + 1000, 6 * 256)
    bench.check(result["action"] == ACTION_STORE, f"filling store: {result}")

    # refused in-order bytes: the array owes a gap, and a fin ends the stream on the last drain
    result = await bench.data(skipped, BASE + 100, 500, port=1)
    bench.check(result["action"] == ACTION_NONE and result["reason"] == L.REASON_NO_BUFFER and
                result["seg_valid"] and result["next_seq"] == BASE + 600,
                f"refused in-order packet: {result}")
    result = await bench.data(ending, BASE + 100, 520, port=0, fin=1)
    bench.check(result["action"] == ACTION_NONE and result["reason"] == L.REASON_NO_BUFFER and
                result["next_seq"] == BASE + 621 and result["fin_reached"],
                f"refused in-order packet with a fin: {result}")
    bench.pops_held = False
    await bench.quiet(timeout=40000)
    ends = [(d["start"] - BASE, d["stop"] - BASE, d["end_of_stream"]) for d in bench.drains
            if d["flow_id"]["handle"] == 0xA1]
    ends += [(None, e["stop"] - BASE, e["end_of_stream"]) for e in bench.extends
             if L.flow_id_t.unpack(e["flow"])["handle"] == 0xA1]
    bench.check(ends and ends[-1][1:] == (100, 1),
                f"drains and extensions of the fin direction {ends}, expected end_of_stream at 100")

    # the drain-done results hand the marker to the record and return both arrays
    bench.check(not skipped.seg_valid and skipped.gap, f"record after the last drain of the "
                f"skipping direction: seg_valid {skipped.seg_valid}, gap {skipped.gap}")
    bench.check(not ending.seg_valid and not ending.gap, "the ended direction still owes a gap")
    await bench.cycles(50)
    bench.check(int(dut.free_seg_arrays.value) == free_arrays - 1,
                "the arrays of the refused directions were not returned")

    # the next store takes the marker into a new array, whose drain counts no bytes for it
    result = await bench.data(skipped, BASE + 600, 100, port=1)
    bench.check(result["action"] == ACTION_STORE and result["seg_valid"],
                f"store after the marker: {result}")
    await bench.quiet(timeout=40000)
    drain = [d for d in bench.drains if d["flow_id"]["handle"] == 0xA0][-1]
    bench.check((drain["start"] - BASE, drain["gap"], drain["gap_bytes"]) == (600, 1, 0),
                f"drain after the marker {drain}, expected 600 with a gap of no counted bytes")
    bench.check(not skipped.gap, "the record kept the marker after the store took it")

    # a refused fin of a direction without an array ends its stream on a stream end
    arrayless.next_seq = BASE + 50
    result = await bench.data(arrayless, BASE + 50, 300, port=0, fin=1)
    bench.check(result["action"] == ACTION_NONE and result["reason"] == L.REASON_NO_BUFFER and
                not result["seg_valid"] and result["fin_reached"] and not result["gap"] and
                result["next_seq"] == BASE + 351,
                f"refused fin without an array: {result}")
    await bench.quiet(timeout=40000)
    ends = [(d["lane"], d["entry"], d["start"] - BASE, d["stop"] - BASE, d["end_of_stream"],
             d["abort"]) for d in bench.drains if d["flow_id"]["handle"] == 0xA3]
    bench.check(ends == [(1, 0, 50, 50, 1, 0)], f"stream end {ends}, expected one at 50 with "
                "end_of_stream on lane 1")
    bench.check(len([f for f in bench.finishes if L.flow_id_t.unpack(f["flow"])["handle"] == 0xA3])
                == 1, "the stream end was not finished")
    await bench.cycles(50)
    bench.check(int(dut.free_seg_arrays.value) == free_arrays - 1,
                "arrays held after the stream end")
    finish(bench)


def check_fin_refused(bench, result, seq, next_seq, what):
    """A fin below bytes already held: refused out of window, nothing stored or ended."""
    event = result["event_data"]
    bench.check(result["action"] == ACTION_NONE and result["reason"] == L.REASON_OUT_OF_WINDOW
                and result["event_valid"] and event["kind"] == L.EVENT_OUT_OF_WINDOW
                and event["seq"] == seq and not result["end_of_stream"]
                and not result["fin_reached"] and result["next_seq"] == next_seq,
                f"{what}: {result}")


def stream_drains(bench, flow):
    return [(d["entry"], d["start"] - BASE, d["stop"] - BASE, d["gap"], d["end_of_stream"],
             d["abort"]) for d in bench.drains if d["flow_id"]["handle"] == flow]


def stream_ends(bench, flow):
    """The flow's drains by direction and lane, in order, for the stream ends of a pass."""
    return sorted((d["dir"], d["lane"], d["entry"], d["start"] - BASE, d["stop"] - BASE,
                   d["end_of_stream"], d["abort"])
                  for d in bench.drains if d["flow_id"]["handle"] == flow)


def open_peer(bench, flow):
    """Direction 0 of the flow, open on lane 1 at 700 without an array."""
    peer = bench.direction(flow=flow, dir=0, isn=ISN, lane=1)
    peer.next_seq = BASE + 700
    peer.open = 1
    return peer


async def held_segment(bench, flow, offset, length, point=100):
    """A direction whose first `point` bytes were cut through, with one segment held."""
    direction = bench.direction(flow=flow, dir=0, isn=ISN, lane=0)
    direction.next_seq = BASE + point
    result = await bench.data(direction, BASE + offset, length)
    bench.check(result["action"] == ACTION_STORE and result["seg_valid"],
                f"segment {offset}+{length} of {flow:#x} not stored: {result}")
    await bench.quiet()
    return direction


@cocotb.test()
async def fin_below_held(dut):
    # a fin at 400 with bytes 420 to 449 held, then the fill: the stream goes on past 400
    bench = await setup(dut)
    direction = await held_segment(bench, 0xC0, 420, 30)
    plans = len(bench.plan_history)
    result = await bench.data(direction, BASE + 350, 50, fin=1)
    check_fin_refused(bench, result, BASE + 350, BASE + 100, "fin at 400 below 420")
    result = await bench.data(direction, BASE + 100, 250)
    bench.check(result["action"] == ACTION_CUT and not result["end_of_stream"] and
                result["next_seq"] == BASE + 350, f"bytes 100 to 349: {result}")
    result = await bench.data(direction, BASE + 350, 70)
    bench.check(result["action"] == ACTION_CUT and not result["end_of_stream"] and
                not result["fin_reached"] and result["next_seq"] == BASE + 450,
                f"fill 350 to 419: {result}")
    await bench.quiet()
    bench.check(len(bench.plan_history) == plans, "the refused fin left a plan")
    drains = stream_drains(bench, 0xC0)
    bench.check(drains == [(1, 420, 450, 0, 0, 0)], f"drains {drains}, expected 420 to 450 only")
    finish(bench)


@cocotb.test()
async def fin_at_held_start(dut):
    # fins without payload below a held segment and at its first byte
    bench = await setup(dut)
    direction = await held_segment(bench, 0xC1, 420, 30)
    for offset in (400, 420):
        result = await bench.data(direction, BASE + offset, 0, fin=1)
        check_fin_refused(bench, result, BASE + offset, BASE + 100, f"fin at {offset}")

    # a segment from 400 to 429, the fin at its start
    other = await held_segment(bench, 0xC2, 400, 30)
    result = await bench.data(other, BASE + 400, 0, fin=1)
    check_fin_refused(bench, result, BASE + 400, BASE + 100, "fin at 400 before 400 to 429")

    result = await bench.data(direction, BASE + 100, 320)
    bench.check(result["action"] == ACTION_CUT and result["next_seq"] == BASE + 450 and
                not result["fin_reached"], f"fill of {direction.flow:#x}: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xC1)
    bench.check(drains == [(1, 420, 450, 0, 0, 0)], f"drains {drains}, expected 420 to 450 only")
    finish(bench)


@cocotb.test()
async def fin_inside_held(dut):
    # fins inside a held segment are refused, a fin at its end is kept
    bench = await setup(dut)
    direction = await held_segment(bench, 0xC3, 420, 30)
    result = await bench.data(direction, BASE + 430, 0, fin=1)
    check_fin_refused(bench, result, BASE + 430, BASE + 100, "fin without payload at 430")
    result = await bench.data(direction, BASE + 400, 40, fin=1)
    check_fin_refused(bench, result, BASE + 400, BASE + 100, "400 to 439 with a fin")
    result = await bench.data(direction, BASE + 400, 50, fin=1)
    bench.check(result["action"] == ACTION_STORE and result["reason"] == L.REASON_NONE and
                not result["event_valid"], f"400 to 449 with a fin at the segment's end: {result}")
    result = await bench.data(direction, BASE + 100, 300)
    bench.check(result["action"] == ACTION_CUT and result["fin_reached"] and
                result["next_seq"] == BASE + 451, f"fill: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xC3)
    bench.check(drains == [(1, 400, 450, 0, 1, 0)], f"drains {drains}, expected 400 to 450 "
                "ending the stream")
    finish(bench)


@cocotb.test()
async def fin_in_order_held(dut):
    # in-order fins that would be cut through, narrow and as a fill, while 420 to 449 is held
    bench = await setup(dut)
    direction = await held_segment(bench, 0xC4, 420, 30)
    result = await bench.data(direction, BASE + 100, 300, fin=1)
    check_fin_refused(bench, result, BASE + 100, BASE + 100, "narrow fin at 400")
    result = await bench.data(direction, BASE + 100, 320, fin=1)
    check_fin_refused(bench, result, BASE + 100, BASE + 100, "fill with a fin at 420")
    result = await bench.data(direction, BASE + 100, 0, fin=1)
    check_fin_refused(bench, result, BASE + 100, BASE + 100, "fin at the in-order point")
    result = await bench.data(direction, BASE + 100, 320)
    bench.check(result["action"] == ACTION_CUT and result["next_seq"] == BASE + 450,
                f"fill without a fin: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xC4)
    bench.check(drains == [(1, 420, 450, 0, 0, 0)], f"drains {drains}, expected 420 to 450 only")
    finish(bench)


def chain(first_leaf, length):
    return first_leaf | 1 << 21 | min(36, -(-length // 256)) << 22


@cocotb.test()
async def fin_datagram_held(dut):
    # datagrams with a fin below held bytes, out of order and in order, are refused
    bench = await setup(dut)
    direction = await held_segment(bench, 0xC5, 420, 30)
    plans = len(bench.plan_history)
    for offset, length in ((350, 50), (100, 300)):
        result = await bench.wait(bench.op(direction, L.SEG_DATAGRAM, BASE + offset, length,
                                           fin=1, detail=chain(offset, length)))
        check_fin_refused(bench, result, BASE + offset, BASE + 100,
                          f"datagram {offset}+{length} with a fin")
    await bench.quiet()
    bench.check(len(bench.plan_history) == plans, "a refused datagram left a plan")
    bench.check(not stream_drains(bench, 0xC5), "a refused datagram started a drain")
    finish(bench)


async def held_fin(bench, flow, fin_offset, dir=0, lane=0, point=100):
    """A direction whose first `point` bytes were cut through, with a fin without payload held."""
    direction = bench.direction(flow=flow, dir=dir, isn=ISN, lane=lane)
    direction.next_seq = BASE + point
    result = await bench.data(direction, BASE + fin_offset, 0, fin=1)
    bench.check(result["reason"] == L.REASON_NONE and result["seg_valid"] and
                not result["fin_reached"] and result["next_seq"] == BASE + point,
                f"fin at {fin_offset} of {flow:#x} not held: {result}")
    await bench.quiet()
    return direction


@cocotb.test()
async def fin_reached_cut(dut):
    # in-order bytes without a fin, cut through up to a fin held without payload
    bench = await setup(dut)
    direction = await held_fin(bench, 0xD0, 1081)
    result = await bench.data(direction, BASE + 100, 981)
    bench.check(result["action"] == ACTION_CUT and result["end_of_stream"] and
                result["fin_reached"] and result["next_seq"] == BASE + 1082,
                f"cut onto the held fin: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xD0)
    bench.check(not drains, f"drains {drains} after a cut that ended the stream")
    bench.check(not direction.seg_valid, "the ended direction kept its array")
    finish(bench)


@cocotb.test()
async def fin_reached_store(dut):
    # in-order bytes without a fin on the other port, stored up to a fin held without payload
    bench = await setup(dut)
    direction = await held_fin(bench, 0xD1, 1081)
    result = await bench.data(direction, BASE + 100, 981, port=1)
    bench.check(result["action"] == ACTION_STORE and result["reason"] == L.REASON_OTHER_LANE and
                result["fin_reached"] and result["next_seq"] == BASE + 1082,
                f"store onto the held fin: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xD1)
    bench.check(drains == [(1, 100, 1081, 0, 1, 0)], f"drains {drains}, expected 100 to 1081 "
                "ending the stream")
    bench.check(not direction.seg_valid, "the ended direction kept its array")
    finish(bench)


@cocotb.test()
async def fin_reached_refusal(dut):
    # a pool of nine blocks: refused in-order bytes without a fin skip onto a held fin
    bench = await setup(dut, pool_blocks=9)
    direction = await held_fin(bench, 0xD2, 1081)
    filler = bench.direction(flow=0xD3, dir=0, isn=ISN, lane=0)
    result = await bench.data(filler, BASE + 1000, 6 * 256)
    bench.check(result["action"] == ACTION_STORE, f"filling store: {result}")
    result = await bench.data(direction, BASE + 100, 981, port=1)
    bench.check(result["action"] == ACTION_NONE and result["reason"] == L.REASON_NO_BUFFER and
                result["fin_reached"] and not result["seg_valid"] and not result["gap"] and
                result["next_seq"] == BASE + 1082, f"refusal onto the held fin: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xD2)
    bench.check(drains == [(0, 100, 100, 0, 1, 0)], f"drains {drains}, expected one stream end "
                "at 100 with end_of_stream")
    finish(bench)


@cocotb.test()
async def fin_reached_datagram(dut):
    # a pool of nine blocks: datagrams without a fin up to a held fin, one stored, one refused
    bench = await setup(dut, pool_blocks=9)
    stored = await held_fin(bench, 0xD4, 1081)
    result = await bench.wait(bench.op(stored, L.SEG_DATAGRAM, BASE + 100, 981,
                                       detail=chain(1, 981)))
    bench.check(result["action"] == ACTION_STORE and result["fin_reached"] and
                result["next_seq"] == BASE + 1082, f"datagram stored onto the fin: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xD4)
    bench.check(drains == [(1, 100, 1081, 0, 1, 0)], f"drains {drains}, expected 100 to 1081 "
                "ending the stream")

    refused = await held_fin(bench, 0xD5, 1600)
    result = await bench.wait(bench.op(refused, L.SEG_DATAGRAM, BASE + 100, 1500,
                                       detail=chain(2, 1500)))
    bench.check(result["action"] == ACTION_NONE and result["reason"] == L.REASON_NO_BUFFER and
                result["fin_reached"] and not result["seg_valid"] and
                result["next_seq"] == BASE + 1601, f"datagram refused onto the fin: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xD5)
    bench.check(drains == [(0, 100, 100, 0, 1, 0)], f"drains {drains}, expected one stream end "
                "at 100 with end_of_stream")
    finish(bench)


@cocotb.test()
async def fin_reached_flush(dut):
    # pressure flush and valid rst of a segment that ends at a fin held without payload
    bench = await setup(dut)
    flushed = await held_fin(bench, 0xD6, 600)
    result = await bench.data(flushed, BASE + 400, 200)
    bench.check(result["action"] == ACTION_STORE, f"segment before the fin: {result}")
    await bench.quiet()
    result = await bench.wait(bench.op(flushed, L.SEG_FLUSH))
    bench.check(result["fin_reached"] and result["next_seq"] == BASE + 601,
                f"pressure flush onto the fin: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xD6)
    bench.check(drains == [(1, 400, 600, 1, 1, 0)], f"drains {drains}, expected 400 to 600 with "
                "a gap, ending the stream")

    reset = await held_fin(bench, 0xD7, 600)
    peer = bench.direction(flow=0xD7, dir=1, isn=ISN, lane=0)
    result = await bench.data(reset, BASE + 400, 200)
    await bench.quiet()
    result = await bench.wait(bench.op(reset, L.SEG_FLUSH_ALL, peer=peer))
    bench.check(result["fin_reached"] and result["next_seq"] == BASE + 601,
                f"valid rst onto the fin: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xD7)
    bench.check(drains == [(1, 400, 600, 1, 1, 0)], f"drains {drains}, expected 400 to 600 with "
                "a gap, ending the stream without abort")
    finish(bench)


@cocotb.test()
async def held_fin_only(dut):
    # A valid rst or a deletion meets an array that holds nothing but a fin without payload at
    # 300, on the first pass and on the second. Its stream ends only when it began (100 bytes
    # cut through). The other direction is open on lane 1 without an array.
    bench = await setup(dut)
    flow = 0xD8
    for kind, name in ((L.SEG_FLUSH_ALL, "rst"), (L.SEG_DELETE, "deletion")):
        for held_first in (True, False):
            for began in (0, 1):
                which = "first" if held_first else "second"
                what = (f"{name} of {flow:#x}, held fin on the {which} pass, stream "
                        f"{'begun' if began else 'never begun'}")
                held = await held_fin(bench, flow, 300, dir=1, lane=0, point=100 if began else 0)
                held.open = began
                other = open_peer(bench, flow)
                free_arrays = int(dut.free_seg_arrays.value)

                first, second = (held, other) if held_first else (other, held)
                result = await bench.wait(bench.op(first, kind, peer=second))
                await bench.quiet()
                ends = stream_ends(bench, flow)
                expected = [(0, 1, 0, 700, 700, 0, 1)]
                if began:
                    expected.append((1, 0, 0, 100, 100, 0, 1))
                bench.check(ends == expected, f"{what}: stream ends {ends}, expected {expected}")
                bench.check(int(dut.free_seg_arrays.value) == free_arrays + 1,
                            f"{what}: the array of the held fin was not returned")
                if kind == L.SEG_DELETE:
                    returned = [h["handle"] for h in bench.handles if h["handle"] == flow]
                    bench.check(result["hold_handle"] and returned == [flow],
                                f"{what}: hold_handle {result['hold_handle']}, handles "
                                f"returned {returned}")
                flow += 1
    finish(bench)


@cocotb.test()
async def held_fin_cut_lane(dut):
    # A fin without payload is held at 300 before the direction has a lane, so its array is made
    # on lane 0. Bytes 0 to 99 on port 1 then bind lane 1 and are cut through. The stream end of
    # a valid rst or a deletion, on either pass, must follow them to lane 1.
    bench = await setup(dut)
    flow = 0xE0
    for kind, name in ((L.SEG_FLUSH_ALL, "rst"), (L.SEG_DELETE, "deletion")):
        for held_first in (True, False):
            which = "first" if held_first else "second"
            what = f"{name} of {flow:#x}, held fin on the {which} pass"
            held = await held_fin(bench, flow, 300, dir=1, lane=0, point=0)
            held.lane = 1
            result = await bench.data(held, BASE, 100, port=1)
            bench.check(result["action"] == ACTION_CUT and result["seg_valid"] and
                        result["next_seq"] == BASE + 100, f"{what}: bytes 0 to 99 {result}")
            held.open = 1
            other = open_peer(bench, flow)
            await bench.quiet()

            first, second = (held, other) if held_first else (other, held)
            await bench.wait(bench.op(first, kind, peer=second))
            await bench.quiet()
            ends = stream_ends(bench, flow)
            expected = [(0, 1, 0, 700, 700, 0, 1), (1, 1, 0, 100, 100, 0, 1)]
            bench.check(ends == expected, f"{what}: stream ends {ends}, expected {expected}")
            flow += 1
    finish(bench)


@cocotb.test()
async def murphi_push_before_issue(dut):
    # seg_push_before_issue: an in-order packet stored because it came on the other port
    bench = await setup(dut, store_delay=400)
    direction = bench.direction(flow=0x70, dir=0, isn=ISN, lane=0)
    model = SegModel(BASE, lane=0)
    result = await bench.data(direction, BASE, 100, port=1)
    check_store(bench, direction, model, BASE, 100, port=1, result=result)
    await bench.cycles(100)
    bench.check(not bench.drains, "the drain was pushed before its plan was issued")
    await bench.quiet(timeout=20000)
    seen = [(d["start"] - BASE, d["stop"] - BASE) for d in bench.drains]
    bench.check(seen == [(0, 100)], f"drains {seen}, expected one of 0 to 100")
    finish(bench)


@cocotb.test()
async def murphi_flush_push_order(dut):
    # seg_flush_push_order: a deletion flushes a segment whose plan is still outstanding
    bench = await setup(dut, store_delay=400)
    direction = bench.direction(flow=0x71, dir=0, isn=ISN, lane=0)
    peer = bench.direction(flow=0x71, dir=1, isn=ISN, lane=0)
    await bench.data(direction, BASE + 1, 1)
    done = bench.op(direction, L.SEG_DELETE, peer=peer)
    result = await bench.wait(done)
    bench.check(result["hold_handle"], "the deleted flow's handle was not held")
    await bench.cycles(100)
    bench.check(not bench.drains, "the flush drain was pushed before the plan was issued")
    await bench.quiet(timeout=20000)
    seen = [(d["start"] - BASE, d["stop"] - BASE, d["gap"], d["abort"], d["dying"])
            for d in bench.drains]
    bench.check(seen == [(1, 2, 1, 1, 1)], f"drains {seen}, expected one gap drain with abort")
    bench.check(len(bench.handles) == 1, f"{len(bench.handles)} handles returned, expected 1")
    finish(bench)


@cocotb.test()
async def murphi_done_generation(dut):
    # seg_done_generation: the drain-done of a deleted flow never touches the new flow
    bench = await setup(dut, drain_delay=400)
    old = bench.direction(flow=0x72, dir=0, isn=ISN, lane=0)
    old_peer = bench.direction(flow=0x72, dir=1, isn=ISN, lane=0)
    await bench.data(old, BASE + 1000, 100)
    await bench.data(old, BASE, 1000)
    while not bench.drains:
        await bench.cycles(1)
    old_array = bench.drains[0]["seg_ptr"]
    result = await bench.wait(bench.op(old, L.SEG_DELETE, peer=old_peer))
    bench.check(result["hold_handle"], "the deleted flow's handle was not held")

    # the new connection on the same tuple, generation 1 of the same handle
    new = bench.direction(flow=(1 << 22) | 0x72, dir=0, isn=ISN, lane=0)
    await bench.data(new, BASE + 1000, 100)
    new_array = new.seg_ptr
    bench.check(new_array != old_array, "the new flow got the dying array")

    # a drain-done with the old flow ID but naming the new array changes nothing
    stray = bench.op(old, L.SEG_DRAIN_END, seq=BASE + 1100, flow=0x72, detail=new_array)
    await bench.wait(stray)
    await bench.quiet(timeout=40000)
    finished = [(f["flow"], f["dir"]) for f in bench.finishes]
    bench.check(finished == [(0x72, 0)], f"finishes {finished}, expected the old flow's only")
    bench.check(len(bench.handles) == 1 and bench.handles[0]["gen"] == 1,
                f"handles returned {bench.handles}")

    # the new flow's segment is still there: a fill drains it
    result = await bench.data(new, BASE, 1000)
    bench.check(result["action"] == ACTION_CUT, "the new flow's fill was not cut through")
    await bench.quiet(timeout=40000)
    last = bench.drains[-1]
    bench.check((L.flow_id_t.pack(last["flow_id"]), last["start"] - BASE, last["stop"] - BASE)
                == ((1 << 22) | 0x72, 1000, 1100), f"new flow's drain {last}")
    finish(bench)


@cocotb.test()
async def murphi_dying_queued(dut):
    # seg_dying_array: a flow deleted while its drain is still queued
    bench = await setup(dut)
    direction = bench.direction(flow=0x73, dir=1, isn=ISN, lane=1)
    peer = bench.direction(flow=0x73, dir=0, isn=ISN, lane=1)
    free_arrays = int(dut.free_seg_arrays.value)
    bench.pops_held = True
    await bench.data(direction, BASE + 500, 100)
    await bench.data(direction, BASE, 500)
    await bench.cycles(100)
    result = await bench.wait(bench.op(direction, L.SEG_DELETE, peer=peer))
    bench.check(result["hold_handle"], "the handle was returned while the drain was queued")
    await bench.cycles(200)
    bench.check(int(dut.free_seg_arrays.value) == free_arrays - 1,
                "the array was freed while its drain was queued")
    bench.pops_held = False
    await bench.quiet(timeout=40000)
    # the drain was offered to the lane before the deletion, which reaches it as an extension
    seen = [(d["start"] - BASE, d["stop"] - BASE) for d in bench.drains]
    aborts = [d["abort"] for d in bench.drains] + [e["abort"] for e in bench.extends]
    bench.check(seen == [(500, 600)] and aborts[-1] == 1,
                f"drains {seen}, abort flags {aborts}, expected one drain ending with abort")
    await bench.cycles(100)
    bench.check(int(dut.free_seg_arrays.value) == free_arrays, "the dying array was not freed")
    bench.check(len(bench.handles) == 1, f"{len(bench.handles)} handles returned, expected 1")
    finish(bench)


async def packed_root(bench, direction, order, length, what):
    """Stores the packets of order behind a lost first packet, then the lost one, and checks that
    nothing was flushed and that one drain covers every byte."""
    for index in order:
        result = await bench.data(direction, BASE + length * (1 + index), length)
        bench.check(result["action"] == ACTION_STORE and result["next_seq"] == BASE,
                    f"{what}: packet {index} not stored behind the hole: {result}")
    await bench.quiet(timeout=60000)
    bench.check(not bench.events, f"{what}: events {bench.events} before the fill")
    end = length * (1 + len(order))
    result = await bench.data(direction, BASE, length)
    bench.check(result["action"] == ACTION_CUT and result["next_seq"] == BASE + end,
                f"{what}: fill answered {result}")
    await bench.quiet(timeout=60000)
    check_drains(bench, [{"start": BASE + length, "stop": BASE + end, "gap": 0}])
    bench.check(not bench.events, f"{what}: events {bench.events}")


@cocotb.test()
async def murphi_fin_below_held(dut):
    # seg_fin_below_held: byte 1 held, then byte 0 in order with a fin at 1
    bench = await setup(dut)
    direction = await held_segment(bench, 0xE0, 1, 1, point=0)
    result = await bench.data(direction, BASE, 1, fin=1)
    check_fin_refused(bench, result, BASE, BASE, "byte 0 with a fin at 1")
    result = await bench.data(direction, BASE, 1)
    bench.check(result["action"] == ACTION_CUT and not result["end_of_stream"] and
                not result["fin_reached"] and result["next_seq"] == BASE + 2,
                f"byte 0 without a fin: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xE0)
    bench.check(drains == [(1, 1, 2, 0, 0, 0)], f"drains {drains}, expected byte 1 only")
    finish(bench)


@cocotb.test()
async def murphi_fin_reached_cut(dut):
    # seg_fin_reached_cut: a fin without payload held at 1, then byte 0 cut through without one
    bench = await setup(dut)
    direction = await held_fin(bench, 0xE1, 1, point=0)
    result = await bench.data(direction, BASE, 1)
    bench.check(result["action"] == ACTION_CUT and result["end_of_stream"] and
                result["fin_reached"] and result["next_seq"] == BASE + 2,
                f"byte 0 onto the held fin: {result}")
    await bench.quiet()
    drains = stream_drains(bench, 0xE1)
    bench.check(not drains, f"drains {drains} after the cut that ended the stream")
    finish(bench)


@cocotb.test()
async def murphi_delete_held_fin_only(dut):
    # seg_delete_held_fin_only: a fin without payload held at 1 on port 0, nothing cut through,
    # then a deletion, and a valid rst on another flow, with a peer that has nothing to end
    bench = await setup(dut)
    for flow, kind, name in ((0xE4, L.SEG_DELETE, "deletion"), (0xE5, L.SEG_FLUSH_ALL, "rst")):
        direction = await held_fin(bench, flow, 1, point=0)
        peer = bench.direction(flow=flow, dir=1, isn=ISN, lane=1)
        free_arrays = int(dut.free_seg_arrays.value)
        result = await bench.wait(bench.op(direction, kind, peer=peer))
        bench.check(not result["hold_handle"] and not result["seg_valid"],
                    f"{name} result {result}")
        await bench.quiet()
        drains = stream_drains(bench, flow)
        bench.check(not drains, f"{name}: drains {drains} of a stream that never began")
        bench.check(int(dut.free_seg_arrays.value) == free_arrays + 1,
                    f"{name}: the array of the held fin was not returned")
    bench.check(not bench.handles, f"handles returned by cro_seg {bench.handles}")
    finish(bench)


@cocotb.test()
async def swapped_pairs(dut):
    # every pair arrives swapped, so each first packet is a segment that the second one merges
    # into the segment before it; packed leaves keep the root far from full
    bench = await setup(dut, quota=512)
    direction = bench.direction(flow=0x70, dir=0, isn=ISN, lane=0)
    order = []
    for pair in range(62):
        order += [2 * pair + 1, 2 * pair]
    await packed_root(bench, direction, order, 200, "swapped pairs")
    finish(bench)


@cocotb.test()
async def descending_packets(dut):
    # every packet ends where the one before it started, so each is a prepend
    bench = await setup(dut, quota=512)
    direction = bench.direction(flow=0x71, dir=1, isn=ISN, lane=1)
    await packed_root(bench, direction, list(reversed(range(40))), 100, "descending packets")
    finish(bench)


class IndexImage:
    """Index node words as the plans the stand-in read leave them, applied in plan order."""

    def __init__(self, plans):
        self.nodes = {}
        self.leaves = set()
        for read in plans:
            self.apply(read["items"])

    def word(self, node, index):
        return self.nodes.get(node, [0] * 32)[index]

    def set_word(self, node, index, value):
        self.nodes.setdefault(node, [0] * 32)[index] = value

    def apply(self, items):
        for item in items:
            if item["kind"] == ITEM_WRITE:
                self.leaves.add(item["leaf"])
                self.set_word(item["leaf"], item["word"], leaf_entry_t.pack(item["entry"]))
            elif item["kind"] == ITEM_WORD:
                self.set_word(item["node"], item["word"], item["value"])
            elif item["kind"] == ITEM_COPY:
                header = self.word(item["from"], 0)
                values = [self.word(item["from"], 1 + index) for index in range(item["count"])]
                if item["span"]:
                    values = [leaf_entry_t.pack(dict(entry, span_offset=(entry["span_offset"]
                                                                          + item["span"])
                                                     & 0x1FFF))
                              for entry in map(leaf_entry_t.unpack, values)]
                for index, value in enumerate(values):
                    self.set_word(item["to"], item["at"] + index, value)
                if item["header"]:
                    count = (item["at"] - 1 + item["count"]) & 0x1F
                    self.set_word(item["to"], 0, header & ~0x1F | count)

    def segment(self, root, start):
        """Checks the root against the leaf chain from the leaf of root word 1 and returns the
        entry count of every leaf in stream order and the bytes they list."""
        problems = []
        listed = [self.word(root, index) for index in range(1, (self.word(root, 0) & 0x1F) + 1)]
        by_leaf = {word & 0x1FFFFF: ((word >> 21) & 0xFFFFFFFF, (word >> 53) & 0x1F)
                   for word in listed}
        counts = []
        total = 0
        leaf = listed[0] & 0x1FFFFF if listed else None
        while leaf is not None and len(counts) <= 32:
            header = self.word(leaf, 0)
            counts.append(header & 0x1F)
            leaf_start, leaf_count = by_leaf.get(leaf, (None, None))
            if leaf_start != (start + total) & 0xFFFFFFFF or leaf_count != header & 0x1F:
                problems.append(f"root entry of leaf {leaf} is {leaf_start}+{leaf_count} "
                                f"entries, the chain has {start + total}+{header & 0x1F}")
            for index in range(1, (header & 0x1F) + 1):
                total += leaf_entry_t.unpack(self.word(leaf, index))["bytes"]
            last = leaf
            leaf = (header >> 5) & 0x1FFFFF if (header >> 26) & 1 else None
        if len(counts) != len(listed):
            problems.append(f"the chain has {len(counts)} leaves, the root lists {len(listed)}")
        elif listed and (listed[-1] & 0x1FFFFF) != last:
            problems.append(f"the last root word lists leaf {listed[-1] & 0x1FFFFF}, the chain "
                            f"ends at {last}")
        return counts, total, problems

    def last_root(self, plan):
        """The root whose leaf count the plan wrote."""
        roots = [item["node"] for item in plan["items"]
                 if item["kind"] == ITEM_WORD and item["word"] == 0
                 and item["node"] not in self.leaves]
        return roots[-1] if roots else None


def check_index(bench, start, counts, total, what):
    image = IndexImage(bench.plan_history)
    root = image.last_root(bench.plan_history[-1])
    if root is None:
        bench.check(False, f"{what}: the last plan wrote no root count")
        return
    seen_counts, seen_total, problems = image.segment(root, start)
    for problem in problems:
        bench.check(False, f"{what}: {problem}")
    bench.check(seen_counts == counts, f"{what}: leaves of {seen_counts} entries, expected "
                                       f"{counts}")
    bench.check(seen_total == total, f"{what}: leaves list {seen_total} bytes, expected {total}")


@cocotb.test()
async def root_fill_point(dut):
    # One block each, descending, behind a hole of two blocks. Every prepend packs into the head
    # leaf, so the root lists 31 full leaves before the next prepend would need one more.
    bench = await setup(dut, quota=961)
    direction = bench.direction(flow=0x72, dir=0, isn=ISN, lane=0)
    packets = 31 * 31
    for index in reversed(range(packets)):
        result = await bench.data(direction, BASE + 512 + 256 * index, 256)
        if result["action"] != ACTION_STORE or result["next_seq"] != BASE:
            bench.check(False, f"packet {index} not stored behind the hole: {result}")
            break
    await bench.quiet(timeout=60000)
    bench.check(not bench.events, f"events {bench.events} before the root is full")
    check_index(bench, BASE + 512, [31] * 31, 256 * packets, "descending blocks")

    # the next prepend fills the root, which flushes the direction with cause 1
    result = await bench.data(direction, BASE + 256, 256)
    await bench.quiet(timeout=60000)
    bench.check(result["reason"] == L.REASON_OLD_DATA,
                f"the packet before the flushed segment answered {result}")
    kinds = [(event["kind"], event["detail"] >> 24 & 3) for event in bench.events]
    bench.check(kinds == [(L.EVENT_QUOTA_FLUSH, 1)],
                f"events (kind, cause) {kinds}, expected one root-full flush")
    finish(bench)


@cocotb.test()
async def three_segment_merge(dut):
    # Segments of blocks 1 to 3, 5 to 36 (a prepended leaf of one entry before a full one) and
    # 38 to 39. One packet over both holes packs the middle segment's first leaf behind the first
    # segment's, and the last segment behind the leaf its hole starts.
    bench = await setup(dut, quota=512)
    direction = bench.direction(flow=0x73, dir=1, isn=ISN, lane=1)
    block = 256
    for first, stop in ((1, 4), (6, 37), (5, 6), (38, 40)):
        result = await bench.data(direction, BASE + block * first, block * (stop - first))
        bench.check(result["action"] == ACTION_STORE and result["next_seq"] == BASE,
                    f"blocks {first} to {stop - 1} not stored behind the hole: {result}")
    result = await bench.data(direction, BASE + block * 4, block * 34)
    bench.check(result["action"] == ACTION_STORE and result["next_seq"] == BASE,
                f"the merge answered {result}")
    await bench.quiet(timeout=60000)
    bench.check(not bench.events, f"events {bench.events}")
    check_index(bench, BASE + block, [5, 31, 3], block * 39, "three-segment merge")

    result = await bench.data(direction, BASE, block)
    bench.check(result["action"] == ACTION_CUT and result["next_seq"] == BASE + block * 40,
                f"fill answered {result}")
    await bench.quiet(timeout=60000)
    check_drains(bench, [{"start": BASE + block, "stop": BASE + block * 40, "gap": 0}])
    finish(bench)


async def long_stream(bench, direction, first, packets, length, port, reason, what):
    """Sends in-order packets from first on and checks that every one is stored."""
    for index in range(packets):
        seq = BASE + first + length * index
        result = await bench.data(direction, seq, length, port=port)
        if (result["action"], result["reason"], result["next_seq"]) != (
                ACTION_STORE, reason, seq + length):
            bench.check(False, f"{what}: packet at {seq - BASE} answered {result}")
            return


def check_delivered(bench, flow, start, stop, what, gaps=()):
    """The drains of a direction and their extensions cover start to stop in order, without a gap
    other than a marker up to each drain start in gaps, and every drain has finished."""
    drains = [d for d in bench.drains if L.flow_id_t.pack(d["flow_id"]) == flow]
    reach = start
    for index, drain in enumerate(drains):
        until = drains[index + 1]["cycle"] if index + 1 < len(drains) else bench.cycle + 1
        if drain["start"] in gaps:
            bench.check(drain["start"] > reach and drain["gap"],
                        f"{what}: drain from {drain['start'] - BASE} with gap {drain['gap']} "
                        f"after bytes up to {reach - BASE}, expected a gap marker")
        else:
            bench.check(drain["start"] == reach and not drain["gap"],
                        f"{what}: drain from {drain['start'] - BASE} with gap {drain['gap']} "
                        f"after bytes up to {reach - BASE}")
        reach = max([drain["stop"]] + [e["stop"] for e in bench.extends if e["flow"] == flow
                                       and drain["cycle"] <= e["cycle"] < until])
    bench.check(reach == stop, f"{what}: delivered up to {reach - BASE}, expected {stop - BASE}")
    finished = [f for f in bench.finishes if f["flow"] == flow]
    bench.check(len(finished) == len(drains),
                f"{what}: {len(drains)} drains, {len(finished)} finishes")
    blocks = [track[2] for track in bench.tracks if track[0] == flow]
    bench.check(blocks and blocks[-1] == 0, f"{what}: block counts end at {blocks[-3:]}")


@cocotb.test()
async def long_head_drain(dut):
    # A drain-done report comes long after each extension, so the head drain runs on while
    # in-order bytes extend it. Both streams pass the 961 blocks that one root lists.
    bench = await setup(dut, drain_delay=3000)
    length = 1460
    packets = 250

    # in order on the other port from the first byte
    other = bench.direction(flow=0xB0, dir=0, isn=ISN, lane=0)
    await long_stream(bench, other, 0, packets, length, 1, L.REASON_OTHER_LANE, "other port")

    # on the lane's own port, behind the drain that a fill started
    own = bench.direction(flow=0xB1, dir=1, isn=ISN, lane=1)
    result = await bench.data(own, BASE + length, length)
    bench.check(result["action"] == ACTION_STORE, f"out-of-order packet answered {result}")
    result = await bench.data(own, BASE, length)
    bench.check(result["action"] == ACTION_CUT, f"fill answered {result}")
    while not any(L.flow_id_t.pack(d["flow_id"]) == 0xB1 for d in bench.drains):
        await bench.cycles(1)
    await long_stream(bench, own, 2 * length, packets, length, 1, L.REASON_NONE, "own port")

    await bench.quiet(timeout=200000)
    bench.check(not bench.events, f"events {bench.events}")
    check_delivered(bench, 0xB0, BASE, BASE + length * packets, "other port")
    check_delivered(bench, 0xB1, BASE + length, BASE + length * (packets + 2), "own port")
    finish(bench)


async def fill_lane_queue(bench, lane, flow):
    """Gives four directions of the lane a drain each while pops are held, so that the lane's
    queue in front of the slots is full and later drains of the lane stay in its ready list."""
    for index in range(4):
        direction = bench.direction(flow=flow + index, dir=0, isn=ISN, lane=lane)
        result = await bench.data(direction, BASE, 100, port=1 - lane)
        bench.check(result["action"] == ACTION_STORE, f"lane filler {index} answered {result}")
    await bench.quiet()


@cocotb.test()
async def queued_head_long(dut):
    # The head drain stays in the ready list while in-order bytes on the other port extend its
    # segment past 1,023 blocks and 262,143 bytes.
    bench = await setup(dut)
    length = 1460
    packets = 200
    bench.pops_held = True
    await fill_lane_queue(bench, 0, 0xC0)
    direction = bench.direction(flow=0xC8, dir=0, isn=ISN, lane=0)
    await long_stream(bench, direction, 0, packets, length, 1, L.REASON_OTHER_LANE, "queued")
    await bench.quiet()
    bench.pops_held = False
    await bench.quiet(timeout=200000)
    bench.check(not bench.events, f"events {bench.events}")
    check_delivered(bench, 0xC8, BASE, BASE + length * packets, "queued")
    finish(bench)


@cocotb.test()
async def waiting_head_long(dut):
    # A fill starts the head drain, which waits for its cut-through count while in-order bytes
    # on the other port extend its segment past the entry's range.
    bench = await setup(dut)
    length = 1460
    packets = 200
    direction = bench.direction(flow=0xC9, dir=1, isn=ISN, lane=1)
    result = await bench.data(direction, BASE + length, length)
    bench.check(result["action"] == ACTION_STORE, f"out-of-order packet answered {result}")
    bench.counts_held = True
    result = await bench.data(direction, BASE, length)
    bench.check(result["action"] == ACTION_CUT and result["count_needed"],
                f"fill answered {result}")
    await long_stream(bench, direction, 2 * length, packets, length, 0, L.REASON_OTHER_LANE,
                      "waiting")
    await bench.quiet()
    bench.check(not bench.drains, f"drains {bench.drains} before the count")
    bench.counts_held = False
    await bench.quiet(timeout=200000)
    bench.check(not bench.events, f"events {bench.events}")
    check_delivered(bench, 0xC9, BASE + length, BASE + length * (packets + 2), "waiting")
    finish(bench)


@cocotb.test()
async def queued_head_merge(dut):
    # In-order bytes fill the hole between a queued head of 719 blocks and a segment of 457
    # blocks behind it, which together pass the entry's range.
    bench = await setup(dut)
    length = 1460
    head = 126
    later = 80
    bench.pops_held = True
    await fill_lane_queue(bench, 0, 0xD0)
    direction = bench.direction(flow=0xD8, dir=0, isn=ISN, lane=0)
    await long_stream(bench, direction, 0, head, length, 1, L.REASON_OTHER_LANE, "head")
    for index in range(head + 1, head + 1 + later):
        result = await bench.data(direction, BASE + length * index, length, port=1)
        if result["action"] != ACTION_STORE or result["next_seq"] != BASE + length * head:
            bench.check(False, f"packet {index} not stored behind the hole: {result}")
            break
    stop = BASE + length * (head + 1 + later)
    result = await bench.data(direction, BASE + length * head, length, port=1)
    bench.check((result["action"], result["reason"], result["next_seq"]) ==
                (ACTION_STORE, L.REASON_OTHER_LANE, stop), f"the merge answered {result}")
    await bench.quiet()
    bench.pops_held = False
    await bench.quiet(timeout=200000)
    bench.check(not bench.events, f"events {bench.events}")
    check_delivered(bench, 0xD8, BASE, stop, "merge")
    finish(bench)


@cocotb.test()
async def flushed_tail_long(dut):
    # A flush leaves two segments queued behind their gaps, and in-order bytes on the other port
    # extend the last one past the entry's range while the first one's drain waits for the lane.
    bench = await setup(dut)
    length = 1460
    packets = 200
    bench.pops_held = True
    direction = bench.direction(flow=0xE0, dir=0, isn=ISN, lane=0)
    for index in (1, 3):
        result = await bench.data(direction, BASE + length * index, length)
        bench.check(result["action"] == ACTION_STORE, f"segment {index} answered {result}")
    await bench.quiet()
    result = await bench.wait(bench.op(direction, L.SEG_FLUSH))
    bench.check(result["next_seq"] == BASE + 4 * length, f"flush answered {result}")
    await long_stream(bench, direction, 4 * length, packets, length, 1, L.REASON_OTHER_LANE,
                      "flushed")
    await bench.quiet()
    bench.pops_held = False
    await bench.quiet(timeout=200000)
    check_delivered(bench, 0xE0, BASE, BASE + length * (packets + 4), "flushed",
                    gaps=(BASE + length, BASE + 3 * length))
    finish(bench)


@cocotb.test()
async def running_head_merges(dut):
    # Two fills in a row merge the head of a running drain with a long segment behind each hole.
    # The tail leaf after each merge starts after the in-order point the store found, so no
    # rebase trims the head's entry between them.
    bench = await setup(dut, quota=961, drain_delay=60000)
    length = 1460
    later = 100
    direction = bench.direction(flow=0xE8, dir=1, isn=ISN, lane=1)
    result = await bench.data(direction, BASE + length, length)
    bench.check(result["action"] == ACTION_STORE, f"out-of-order packet answered {result}")
    result = await bench.data(direction, BASE, length)
    bench.check(result["action"] == ACTION_CUT, f"fill answered {result}")
    while not any(L.flow_id_t.pack(d["flow_id"]) == 0xE8 for d in bench.drains):
        await bench.cycles(1)

    point = 2 * length
    for _ in range(2):
        hole = point
        for index in range(later):
            result = await bench.data(direction, BASE + hole + length * (1 + index), length)
            if result["action"] != ACTION_STORE or result["next_seq"] != BASE + point:
                bench.check(False, f"packet {index} not stored behind the hole: {result}")
                break
        point = hole + length * (1 + later)
        result = await bench.data(direction, BASE + hole, length, port=0)
        bench.check((result["action"], result["reason"], result["next_seq"]) ==
                    (ACTION_STORE, L.REASON_OTHER_LANE, BASE + point),
                    f"the merge at {hole} answered {result}")

    await bench.quiet(timeout=300000)
    bench.check(not bench.events, f"events {bench.events}")
    check_delivered(bench, 0xE8, BASE + length, BASE + point, "running")
    finish(bench)


@cocotb.test()
async def nine_closed_segments(dut):
    # With the head drain held in the ready list, in-order bytes on the other port fill and
    # close nine segments at the in-order point. The next in-order packet is refused as a ninth
    # hole, and its bytes are skipped with a gap marker once the drains have run.
    bench = await setup(dut, pool_blocks=12288)
    length = 4380
    per_segment = max(count for count in range(1, 100) if count * length <= 262143
                      and -(-count * length // 256) <= 1023)
    stored = 9 * per_segment
    bench.pops_held = True
    await fill_lane_queue(bench, 0, 0xF0)
    direction = bench.direction(flow=0xF8, dir=0, isn=ISN, lane=0)
    await long_stream(bench, direction, 0, stored, length, 1, L.REASON_OTHER_LANE, "closed")

    refused = BASE + stored * length
    result = await bench.data(direction, refused, length, port=1)
    check_ninth(bench, result, refused, length, "ninth segment")
    bench.check(result["next_seq"] == refused + length, f"refused bytes not skipped: {result}")
    await bench.quiet()
    bench.check(not bench.drains, f"drains {bench.drains} while pops are held")

    bench.pops_held = False
    await bench.quiet(timeout=400000)
    after = refused + length
    result = await bench.data(direction, after, length, port=1)
    bench.check((result["action"], result["reason"]) == (ACTION_STORE, L.REASON_OTHER_LANE),
                f"packet after the refusal answered {result}")
    await bench.quiet()
    bench.check(not bench.events and len(bench.result_events) == 1,
                f"events {bench.events}, result events {bench.result_events}")
    check_delivered(bench, 0xF8, BASE, after + length, "closed", gaps=(after,))
    finish(bench)
