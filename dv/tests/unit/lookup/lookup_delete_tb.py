import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cro_model import layout as L
from cro_model.lookup_model import seg_op_t
from lookup_bench import REQ_DRAIN0
import lookup_traffic as T
from lookup_tb import check_dram_records, establish, evict_sets, fresh_bench, report, wait_stash


def delete_by_probe(bench, keys):
    bench.set_now(bench.now + bench.cfg["idle_timeout"] + 1)
    for key in keys:
        bench.control(L.SOURCE_AGE_PROBE, key)


async def watch_data_offers(dut, seen):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.rst_n.value) or int(dut.seg_data_room.value):
            continue
        if int(dut.seg_op_valid.value) and seg_op_t.unpack(int(dut.seg_op.value))["op"] in (
                L.SEG_DATA, L.SEG_DATAGRAM):
            seen["offered"] += 1


@cocotb.test(timeout_time=600, timeout_unit="us")
async def deleted_bucket_ways_freed(dut):
    # eight flows hold the ways of one bucket pair and 64 the stash
    bench = await fresh_bench(dut, 173)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    keys = solver.same_buckets(T.random_key(rng), 76, rng)
    for key in keys[:72]:
        bench.send(T.Connection(key, rng, ports=(0, 1)).desc(0, "S"))
        await bench.drain(settle=20)
    full = int(dut.stash_used.value)
    homes = bench.model.table.home
    in_ways = [key for key in keys[:72] if homes[key][0] == "bucket"]

    # Four flows of the ways are deleted while their lines are cached. The displacement engine
    # then moves four stash records into the freed ways.
    await bench.cycles(4)
    delete_by_probe(bench, in_ways[:4])
    await bench.drain(settle=40)
    after_delete = await wait_stash(bench, 60, 6000)
    deleted = bench.model.deleted
    bench.check_table()

    for key in keys[72:]:
        bench.send(T.Connection(key, rng, ports=(0, 1)).desc(0, "S"))
        await bench.drain(settle=20)
    fresh = [outcome.verdict["reason"] for outcome in bench.verdict_log[-4:]]
    refilled = int(dut.stash_used.value)

    if (len(in_ways), deleted) != (8, 4):
        bench.failures.add(f"{len(in_ways)} flows in ways and {deleted} deleted, expected 8 and 4")
    if (full, after_delete, refilled) != (64, 60, 64):
        bench.failures.add(f"stash_used {full} when full, {after_delete} after four deletions in "
                           f"ways, {refilled} after four new SYNs, expected 64, 60 and 64")
    if fresh != [L.REASON_NONE] * 4:
        bench.failures.add(f"reasons of the four new SYNs {fresh}, expected four flows created")
    bench.check_all()
    bench.check_table()
    report("deleted_bucket_ways_freed", f"stash_used {full}, {after_delete} after four deletions "
           f"in ways, {refilled} after four new SYNs")
    bench.assert_clean("deleted_bucket_ways_freed")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def deleted_ways_of_three_buckets(dut):
    # every key has two of buckets A, B and C, so 12 flows hold the ways and 16 the stash
    bench = await fresh_bench(dut, 167)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    a, b, c = rng.sample(range(1 << bench.cfg["bucket_log2"]), 3)
    pairs = [(a, b), (b, c), (c, a)] * 14
    keys = [solver.with_buckets(T.random_key(rng), x, y, rng)[0] for x, y in pairs[:40]]
    for key in keys[:28]:
        bench.send(T.Connection(key, rng, ports=(0, 1)).desc(0, "S"))
        await bench.drain(settle=20, timeout=10000)
    full = int(dut.stash_used.value)
    homes = bench.model.table.home
    in_ways = [key for key in keys[:28] if homes[key][0] == "bucket"]
    in_stash = [key for key in keys[:28] if homes[key] == ("stash",)]

    # Eight stash flows and six flows of the ways are deleted, the ways last and back to back,
    # so that no chain has pinned their lines. The engine then fills the six freed ways.
    await bench.cycles(4)
    delete_by_probe(bench, in_stash[:8] + in_ways[:6])
    await bench.drain(settle=40, timeout=10000)
    after_delete = await wait_stash(bench, 2, 20000)
    deleted = bench.model.deleted
    bench.check_table()

    for key in keys[28:]:
        bench.send(T.Connection(key, rng, ports=(0, 1)).desc(0, "S"))
        await bench.drain(settle=20, timeout=10000)
    fresh = [outcome.verdict["reason"] for outcome in bench.verdict_log[-12:]]
    refilled = int(dut.stash_used.value)

    if (len(in_ways), deleted) != (12, 14):
        bench.failures.add(f"{len(in_ways)} flows in ways and {deleted} deleted, "
                           f"expected 12 and 14")
    if (full, after_delete, refilled) != (16, 2, 14):
        bench.failures.add(f"stash_used {full} with 28 flows, {after_delete} after 14 deletions, "
                           f"{refilled} after 12 new SYNs, expected 16, 2 and 14")
    if fresh != [L.REASON_NONE] * 12:
        bench.failures.add(f"reasons of the 12 new SYNs {fresh}, expected 12 flows created")
    bench.check_all()
    bench.check_table()
    report("deleted_ways_of_three_buckets", f"stash_used {full} with 28 flows, {after_delete} "
           f"after 14 deletions, {refilled} after 12 new SYNs")
    bench.assert_clean("deleted_ways_of_three_buckets")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def deleted_pinned_victim(dut):
    # Buckets x and z and the eight buckets y behind their flows are full, so the newcomer's chain
    # moves a flow of one y into a spare bucket, then a flow of x or z into that y.
    bench = await fresh_bench(dut, 177)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    buckets = rng.sample(range(1 << bench.cfg["bucket_log2"]), 26)
    x, z, ys, spare = buckets[0], buckets[1], buckets[2:10], buckets[10:]
    first = [solver.with_buckets(T.random_key(rng), x if index < 4 else z, ys[index], rng)[0]
             for index in range(8)]
    second = [solver.with_buckets(T.random_key(rng), y, spare[(index * 4 + way) % 16], rng)[0]
              for index, y in enumerate(ys) for way in range(4)]
    newcomer = solver.with_buckets(T.random_key(rng), x, z, rng)[0]
    await establish(bench, second, ports=(0, 1), data=False)
    await establish(bench, first, ports=(0, 1), data=False)

    # The lines of x and z are evicted, so the chain's second move reads its record from DRAM
    # while the first move's line stays pinned.
    await evict_sets(bench, first, per_set=6)
    await bench.feed([T.Connection(key, rng, ports=(1, 1)).desc(0, "A") for key in second])
    await bench.drain()
    bench.set_now(bench.now + bench.cfg["idle_timeout"] + 1)
    await bench.cycles(4)
    bench.send(T.Connection(newcomer, rng, ports=(0, 0)).desc(0, "S"))

    # the first pinned line is that of the last rehome, whose flow is deleted while pinned
    start = bench.cycle
    while not int(dut.u_fcache.u_pins.used.value) and bench.cycle - start < 4000:
        await RisingEdge(dut.clk)
    victim = int(dut.u_fcache.u_admit.rehome_key_q.value)
    pinned = bench.cycle - start < 4000
    bench.control(L.SOURCE_AGE_PROBE, victim)
    await bench.drain(settle=40)
    stash = await wait_stash(bench, 0, 4000)

    if not pinned:
        bench.failures.add("no line was pinned within 4000 cycles of the newcomer's SYN")
    if victim not in second or bench.model.flow_of(victim) is not None:
        bench.failures.add(f"pinned key {victim:#x} is not a deleted flow of the buckets y")
    if stash != 0:
        bench.failures.add(f"stash_used {stash} after the chain, expected 0")
    bench.check_all()
    placed = bench.check_table()
    report("deleted_pinned_victim", f"{bench.model.deleted} flow deleted while pinned, "
           f"stash_used {stash}, {len(placed)} records in DRAM")
    bench.assert_clean("deleted_pinned_victim")


