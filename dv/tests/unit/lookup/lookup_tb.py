import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cro_model import layout as L
from cro_model.lookup_model import bucket_address
from lookup_bench import PORTS, STAT_FCACHE_HITS, STAT_FCACHE_MISSES, LookupBench
import lookup_traffic as T


def report(name, text):
    cocotb.log.info(f"{name}: {text}")


async def fresh_bench(dut, seed, latency=120, **options):
    cfg = T.make_cfg(seed, **options)
    bench = LookupBench(dut, cfg, seed, latency=latency)
    await bench.start()
    await bench.reset()
    await bench.bring_up()
    return bench


def interleave(scripts, rng):
    scripts = [list(script) for script in scripts if script]
    order = []
    while scripts:
        script = rng.choice(scripts)
        order.append(script.pop(0))
        if not script:
            scripts.remove(script)
    return order


async def establish(bench, keys, ports=(0, 1), data=True):
    connections = []
    steps = []
    for key in keys:
        connection = T.Connection(key, bench.rng, ports=ports)
        connections.append(connection)
        script = connection.handshake()
        if data:
            script.append(connection.data(0, 100))
        steps.append(script)
    await bench.feed(interleave(steps, bench.rng))
    await bench.drain()
    return connections


def record_errors(bench, key, fields):
    flow = bench.model.flow_of(key)
    if flow is None:
        return ["flow not live in the model"]
    errors = []
    for name, value in flow.fields.items():
        if name == "flow_id":
            if L.flow_id_t.pack(fields["flow_id"]) != flow.ident.value:
                errors.append(f"flow_id {fields['flow_id']} for {flow.ident}")
        elif fields[name] != value:
            errors.append(f"{name}: dram {fields[name]}, model {value}")
    return errors


async def evict_sets(bench, keys, per_set=5):
    """Touch fresh flows in the cache sets of keys so their lines are written back."""
    solver = T.KeySolver(bench.cfg)
    sets = sorted({bench.model.hasher(key)[2] for key in keys})
    fillers = []
    for index in sets:
        fillers += solver.in_set(T.random_key(bench.rng), index, bench.rng, per_set)
    steps = []
    for key in fillers:
        connection = T.Connection(key, bench.rng, ports=(0, 0))
        steps.append(connection.desc(0, "S"))
    await bench.feed(steps)
    await bench.drain(settle=600)
    return fillers


def check_dram_records(bench, keys):
    """Each record in DRAM is a state its flow had, and none older than one written before."""
    placed = bench.check_table()
    table = bench.table_records()
    checked = 0
    for key in keys:
        if key not in placed:
            continue
        flow = bench.model.flow_of(key)
        fields = table[placed[key]]
        checked += 1
        if flow.version_of(fields) is None or (
                L.flow_id_t.pack(fields["flow_id"]) != flow.ident.value):
            bench.failures.add(f"dram record of {flow.ident} at {placed[key]} is no state of "
                               f"the flow: " + "; ".join(record_errors(bench, key, fields)[:3]))
    return checked


