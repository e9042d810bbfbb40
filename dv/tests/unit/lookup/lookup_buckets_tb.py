import cocotb

from cro_model.lookup_model import key_value
from lookup_bench import LookupBench
import lookup_traffic as T


@cocotb.test(timeout_time=600, timeout_unit="us")
async def new_flow_beside_full_buckets(dut):
    # twelve flows fill buckets x, y and z, and every key's two buckets are two of them
    cfg = T.make_cfg(201)
    bench = LookupBench(dut, cfg, 201, latency=120)
    await bench.start()
    await bench.reset()
    await bench.bring_up()
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    x, y, z = rng.sample(range(1 << bench.cfg["bucket_log2"]), 3)
    pairs = [(x, y, 4), (y, z, 4), (z, x, 4), (x, y, 1), (x, z, 1)]
    keys = []
    for bucket1, bucket2, count in pairs:
        keys += solver.with_buckets(T.random_key(rng), bucket1, bucket2, rng, count=count)

    # one SYN at a time, each after the verdict of the one before
    table = bench.model.table
    for number, key in enumerate(keys):
        bench.send(T.Connection(key, rng, ports=(0, 0)).desc(0, "S"))
        await bench.drain(settle=50, timeout=10000)
        home = table.home.get(key_value(key))
        wanted = ("stash",) if number >= 12 else ("bucket", bench.model.hasher(key)[0])
        if home != wanted:
            bench.failures.add(f"flow {number}: the model places it in {home}, the case needs "
                               f"{wanted}")

    stash = int(dut.stash_used.value)
    if stash != table.stash_used():
        bench.failures.add(f"stash_used {stash}, the model holds {table.stash_used()} records "
                           f"in the stash")
    bench.check_all()
    cocotb.log.info(f"new_flow_beside_full_buckets: buckets {x}, {y} and {z}, stash_used {stash}")
    bench.assert_clean("new_flow_beside_full_buckets")