@cocotb.test(timeout_time=800, timeout_unit="us")
async def refused_beyond_held_fin(dut):
    # the stand-in for cro_seg holds each client's fin at offset 400 and refuses what ends beyond
    bench = await fresh_bench(dut, 163)
    rng = bench.rng
    start = bench.now
    timed = T.Connection(T.random_key(rng), rng, ports=(0, 1))
    laneless = T.Connection(T.random_key(rng), rng, ports=(0, 1))
    await bench.feed(timed.handshake() + laneless.handshake() + [timed.data(0, 100)])
    await bench.drain()

    bench.set_now(start + 10)
    fins = [connection.desc(0, "AF", offset=400) for connection in (timed, laneless)]
    await bench.feed(fins)
    await bench.drain()
    for connection, fin in zip((timed, laneless), fins):
        bench.model.held_fins[(connection.key, 0)] = fin["seq"]

    # refused in order on the other port, refused out of order on either port
    bench.set_now(start + 1010)
    await bench.feed([timed.desc(0, "AP", offset=100, length=330, port=1),
                      timed.desc(0, "AP", offset=420, length=30),
                      laneless.desc(0, "AP", offset=420, length=30, port=1)])
    await bench.drain()
    bench.set_now(start + 3010)
    await bench.feed([timed.desc(0, "AP", offset=420, length=30)])
    await bench.drain()
    refusals = [outcome.seen["reason"] for outcome in bench.verdict_log[-4:]]
    await evict_sets(bench, [timed.key, laneless.key])
    checked = check_dram_records(bench, [timed.key, laneless.key])
    if checked != 2:
        bench.failures.add(f"{checked} of 2 records written back to check")

    # the first payload that cro_seg takes binds the lane, and the fin's tick ages the flow
    bench.set_now(start + 4010)
    await bench.feed([laneless.data(0, 100)])
    await bench.drain()
    cut = bench.verdict_log[-1].seen
    bench.set_now(start + 10 + bench.cfg["idle_timeout"] + 1)
    await bench.feed([timed.desc(0, "AP", offset=420, length=30)])
    await bench.drain()
    late = bench.verdict_log[-1].seen

    if refusals != [L.REASON_OUT_OF_WINDOW] * 4:
        bench.failures.add(f"reasons of the refused packets {refusals}")
    if (cut["action"], cut["lane"]) != (L.ACTION_CUT, 0):
        bench.failures.add(f"first accepted payload on port 0: action {cut['action']} lane "
                           f"{cut['lane']}, expected a cut on lane 0")
    if late["reason"] != L.REASON_NO_FLOW:
        bench.failures.add(f"packet {bench.cfg['idle_timeout'] + 1} ticks after the fin: "
                           f"reason {late['reason']}, expected REASON_NO_FLOW")
    bench.check_all()
    bench.check_reason_stats()
    report("refused_beyond_held_fin", f"{checked} records checked in dram, reasons {refusals}, "
           f"then action {cut['action']} lane {cut['lane']} and reason {late['reason']}")
    bench.assert_clean("refused_beyond_held_fin")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def data_waits_for_end_room(dut):
    # the stand-in for cro_seg shows no room for stream ends while stores and drain-done reports
    # wait, so only the reports may be offered until the room returns
    bench = await fresh_bench(dut, 167)
    rng = bench.rng
    connections = await establish(bench, [T.random_key(rng) for _ in range(6)], ports=(0, 1))
    seen = {"offered": 0}
    watcher = cocotb.start_soon(watch_data_offers(dut, seen))

    bench.seg_data_room = 0
    await bench.cycles(2)
    first = len(bench.seg_ops)
    for connection in connections[:3]:
        bench.send(connection.desc(0, "AP", offset=connection.sent[0] + 300, length=200))
    await bench.cycles(200)
    for index, connection in enumerate(connections):
        bench.control(L.SOURCE_DRAIN, connection.key, direction=1, index=REQ_DRAIN0 + index % 2)
    await bench.cycles(400)
    held = bench.seg_ops[first:]
    reports = sum(1 for op in held if op["op"] == L.SEG_DRAIN_END)
    stores = sum(1 for op in held if op["op"] in (L.SEG_DATA, L.SEG_DATAGRAM))
    waiting = sum(len(pending) for pending in bench.pending)
    used = bin(int(dut.u_flow.u_dispatch.wait_used.value)).count("1")

    bench.seg_data_room = 1
    await bench.drain()
    watcher.cancel()
    later = sum(1 for op in bench.seg_ops[first + len(held):] if op["op"] == L.SEG_DATA)

    if seen["offered"]:
        bench.failures.add(f"data operations offered in {seen['offered']} cycles without room")
    if (reports, stores, used) != (6, 0, 3):
        bench.failures.add(f"without room: {reports} of 6 drain-done reports taken, {stores} "
                           f"stores taken, {used} wait slots in use, expected 6, 0 and the "
                           "three stores")
    if waiting != 3 or later != 3:
        bench.failures.add(f"{waiting} verdicts waited for the room, {later} stores taken after "
                           "it returned, expected 3 and 3")
    bench.check_all()
    report("data_waits_for_end_room", f"{reports} drain-done reports taken and {stores} stores "
           f"taken without room, {later} stores after it")
    bench.assert_clean("data_waits_for_end_room")