@cocotb.test(timeout_time=600, timeout_unit="us")
async def bring_up(dut):
    cfg = T.make_cfg(11)
    bench = LookupBench(dut, cfg, 11)
    await bench.start()
    await bench.reset()

    held = dict(cfg, enable=0)
    dut.cfg.value = L.cfg_t.pack(held)
    await bench.cycles(300)
    if int(dut.table_ready.value):
        bench.failures.add("table_ready high before enable")

    connection = T.Connection(T.random_key(bench.rng), bench.rng, ports=(0, 0))
    first = connection.desc(0, "S")
    dut.cfg.value = L.cfg_t.pack(cfg)
    start = bench.cycle
    while not int(dut.table_ready.value):
        await RisingEdge(dut.clk)
        if bench.cycle - start > 60000:
            raise AssertionError("table_ready never rose")
    sweep = bench.cycle - start
    ready_cycle = bench.cycle
    bench.send(first)
    await RisingEdge(dut.clk)
    await bench.drain()

    bad = 0
    for (bucket, way), fields in bench.table_records().items():
        if fields is None or (fields["valid"] and bench.model.flow_of(
                L.flow_key_t.pack(fields["key"])) is None):
            bad += 1
    if bad:
        bench.failures.add(f"{bad} table slots not cleared by the sweep")
    if int(dut.stash_used.value) != 0:
        bench.failures.add(f"stash_used {int(dut.stash_used.value)} after bring-up")
    if not bench.verdict_log or bench.verdict_log[0].cycle - ready_cycle > 2:
        bench.failures.add("first request not accepted in the cycle after table_ready")
    bench.check_all()
    report("bring_up", f"sweep of 1024 buckets took {sweep} cycles")
    bench.assert_clean("bring_up")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def handshakes_both_ports(dut):
    bench = await fresh_bench(dut, 21)
    rng = bench.rng
    # the slot tables refuse re-reads now and then, as a busy ring read-out does
    bench.reread_ready_rate = 0.7
    scripts = []
    for index in range(90):
        ports = rng.choice(((0, 1), (1, 0), (0, 0), (1, 1)))
        connection = T.Connection(T.random_key(rng), rng, ports=ports, wscale=(
            rng.choice((None, 0, 7, 14)), rng.choice((None, 3, 14))), ts=rng.random() < 0.7)
        scripts.append(connection.script(rng.randrange(4, 16), rng))
    for index in range(30):
        scripts.append([T.stranger(rng, rng.randrange(2))])
    steps = interleave(scripts, rng)

    half = len(steps) // 2
    await bench.feed(steps[:half])
    bench.gap_rate = 0.3
    bench.verdict_ready_rate = 0.6
    await bench.feed(steps[half:])
    await bench.drain(settle=400)
    bench.check_all()
    bench.check_table()
    bench.check_reason_stats()
    reasons = dict(sorted(bench.model.reasons.items()))
    report("handshakes_both_ports", f"{bench.verdicts} verdicts, {bench.reread_count} "
           f"descriptor re-reads, {bench.stats[STAT_FCACHE_HITS]} hits and "
           f"{bench.stats[STAT_FCACHE_MISSES]} misses, reasons {reasons}")
    bench.assert_clean("handshakes_both_ports")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def sustained_hits(dut):
    bench = await fresh_bench(dut, 31)
    rng = bench.rng
    flows = []
    for port in range(PORTS):
        keys = [T.random_key(rng) for _ in range(64)]
        flows += [(port, connection) for connection in
                  await establish(bench, keys, ports=(port, port))]

    def measure(ports, count):
        per_port = [[], []]
        for index in range(count):
            port, connection = flows[index % len(flows)]
            if port not in ports:
                port, connection = ports[0], flows[(index % 64) + 64 * ports[0]][1]
            per_port[port].append(connection.data(0, 64) if index % 3 else
                                  connection.desc(0, "A"))
        for port in range(PORTS):
            for desc in per_port[port]:
                bench.send(desc)

    rates = []
    for ports in ((0, 1), (0,)):
        first = len(bench.accept_log)
        measure(ports, 900)
        await bench.drain()
        accepted = bench.accept_log[first:]
        span = accepted[-1][0] - accepted[0][0] + 1
        rates.append(len(accepted) / span)
    report("sustained_hits", f"cached-flow requests per cycle: {rates[0]:.3f} from both ports, "
           f"{rates[1]:.3f} from port 0 alone")
    if min(rates) < 0.95:
        bench.failures.add(f"cache-hit rate {rates[0]:.3f} (both ports) and {rates[1]:.3f} "
                           "(one port) requests per cycle, expected one per cycle")
    bench.check_all()
    bench.assert_clean("sustained_hits")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def hit_passes_miss(dut):
    bench = await fresh_bench(dut, 41)
    rng = bench.rng
    cached = await establish(bench, [T.random_key(rng) for _ in range(8)], ports=(0, 0))
    latencies = []
    miss_latencies = []
    overtakes = 0
    for round_index in range(8):
        stranger = T.Connection(T.random_key(rng), rng, ports=(0, 0))
        syn = stranger.desc(0, "S")
        hit = cached[round_index].desc(0, "A")
        bench.send(syn)
        bench.send(hit)
        await bench.drain(settle=20)
        by_slot = {outcome.slot: outcome for outcome in bench.verdict_log[-2:]}
        miss_outcome = by_slot[syn["slot"]]
        hit_outcome = by_slot[hit["slot"]]
        latencies.append(hit_outcome.verdict_cycle - hit_outcome.cycle)
        miss_latencies.append(miss_outcome.verdict_cycle - miss_outcome.cycle)
        if hit_outcome.verdict_cycle < miss_outcome.verdict_cycle:
            overtakes += 1
    report("hit_passes_miss", f"hit verdict latency behind a miss {min(latencies)} to "
           f"{max(latencies)} cycles, {overtakes}/8 verdicts ahead of the miss, miss verdict "
           f"latency {min(miss_latencies)} to {max(miss_latencies)} cycles")
    if overtakes != 8 or max(latencies) > 60:
        bench.failures.add(f"hit held behind a miss: latencies {latencies}, "
                           f"{overtakes}/8 overtakes")
    bench.check_all()
    bench.assert_clean("hit_passes_miss")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def miss_merging(dut):
    bench = await fresh_bench(dut, 51)
    rng = bench.rng
    for dram in bench.drams:
        dram.log_ar = True
    reads = []
    for round_index in range(4):
        key = T.random_key(rng)
        connection = T.Connection(key, rng, ports=(round_index & 1, round_index & 1))
        steps = [connection.desc(0, "S")]
        steps += [connection.desc(0, "S") for _ in range(3)]
        steps += [connection.desc(1, "SA"), connection.desc(0, "A")]
        steps += [connection.data(0, rng.choice((10, 300, 1460))) for _ in range(24)]
        for desc in steps:
            bench.send(desc)
        await bench.drain()
        bucket1, bucket2, _ = bench.model.hasher(key)
        cfg = bench.cfg
        addresses = {bucket_address(cfg, bucket1), bucket_address(cfg, bucket2)}
        table_reads = sum(1 for dram in bench.drams for entry in dram.ar_log
                          if entry[2] in addresses)
        reads.append(table_reads)
        for dram in bench.drams:
            dram.ar_log.clear()
    report("miss_merging", f"bucket reads per 30 back-to-back packets of a new flow: {reads}")
    if any(count != 2 for count in reads):
        bench.failures.add(f"bucket reads {reads}, expected one read of each bucket per flow")
    bench.check_all()
    bench.assert_clean("miss_merging")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def shared_bucket_syns(dut):
    bench = await fresh_bench(dut, 61)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)

    # concurrent on both ports: two, three, four, then twelve at once
    connections = []
    group = []
    for size in (2, 3, 4, 12):
        keys = solver.same_buckets(T.random_key(rng), size, rng)
        group += keys
        batch = [T.Connection(key, rng, ports=(index & 1, index & 1))
                 for index, key in enumerate(keys)]
        connections += batch
        for connection in batch:
            bench.send(connection.desc(0, "S"))
        await bench.drain()

    # back to back with growing spacing
    second = solver.same_buckets(T.random_key(rng), 10, rng, same_set=True)
    for gap, key in zip((0, 1, 2, 3, 5, 8, 20, 60, 130, 200), second):
        connection = T.Connection(key, rng, ports=(0, 0))
        connections.append(connection)
        bench.send(connection.desc(0, "S"))
        await bench.cycles(gap)
    await bench.drain()

    # update every record, then write the lines back
    steps = []
    for connection in connections:
        steps += [connection.desc(1, "SA"), connection.desc(0, "A"), connection.data(0, 77)]
    await bench.feed(steps)
    await bench.drain()
    await evict_sets(bench, group + second)
    checked = check_dram_records(bench, group + second)

    identities = [bench.model.flow_of(key).ident.value for key in group + second]
    if len(set(identities)) != len(identities):
        bench.failures.add("two flows share a flow ID")
    bench.check_all()
    report("shared_bucket_syns", f"28 SYNs on four crowded bucket pairs, {checked} DRAM records "
           f"checked, stash_used {int(dut.stash_used.value)}")
    bench.assert_clean("shared_bucket_syns")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def stash_fill_refused(dut):
    bench = await fresh_bench(dut, 71)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    keys = solver.same_buckets(T.random_key(rng), 76, rng)

    for index, key in enumerate(keys[:64]):
        bench.send(T.Connection(key, rng, ports=(index & 1, index & 1)).desc(0, "S"))
    await bench.drain()
    for key in keys[64:]:
        bench.send(T.Connection(key, rng, ports=(0, 0)).desc(0, "S"))
        await bench.drain(settle=50)

    refused = [outcome for outcome in bench.verdict_log
               if outcome.verdict["reason"] == L.REASON_TABLE_FULL]
    stash = int(dut.stash_used.value)
    if stash != 64:
        bench.failures.add(f"stash_used {stash} with 72 flows on one bucket pair, expected 64")

    # a flow with a free way is still taken while the stash is full
    other = T.Connection(T.random_key(rng), rng, ports=(1, 1))
    bench.send(other.desc(0, "S"))
    await bench.drain()
    bench.check_all()
    bench.check_table()
    report("stash_fill_refused", f"76 SYNs on one bucket pair: {len(refused)} refused, "
           f"stash_used {stash}")
    bench.assert_clean("stash_fill_refused")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def deleted_stash_slot_freed(dut):
    # the flows past the eight ways of one bucket pair fill the stash
    bench = await fresh_bench(dut, 171)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    keys = solver.same_buckets(T.random_key(rng), 80, rng)
    connections = [T.Connection(key, rng, ports=(0, 1)) for key in keys]
    for connection in connections[:76]:
        bench.send(connection.desc(0, "S"))
        await bench.drain(settle=20)
    full = int(dut.stash_used.value)

    # four flows of the stash expire and are deleted by age probes while their lines stay cached
    bench.set_now(bench.now + bench.cfg["idle_timeout"] + 1)
    await bench.cycles(4)
    for connection in connections[68:72]:
        bench.control(L.SOURCE_AGE_PROBE, connection.key)
        await bench.cycles(40)
    await bench.cycles(1000)
    after_delete = int(dut.stash_used.value)
    deleted = bench.model.deleted

    for connection in connections[76:]:
        bench.send(connection.desc(0, "S"))
        await bench.drain(settle=20)
    fresh = [outcome.verdict["reason"] for outcome in bench.verdict_log[-4:]]
    refilled = int(dut.stash_used.value)

    if deleted != 4:
        bench.failures.add(f"{deleted} flows deleted by the age probes, expected 4")
    if (full, after_delete, refilled) != (64, 60, 64):
        bench.failures.add(f"stash_used {full} when full, {after_delete} after four deletions, "
                           f"{refilled} after four new SYNs, expected 64, 60 and 64")
    if fresh != [L.REASON_NONE] * 4:
        bench.failures.add(f"reasons of the four new SYNs {fresh}, expected four flows created")
    bench.check_all()
    bench.check_table()
    report("deleted_stash_slot_freed", f"stash_used {full}, {after_delete} after four deletions, "
           f"{refilled} after four new SYNs")
    bench.assert_clean("deleted_stash_slot_freed")