async def count_joins(dut, seen):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.rst_n.value) and int(dut.u_fcache.u_decide.join_valid.value):
            seen["joins"] += 1


@cocotb.test(timeout_time=600, timeout_unit="us")
async def deleted_by_merged_replay(dut):
    # eight flows hold the ways of one bucket pair and two the stash
    bench = await fresh_bench(dut, 179)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    keys = solver.same_buckets(T.random_key(rng), 12, rng)
    connections = {}
    for key in keys[:10]:
        connections[key] = T.Connection(key, rng, ports=(0, 1))
        bench.send(connections[key].desc(0, "S"))
        await bench.drain(settle=20)
    homes = bench.model.table.home
    in_ways = [key for key in keys[:10] if homes[key][0] == "bucket"]
    full = int(dut.stash_used.value)

    # Four flows of the ways are fetched again after their lines are evicted. Each gets an ACK and
    # an age probe back to back, so the probe joins the miss entry of the ACK, the first replay
    # deletes the expired flow and the last one meets the deleted line.
    await evict_sets(bench, in_ways[:4], per_set=6)
    seen = {"joins": 0}
    watcher = cocotb.start_soon(count_joins(dut, seen))
    bench.set_now(bench.now + bench.cfg["half_open_timeout"] + 1)
    for key in in_ways[:4]:
        bench.send(connections[key].desc(0, "A"))
        bench.control(L.SOURCE_AGE_PROBE, key)
        await bench.cycles(2)
    await bench.drain(settle=40)
    watcher.cancel()
    reasons = [outcome.verdict["reason"] for outcome in bench.verdict_log[-4:]]
    after_delete = await wait_stash(bench, 0, 6000)
    deleted = bench.model.deleted
    bench.check_table()

    # the stash records took two of the freed ways, and two new flows take the others
    for key in keys[10:]:
        bench.send(T.Connection(key, rng, ports=(0, 1)).desc(0, "S"))
        await bench.drain(settle=20)
    fresh = [outcome.verdict["reason"] for outcome in bench.verdict_log[-2:]]
    refilled = int(dut.stash_used.value)

    if (len(in_ways), deleted) != (8, 4):
        bench.failures.add(f"{len(in_ways)} flows in ways and {deleted} deleted, expected 8 and 4")
    if seen["joins"] < 4:
        bench.failures.add(f"{seen['joins']} requests joined a miss entry, expected at least 4")
    if reasons != [L.REASON_NO_FLOW] * 4:
        bench.failures.add(f"reasons of the four expired ACKs {reasons}, expected REASON_NO_FLOW")
    if (full, after_delete, refilled) != (2, 0, 0):
        bench.failures.add(f"stash_used {full} when full, {after_delete} after four deletions in "
                           f"ways, {refilled} after two new SYNs, expected 2, 0 and 0")
    if fresh != [L.REASON_NONE] * 2:
        bench.failures.add(f"reasons of the two new SYNs {fresh}, expected two flows created")
    bench.check_all()
    bench.check_table()
    report("deleted_by_merged_replay", f"{seen['joins']} joined requests, stash_used {full}, "
           f"{after_delete} after four deletions in ways, {refilled} after two new SYNs")
    bench.assert_clean("deleted_by_merged_replay")