async def wait_stash(bench, target, limit):
    start = bench.cycle
    while int(bench.dut.stash_used.value) > target and bench.cycle - start < limit:
        await RisingEdge(bench.dut.clk)
    # the last move frees its stash slot before its DRAM write lands
    await bench.cycles(600)
    return int(bench.dut.stash_used.value)


def chain_keys(solver, rng, buckets):
    """Bucket x holds four flows whose other buckets are full, so a new flow must displace."""
    x, z = buckets[0], buckets[1]
    full = buckets[2:6]
    spare = buckets[6:]
    keys = {"x": [], "full": [], "z": [], "new": None}
    for index, y in enumerate(full):
        keys["x"] += solver.with_buckets(T.random_key(rng), x, y, rng)
        keys["full"] += [solver.with_buckets(T.random_key(rng), y, spare[(index + way) % 10],
                                             rng)[0] for way in range(4)]
    for way in range(4):
        keys["z"] += solver.with_buckets(T.random_key(rng), z, spare[way], rng)
    keys["new"] = solver.with_buckets(T.random_key(rng), x, z, rng)[0]
    return keys


@cocotb.test(timeout_time=600, timeout_unit="us")
async def displacement_chain(dut):
    bench = await fresh_bench(dut, 81)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    moved = []
    buckets = rng.sample(range(1 << bench.cfg["bucket_log2"]), 48)
    for round_index in range(2):
        keys = chain_keys(solver, rng, buckets[16 * round_index:16 * round_index + 16])
        existing = keys["full"] + keys["z"] + keys["x"]
        connections = await establish(bench, existing, ports=(0, 1))
        bench.send(T.Connection(keys["new"], rng, ports=(0, 0)).desc(0, "S"))
        await bench.drain()
        start = bench.cycle
        while int(dut.stash_used.value) and bench.cycle - start < 4000:
            await RisingEdge(dut.clk)
        moved.append(bench.cycle - start)
        if int(dut.stash_used.value):
            bench.failures.add(f"round {round_index}: flow still in the stash after 4000 cycles")
        steps = [connection.data(0, 33) for connection in connections]
        await bench.feed(steps)
        await bench.drain()
        await evict_sets(bench, existing + [keys["new"]], per_set=4)
        check_dram_records(bench, existing)
    bench.check_all()
    report("displacement_chain", f"stash emptied by displacement in {moved} cycles")
    bench.assert_clean("displacement_chain")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def lookup_beside_stuck_mover(dut):
    # every key has two of buckets A, B and C, so the mover in the stash never finds a chain
    bench = await fresh_bench(dut, 161)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    a, b, c = rng.sample(range(1 << bench.cfg["bucket_log2"]), 3)
    pairs = [(a, b), (b, c), (c, a)] * 4 + [(a, b), (a, c)]
    keys = [solver.with_buckets(T.random_key(rng), x, y, rng)[0] for x, y in pairs]

    # one SYN at a time, each after the verdict of the one before
    waits = []
    for key in keys:
        start = bench.cycle
        bench.send(T.Connection(key, rng, ports=(0, 0)).desc(0, "S"))
        await bench.drain(settle=20, timeout=10000)
        waits.append(bench.cycle - start)
    stash_single = int(dut.stash_used.value)

    # then four at once on both ports, while the engine keeps locking A and B
    burst = [solver.with_buckets(T.random_key(rng), x, y, rng)[0]
             for x, y in ((a, c), (c, b), (b, a), (c, a))]
    for index, key in enumerate(burst):
        bench.send(T.Connection(key, rng, ports=(index & 1, index & 1)).desc(0, "S"))
    await bench.drain(settle=600, timeout=10000)
    stash_burst = int(dut.stash_used.value)

    created = [outcome for outcome in bench.verdict_log
               if outcome.verdict["reason"] == L.REASON_NONE]
    if len(created) != len(keys) + len(burst):
        bench.failures.add(f"{len(created)} of {len(keys) + len(burst)} SYNs created a flow")
    if (stash_single, stash_burst) != (2, 6):
        bench.failures.add(f"stash_used {stash_single} after the single SYNs and {stash_burst} "
                           f"after the burst, expected 2 and 6")
    bench.check_all()
    bench.check_table()
    report("lookup_beside_stuck_mover", f"verdict waits of the single SYNs {waits}, stash_used "
           f"{stash_single} then {stash_burst}")
    bench.assert_clean("lookup_beside_stuck_mover")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def dirty_victim_rehome(dut):
    bench = await fresh_bench(dut, 91)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    every = rng.sample(range(1 << bench.cfg["bucket_log2"]), 50)
    for round_index, delay in enumerate((0, 90, 180)):
        buckets = every[10 * round_index:10 * round_index + 10]
        x, z = buckets[0], buckets[1]
        index = rng.randrange(1 << L.FCACHE_SET_W)
        victims = [solver.with_buckets(T.random_key(rng), x, buckets[2 + way], rng,
                                       index=index)[0] for way in range(4)]
        blockers = [solver.with_buckets(T.random_key(rng), z, buckets[6 + way], rng)[0]
                    for way in range(4)]
        newcomer = solver.with_buckets(T.random_key(rng), x, z, rng, index=index)[0]
        fillers = solver.in_set(T.random_key(rng), index, rng, 6)

        connections = await establish(bench, victims, ports=(0, 1))
        await establish(bench, blockers, ports=(1, 1))

        # dirty every victim, then race the displacement against updates and evictions
        await bench.feed([connection.data(0, 500) for connection in connections])
        bench.send(T.Connection(newcomer, rng, ports=(0, 0)).desc(0, "S"))
        await bench.cycles(delay)
        racing = []
        for step in range(3):
            racing += [connection.data(0, 200 + step) for connection in connections]
            racing.append(T.Connection(fillers[step], rng, ports=(1, 1)).desc(0, "S"))
        await bench.feed(racing)
        await bench.drain()
        start = bench.cycle
        while int(dut.stash_used.value) and bench.cycle - start < 4000:
            await RisingEdge(dut.clk)

        await bench.feed([connection.data(0, 10) for connection in connections])
        await bench.drain()
        await evict_sets(bench, victims, per_set=6)
        check_dram_records(bench, victims + [newcomer])
    bench.check_all()
    report("dirty_victim_rehome", f"3 rounds of a dirty victim displaced while its set evicts, "
           f"{bench.table_writes} table writes checked")
    bench.assert_clean("dirty_victim_rehome")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def reset_in_traffic(dut):
    bench = await fresh_bench(dut, 121)
    rng = bench.rng
    scripts = [T.Connection(T.random_key(rng), rng).script(8, rng) for _ in range(60)]
    feeding = cocotb.start_soon(bench.feed(interleave(scripts, rng)))
    await bench.cycles(700)
    feeding.cancel()

    cfg = bench.cfg
    dut.cfg.value = L.cfg_t.pack(dict(cfg, enable=0))
    await bench.reset(cycles=7)
    await bench.cycles(20)
    if int(dut.table_ready.value):
        bench.failures.add("table_ready high after reset without enable")

    key = T.random_key(rng)
    connection = T.Connection(key, rng, ports=(1, 1))
    dut.cfg.value = L.cfg_t.pack(cfg)
    start = bench.cycle
    while not int(dut.table_ready.value):
        await RisingEdge(dut.clk)
        if bench.cycle - start > 60000:
            raise AssertionError("table_ready never rose after reset")
    ready_cycle = bench.cycle
    bench.send(connection.desc(0, "S"))
    while not bench.accept_log:
        await RisingEdge(dut.clk)
    if bench.accept_log[0][0] - ready_cycle > 2:
        bench.failures.add(f"first request after reset accepted "
                           f"{bench.accept_log[0][0] - ready_cycle} cycles after table_ready")
    scripts = [T.Connection(T.random_key(rng), rng).script(8, rng) for _ in range(40)]
    await bench.feed(interleave(scripts, rng))
    await bench.drain()
    bench.check_all()
    bench.check_table()
    bench.check_reason_stats()
    report("reset_in_traffic", f"{bench.verdicts} verdicts after reset")
    bench.assert_clean("reset_in_traffic")


async def create_batched(bench, keys_by_bucket, ports=(0, 0)):
    """Create flows one per bucket at a time, so no two creations share a bucket."""
    connections = {}
    depth = max((len(keys) for keys in keys_by_bucket.values()), default=0)
    for layer in range(depth):
        batch = [keys[layer] for keys in keys_by_bucket.values() if layer < len(keys)]
        for index, key in enumerate(batch):
            connection = T.Connection(key, bench.rng, ports=(index & 1, index & 1))
            connections[key] = connection
            bench.send(connection.desc(0, "S"))
        await bench.drain(settle=50)
    return connections


def placement(bench, key):
    for (bucket, way), fields in bench.table_records().items():
        if fields is not None and fields["valid"] and L.flow_key_t.pack(fields["key"]) == key:
            return bucket
    return None


@cocotb.test(timeout_time=600, timeout_unit="us")
async def murphi_r1_shared_free_way(dut):
    bench = await fresh_bench(dut, 131)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    delays = (0, 1, 3, 16, 125, 200)
    buckets = rng.sample(range(1 << bench.cfg["bucket_log2"]), 13 * len(delays))
    spare = iter(buckets[3 * len(delays):])
    fill = {}
    pairs = []
    for index in range(len(delays)):
        b0, b1, b2 = buckets[3 * index:3 * index + 3]
        fill[b0] = [solver.with_buckets(T.random_key(rng), b0, next(spare), rng)[0]
                    for _ in range(4)]
        fill[b1] = [solver.with_buckets(T.random_key(rng), b1, next(spare), rng)[0]
                    for _ in range(3)]
        fill[b2] = [solver.with_buckets(T.random_key(rng), b2, next(spare), rng)[0]
                    for _ in range(3)]
        first = solver.with_buckets(T.random_key(rng), b0, b1, rng)[0]
        second = solver.with_buckets(T.random_key(rng), b1, b2, rng)[0]
        pairs.append((first, second, b1, b2))
    await create_batched(bench, fill)

    for delay, (first, second, b1, b2) in zip(delays, pairs):
        bench.send(T.Connection(first, rng, ports=(0, 0)).desc(0, "S"))
        if delay:
            await bench.cycles(delay)
        bench.send(T.Connection(second, rng, ports=(1, 1)).desc(0, "S"))
        await bench.drain(settle=100)
        # either A takes the free way of b1 and B moves on to b2, or B wins b1 and A is
        # left without a free way
        homes = (placement(bench, first), placement(bench, second))
        if homes[1] not in (b1, b2) or (homes[1] == b2) != (homes[0] == b1):
            bench.failures.add(f"SYN B {delay} cycles after SYN A: homes {homes}, expected "
                               f"A in {b1} and B in {b2}, or B in {b1} and A elsewhere")
    bench.check_all()
    bench.check_table()
    report("murphi_r1_shared_free_way", f"{len(delays)} races of two SYNs for one free way")
    bench.assert_clean("murphi_r1_shared_free_way")


@cocotb.test(timeout_time=800, timeout_unit="us")
async def murphi_r2_stale_victim_copy(dut):
    bench = await fresh_bench(dut, 141)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    delays = (-40, 0, 10, 120)
    buckets = rng.sample(range(1 << bench.cfg["bucket_log2"]), 3 * len(delays))
    first_fill = {}
    second_fill = {}
    rounds = []
    for index in range(len(delays)):
        b0, b1, b2 = buckets[3 * index:3 * index + 3]
        cache_set = rng.randrange(1 << L.FCACHE_SET_W)
        victim = solver.with_buckets(T.random_key(rng), b1, b2, rng, index=cache_set)[0]
        first_fill[b0] = solver.with_buckets(T.random_key(rng), b0, b1, rng, count=4)
        second_fill[b1] = solver.with_buckets(T.random_key(rng), b1, b0, rng, count=3) + [victim]
        mates = solver.in_set(T.random_key(rng), cache_set, rng, 3)
        evictor = solver.in_set(T.random_key(rng), cache_set, rng, 1)[0]
        mover = solver.with_buckets(T.random_key(rng), b0, b1, rng)[0]
        rounds.append((victim, mates, evictor, mover, b1, b2, cache_set))
    connections = await create_batched(bench, first_fill)
    connections.update(await create_batched(bench, second_fill))

    for delay, (victim, mates, evictor, mover, b1, b2, cache_set) in zip(delays, rounds):
        mate_connections = []
        for key in mates:
            connection = T.Connection(key, rng, ports=(1, 1))
            mate_connections.append(connection)
            bench.send(connection.desc(0, "S"))
        await bench.drain(settle=50)

        # the victim turns dirty and least recent in its set
        owner = connections[victim]
        await bench.feed([owner.desc(1, "SA"), owner.desc(0, "A"), owner.data(0, 700)])
        await bench.drain(settle=20)
        for connection in mate_connections:
            bench.send(connection.desc(0, "S"))
        await bench.drain(settle=20)

        evict = T.Connection(evictor, rng, ports=(1, 1)).desc(0, "S")
        move = T.Connection(mover, rng, ports=(0, 0)).desc(0, "S")
        first, second = (evict, move) if delay >= 0 else (move, evict)
        bench.send(first)
        await bench.cycles(abs(delay))
        bench.send(second)
        await bench.drain()
        start = bench.cycle
        while int(dut.stash_used.value) and bench.cycle - start < 4000:
            await RisingEdge(dut.clk)

        bench.send(owner.data(0, 40))
        await bench.drain()
        await evict_sets(bench, [victim], per_set=6)
        home = placement(bench, victim)
        if home != b2:
            bench.failures.add(f"delay {delay}: victim home {home}, expected bucket {b2} after "
                               "the displacement")
        check_dram_records(bench, [victim])
    bench.check_all()
    report("murphi_r2_stale_victim_copy", f"{len(delays)} displacements of a dirty victim "
           f"racing its write-back, {bench.table_writes} table writes checked")
    bench.assert_clean("murphi_r2_stale_victim_copy")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def murphi_write_through_order(dut):
    bench = await fresh_bench(dut, 151)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    checked = []
    for gap in (0, 1, 3, 8):
        cache_set = rng.randrange(1 << L.FCACHE_SET_W)
        mates = solver.in_set(T.random_key(rng), cache_set, rng, 8)
        created = solver.in_set(T.random_key(rng), cache_set, rng, 1)[0]
        for key in mates[:4]:
            bench.send(T.Connection(key, rng, ports=(1, 1)).desc(0, "S"))
        await bench.drain(settle=20)

        connection = T.Connection(created, rng, ports=(0, 0))
        for desc in connection.handshake() + [connection.data(0, 300)]:
            bench.send(desc)
        await bench.cycles(gap)
        for key in mates[4:]:
            bench.send(T.Connection(key, rng, ports=(1, 1)).desc(0, "S"))
        await bench.drain(settle=400)
        checked.append(created)
    await evict_sets(bench, checked, per_set=6)
    check_dram_records(bench, checked)
    bench.check_all()
    report("murphi_write_through_order", "4 created records evicted right after creation")
    bench.assert_clean("murphi_write_through_order")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def murphi_rehome_waiting_fill(dut):
    bench = await fresh_bench(dut, 161)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    buckets = rng.sample(range(1 << bench.cfg["bucket_log2"]), 12)
    first_fill = {}
    second_fill = {}
    rounds = []
    for index in range(2):
        b0, b1, free = buckets[3 * index:3 * index + 3]
        cache_set = rng.randrange(1 << L.FCACHE_SET_W)
        first_fill[b0] = ([solver.with_buckets(T.random_key(rng), b0, free, rng)[0]]
                          + solver.with_buckets(T.random_key(rng), b0, b1, rng, count=3))
        second_fill[b1] = solver.with_buckets(T.random_key(rng), b1, b0, rng, count=4)
        mover = solver.with_buckets(T.random_key(rng), b0, b1, rng, index=cache_set)[0]
        later = solver.with_buckets(T.random_key(rng), b0, b1, rng)[0]
        busy = solver.in_set(T.random_key(rng), cache_set, rng, 4)
        rounds.append((mover, later, busy))
    await create_batched(bench, first_fill)
    await create_batched(bench, second_fill)

    for mover, later, busy in rounds:
        busy_connections = await establish(bench, busy, ports=(1, 1), data=False)

        # keep every line of the set in use while the new record's fill arrives
        traffic = []
        for step in range(30):
            traffic += [connection.desc(0, "A") for connection in busy_connections]
        for desc in traffic[:40]:
            bench.send(desc)
        owner = T.Connection(mover, rng, ports=(0, 0))
        bench.send(owner.desc(0, "S"))
        for desc in traffic[40:]:
            bench.send(desc)
        await bench.drain()
        start = bench.cycle
        while int(dut.stash_used.value) and bench.cycle - start < 4000:
            await RisingEdge(dut.clk)

        # a later stash flow must not land on the mover
        await bench.feed([owner.desc(1, "SA"), owner.desc(0, "A"), owner.data(0, 90)])
        bench.send(T.Connection(later, rng, ports=(1, 1)).desc(0, "S"))
        await bench.drain()
        await bench.feed([owner.data(0, 10)])
        await bench.drain()
        await evict_sets(bench, [mover], per_set=6)
        check_dram_records(bench, [mover])
    bench.check_all()
    bench.check_table()
    report("murphi_rehome_waiting_fill", "2 rehomes of a stash record whose fill waits")
    bench.assert_clean("murphi_rehome_waiting_fill")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def murphi_hazard_window_tag(dut):
    bench = await fresh_bench(dut, 171)
    rng = bench.rng
    batches = 5
    for batch in range(batches):
        connections = []
        for index in range(20):
            connection = T.Connection(T.random_key(rng), rng, ports=(index & 1, index & 1))
            connections.append(connection)
        schedule = [(2 * index + 100 + 40 * batch, connection)
                    for index, connection in enumerate(connections)]
        for connection in connections:
            bench.send(connection.desc(0, "S"))
        start = bench.cycle
        for due, connection in schedule:
            while bench.cycle - start < due:
                await RisingEdge(dut.clk)
            bench.send(connection.desc(1, "SA"))
        await bench.drain(settle=50)
        follow = []
        for connection in connections:
            follow += [connection.desc(0, "A"), connection.data(0, 64)]
        for desc in follow:
            bench.send(desc)
        await bench.drain(settle=50)
    bench.check_all()
    report("murphi_hazard_window_tag", f"{20 * batches} second requests sent 100 to "
           f"{100 + 40 * batches - 2} cycles behind a miss")
    bench.assert_clean("murphi_hazard_window_tag")


def two_step_keys(solver, rng, x, y, z, w):
    """Every record of x and y moves only to z, and every record of z only to w."""
    return {"z": solver.with_buckets(T.random_key(rng), z, w, rng, count=4),
            "x": solver.with_buckets(T.random_key(rng), x, z, rng, count=4),
            "y": solver.with_buckets(T.random_key(rng), y, z, rng, count=4),
            "mover": solver.with_buckets(T.random_key(rng), x, y, rng)[0]}


@cocotb.test(timeout_time=800, timeout_unit="us")
async def murphi_chain_refused_vacated(dut):
    bench = await fresh_bench(dut, 191)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    buckets = rng.sample(range(1 << bench.cfg["bucket_log2"]), 8)
    results = []
    for round_index, delete in enumerate((False, True)):
        x, y, z, w = buckets[4 * round_index:4 * round_index + 4]
        keys = two_step_keys(solver, rng, x, y, z, w)
        await establish(bench, keys["z"], ports=(1, 1))
        await establish(bench, keys["x"] + keys["y"], ports=(0, 0))
        if delete:
            # the first victim's line is deleted but stays cached, so its rehome is refused
            bench.set_now(bench.now + bench.cfg["idle_timeout"] + 1)
            for key in keys["x"] + keys["y"]:
                bench.control(L.SOURCE_AGE_PROBE, key)
                await bench.cycles(20)
            await bench.cycles(300)
            alive = [key for key in keys["x"] + keys["y"] if bench.model.flow_of(key) is not None]
            if alive:
                bench.failures.add(f"round {round_index}: {len(alive)} first victims not deleted")
        bench.send(T.Connection(keys["mover"], rng, ports=(0, 0)).desc(0, "S"))
        await bench.drain()
        start = bench.cycle
        while int(dut.stash_used.value) and bench.cycle - start < 3000:
            await RisingEdge(dut.clk)
        held = int(dut.stash_used.value)
        # the engine's last writes are still on their way to DRAM
        await bench.cycles(500)
        bench.check_table()
        if delete:
            await evict_sets(bench, keys["x"] + keys["y"], per_set=6)
            start = bench.cycle
            while int(dut.stash_used.value) and bench.cycle - start < 6000:
                await RisingEdge(dut.clk)
            await bench.cycles(500)
        if int(dut.stash_used.value):
            bench.failures.add(f"round {round_index}: mover still in the stash")
        placed = bench.check_table()
        moved = sum(1 for key in keys["z"] if placed.get(key, (None,))[0] == w)
        if not delete and moved != 1:
            bench.failures.add(f"round {round_index}: {moved} records of z moved to w, expected 1")
        await evict_sets(bench, keys["z"] + [keys["mover"]], per_set=6)
        check_dram_records(bench, keys["z"] + [keys["mover"]])
        results.append(f"{'deleted' if delete else 'live'} first victims: stash held {held} "
                       f"after 3000 cycles, {moved} of z moved to w")
    bench.check_all()
    report("murphi_chain_refused_vacated", "; ".join(results))
    bench.assert_clean("murphi_chain_refused_vacated")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def handles_run_out(dut):
    bench = await fresh_bench(dut, 201, handle_count=16)
    rng = bench.rng
    keys = [T.random_key(rng) for _ in range(24)]

    # one SYN at a time, so the refusals fall on the flows the model expects
    async def syn(key):
        bench.send(T.Connection(key, rng, ports=(0, 0)).desc(0, "S"))
        await bench.drain(settle=20)

    for key in keys[:19]:
        await syn(key)

    # an age probe deletes one idle flow and returns its handle
    bench.set_now(bench.now + bench.cfg["half_open_timeout"] + 1)
    bench.control(L.SOURCE_AGE_PROBE, keys[0])
    await bench.cycles(300)
    for key in keys[19:]:
        await syn(key)

    refused = sum(1 for outcome in bench.verdict_log
                  if outcome.seen["reason"] == L.REASON_TABLE_FULL)
    raised = sum(1 for event in bench.events if event["kind"] == L.EVENT_HANDLES_EMPTY)
    bench.check_all()
    report("handles_run_out", f"16 handles, 24 SYNs: {refused} refused, {raised} handle events")
    bench.assert_clean("handles_run_out")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def midstream_pickup(dut):
    bench = await fresh_bench(dut, 191, midstream_pickup=1)
    rng = bench.rng
    scripts = []
    for index in range(40):
        connection = T.Connection(T.random_key(rng), rng, ports=rng.choice(((0, 1), (1, 1))))
        connection.sent = [rng.randrange(1 << 20), rng.randrange(1 << 20)]
        first = rng.randrange(2)
        steps = [connection.data(first, 300), connection.data(first ^ 1, 20)]
        steps += [connection.data(rng.randrange(2), rng.choice((1, 500, 1460))) for _ in range(6)]
        scripts.append(steps)
    await bench.feed(interleave(scripts, rng))
    await bench.drain()
    bench.check_all()
    bench.check_table()
    bench.check_reason_stats()
    report("midstream_pickup", f"{bench.model.created} flows picked up, reasons "
           f"{dict(sorted(bench.model.reasons.items()))}")
    bench.assert_clean("midstream_pickup")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def recreate_in_line(dut):
    bench = await fresh_bench(dut, 181, handle_count=64)
    rng = bench.rng
    connections = await establish(bench, [T.random_key(rng) for _ in range(50)], ports=(0, 0),
                                  data=False)

    # the probe deletes the record in its cache line, and a SYN comes back to that line
    bench.set_now(bench.now + bench.cfg["idle_timeout"] + 1)
    target = connections[7]
    bench.control(L.SOURCE_AGE_PROBE, target.key)
    await bench.cycles(200)
    target.isn[0] = rng.getrandbits(32)
    target.sent = [0, 0]
    await bench.feed([target.desc(0, "S"), target.desc(1, "SA"), target.desc(0, "A"),
                      target.data(0, 10)])
    await bench.drain()
    outcome = [item for item in bench.verdict_log if item.key == target.key][-4]
    bench.check_all()
    bench.check_reason_stats()
    report("recreate_in_line", f"SYN on a deleted line with {64 - 50 + 1} handles free: reason "
           f"{outcome.seen['reason']}")
    bench.assert_clean("recreate_in_line")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def datagram_recreate_in_line(dut):
    bench = await fresh_bench(dut, 191, handle_count=64)
    rng = bench.rng
    connections = await establish(bench, [T.random_key(rng) for _ in range(50)], ports=(0, 0),
                                  data=False)

    # the probe deletes the record in its cache line, and a syn datagram with payload comes back
    # to that line, so its store must name the flow ID the new flow takes
    bench.set_now(bench.now + bench.cfg["idle_timeout"] + 1)
    target = connections[11]
    bench.control(L.SOURCE_AGE_PROBE, target.key)
    await bench.cycles(200)
    target.isn[0] = rng.getrandbits(32)
    target.sent = [0, 0]
    bench.datagram(target.desc(0, "S", length=600), leaf=0x1234)
    await bench.drain()
    await bench.feed([target.desc(1, "SA"), target.desc(0, "A")])
    await bench.drain()

    flow = bench.model.flow_of(target.key)
    stores = [op for op in bench.seg_ops if op["op"] == L.SEG_DATAGRAM]
    if flow is None or len(stores) != 1:
        bench.failures.add(f"{len(stores)} SEG_DATAGRAM operations, flow live {flow is not None}")
    elif L.flow_id_t.pack(stores[0]["flow_id"]) != flow.ident.value:
        bench.failures.add(f"datagram stored under flow ID "
                           f"{L.flow_id_t.pack(stores[0]['flow_id']):#x}, the new flow has "
                           f"{flow.ident.value:#x}")
    bench.check_all()
    bench.check_reason_stats()
    report("datagram_recreate_in_line", f"{len(stores)} datagram store, {64 - 50 + 1} handles free "
           "before it")
    bench.assert_clean("datagram_recreate_in_line")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def expiry_and_age_probe(dut):
    bench = await fresh_bench(dut, 101)
    rng = bench.rng
    keys = [T.random_key(rng) for _ in range(6)]
    connections = await establish(bench, keys, ports=(0, 1))
    ids = {key: bench.model.flow_of(key).ident.value for key in keys}
    free_before = int(dut.free_handles.value)

    # idle timeout passes for every flow
    bench.set_now(bench.now + bench.cfg["idle_timeout"] + 1)
    await bench.cycles(4)

    # expired on access: data is refused, a SYN recreates
    bench.send(connections[0].data(0, 50))
    bench.send(connections[1].desc(0, "S", seq=0x1234))
    await bench.drain()

    # age probes delete the idle ones and pass over a live one
    bench.set_now(bench.now + 1)
    for connection in connections[2:5]:
        bench.control(L.SOURCE_AGE_PROBE, connection.key)
        await bench.cycles(40)
    await bench.cycles(300)
    bench.control(L.SOURCE_AGE_PROBE, connections[1].key)
    bench.control(L.SOURCE_DRAIN, connections[5].key, direction=1)
    bench.control(L.SOURCE_FRAG, connections[1].key, direction=connections[1].client_dir,
                  seq=0x1235)
    await bench.cycles(300)
    bench.send(connections[2].data(0, 50))
    bench.send(connections[3].desc(0, "S"))
    await bench.drain()

    recreated = bench.model.flow_of(connections[1].key)
    if recreated is not None and recreated.ident.value == ids[connections[1].key]:
        bench.failures.add("recreated flow kept its old flow ID")
    bench.check_all()
    bench.check_reason_stats()
    drains = [op for op in bench.seg_ops if op["op"] == L.SEG_DRAIN_END]
    if len(drains) != 1:
        bench.failures.add(f"{len(drains)} SEG_DRAIN_END operations for one drain report")
    report("expiry_and_age_probe", f"free handles {free_before} -> "
           f"{int(dut.free_handles.value)}, {bench.model.deleted} flows deleted")
    bench.assert_clean("expiry_and_age_probe")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def recreate_after_reset(dut):
    bench = await fresh_bench(dut, 111, handle_count=64)
    rng = bench.rng
    keys = [T.random_key(rng) for _ in range(64)]
    connections = await establish(bench, keys, ports=(0, 1), data=False)
    if int(dut.free_handles.value) != 0:
        bench.failures.add(f"free_handles {int(dut.free_handles.value)} with 64 of 64 in use")

    # no handle left
    extra = T.Connection(T.random_key(rng), rng, ports=(0, 0))
    bench.send(extra.desc(0, "S"))
    await bench.drain()

    # valid rst, a refused packet, then a new connection on the same key
    target = connections[5]
    old = bench.model.flow_of(target.key).ident.value
    await bench.feed([target.data(0, 100), target.desc(0, "AR"), target.data(1, 20)])
    await bench.drain()
    target.isn[0] = rng.getrandbits(32)
    target.sent = [0, 0]
    await bench.feed([target.desc(0, "S"), target.desc(1, "SA"), target.desc(0, "A"),
                      target.data(0, 64)])
    await bench.drain()
    new = bench.model.flow_of(target.key).ident.value
    if new >> L.HANDLE_W != ((old >> L.HANDLE_W) + 1) % 1024:
        bench.failures.add(f"recreated flow ID {new:#x} after {old:#x}, expected the next "
                           "generation")
    bench.check_all()
    bench.check_reason_stats()
    report("recreate_after_reset", f"flow ID {old >> 22}:{old & 0x3FFFFF} became "
           f"{new >> 22}:{new & 0x3FFFFF}")
    bench.assert_clean("recreate_after_reset")


async def watch_storage_races(dut, seen):
    data = dut.u_fcache.u_data
    tags = dut.u_fcache.u_tags
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.rst_n.value) or not int(data.write_a.value):
            continue
        a_set = int(data.write_a_set.value)
        if int(data.write_b.value) and int(data.write_a_way.value) == int(
                data.write_b_way.value) and (a_set ^ int(data.write_b_set.value)) & 1 == 0:
            seen["one_bank"] += 1
        if int(tags.state_write.value) and not int(tags.clearing.value) and int(
                tags.write_set.value) == a_set:
            seen["set_state"] += 1


@cocotb.test(timeout_time=800, timeout_unit="us")
async def storage_same_cycle(dut):
    bench = await fresh_bench(dut, 137)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    seen = {"one_bank": 0, "set_state": 0}
    watcher = cocotb.start_soon(watch_storage_races(dut, seen))

    # sets of one parity share the data banks, so write-backs of one meet installs of another
    sets = rng.sample(range(0, 1 << L.FCACHE_SET_W, 2), 8)
    residents = []
    for index in sets:
        residents += solver.in_set(T.random_key(rng), index, rng, 4)
    connections = await establish(bench, residents, ports=(0, 1))

    # write-backs of lines in use race installs and hits of their own set and bank, so the
    # fills arrive while the data packets still flow
    fillers = []
    for index in sets:
        fillers += solver.in_set(T.random_key(rng), index, rng, 6)
    steps = [[connection.data(0, 40 + step) for step in range(10)] for connection in connections]
    steps += [[T.Connection(key, rng, ports=(1, 1)).desc(0, "S")] for key in fillers]
    await bench.feed(interleave(steps, rng))
    await bench.drain()

    await bench.feed([connection.data(0, 10) for connection in connections])
    await bench.drain()
    await evict_sets(bench, residents, per_set=6)
    checked = check_dram_records(bench, residents)
    watcher.cancel()
    bench.check_all()
    for name, count in seen.items():
        if count == 0:
            bench.failures.add(f"no cycle with the {name} race")
    report("storage_same_cycle", f"{seen['one_bank']} cycles with two writes into one bank, "
           f"{seen['set_state']} write-backs in the cycle their set state was written, "
           f"{checked} table records checked")
    bench.assert_clean("storage_same_cycle")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def owed_gap_on_cut(dut):
    # in-order bytes refused on the other port are skipped while the direction has no array
    bench = await fresh_bench(dut, 151)
    bench.skip_refused = True
    connection = T.Connection(T.random_key(bench.rng), bench.rng, ports=(0, 0))
    await bench.feed(connection.handshake() + [connection.data(0, 200)])
    await bench.drain()

    refused = connection.desc(0, "AP", length=300, port=1)
    connection.sent[0] += 300
    await bench.feed([refused])
    await bench.drain()
    flow = bench.model.flow_of(connection.key)
    side = flow.fields[f"dir{bench.verdict_log[-1].verdict['dir']}"]
    side["next_seq"] = (refused["seq"] + 300) & 0xFFFFFFFF
    side["seg_ptr"] = 1
    flow.remember()

    # the next cut-through carries the gap marker, the one after it does not
    await bench.feed([connection.data(0, 100)])
    await bench.drain()
    marked = bench.verdict_log[-1].seen
    await bench.feed([connection.data(0, 100)])
    await bench.drain()
    plain = bench.verdict_log[-1].seen
    if (marked["action"], marked["gap"], plain["action"], plain["gap"]) != (
            L.ACTION_CUT, 1, L.ACTION_CUT, 0):
        bench.failures.add(f"cuts after the skipped bytes: action {marked['action']} gap "
                           f"{marked['gap']}, then action {plain['action']} gap {plain['gap']}")
    bench.check_all()
    report("owed_gap_on_cut", "300 bytes skipped, gap on the next cut only")
    bench.assert_clean("owed_gap_on_cut")

