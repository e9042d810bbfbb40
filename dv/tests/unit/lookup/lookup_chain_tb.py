import cocotb
from cocotb.triggers import RisingEdge

from cro_model import layout as L
import lookup_traffic as T
from lookup_tb import (check_dram_records, chain_keys, establish, evict_sets, fresh_bench, report,
                       two_step_keys, wait_stash)


async def chain_with_deletions(dut, seed, timeout, deleted):
    """A newcomer's chain, with age probes of deleted(keys) once the engine starts its attempt."""
    bench = await fresh_bench(dut, seed)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    keys = chain_keys(solver, rng, rng.sample(range(1 << bench.cfg["bucket_log2"]), 16))
    await establish(bench, keys["full"] + keys["z"] + keys["x"], ports=(0, 1))
    disp = dut.u_flow.u_table.u_disp
    bench.send(T.Connection(keys["new"], rng, ports=(0, 0)).desc(0, "S"))

    start = bench.cycle
    while int(disp.state.value) == 0 and bench.cycle - start < 4000:
        await RisingEdge(dut.clk)
    if bench.cycle - start >= 4000:
        bench.failures.add("the engine did not start an attempt within 4000 cycles of the SYN")

    # The engine starts once the SYN's miss has placed it in the stash, but the SYN is classed,
    # and takes its tick, only when its replay reaches cro_tcpst. The tick moves after its verdict.
    while any(bench.pending) and bench.cycle - start < 4000:
        await RisingEdge(dut.clk)
    bench.set_now(bench.now + bench.cfg[timeout] + 1)
    for key in deleted(keys):
        bench.control(L.SOURCE_AGE_PROBE, key)

    # chains that end without placing the mover
    cut_short = 0
    start = bench.cycle
    while bench.cycle - start < 4000:
        await RisingEdge(dut.clk)
        if int(disp.moves_done.value) and not int(disp.moves_placed.value):
            cut_short += 1
    await bench.drain(settle=40)
    return bench, keys, cut_short


def finish(bench, name, cut_short, stash, deleted=()):
    bench.check_all()
    placed = bench.check_table()
    # the way or stash slot of a deleted flow holds no valid record of it
    for key in deleted:
        if key in placed:
            bench.failures.add(f"deleted key {key:#x} still valid in {placed[key]}")
    report(name, f"{cut_short} chain cut short, stash_used {stash}, {len(placed)} records in DRAM")
    bench.assert_clean(name)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def mover_deleted_in_chain(dut):
    # The newcomer waits in the stash behind a chain, and an age probe deletes it while the
    # engine searches, so the mover's move finds no record and the chain ends there.
    bench, keys, cut_short = await chain_with_deletions(dut, 181, "half_open_timeout",
                                                        lambda keys: [keys["new"]])
    stash = int(dut.stash_used.value)
    if cut_short != 1:
        bench.failures.add(f"{cut_short} chains ended without placing the mover, expected 1")
    if bench.model.flow_of(keys["new"]) is not None:
        bench.failures.add("the newcomer is not deleted in the model")
    if stash != 0:
        bench.failures.add(f"stash_used {stash} after the deletion, expected 0")
    finish(bench, "mover_deleted_in_chain", cut_short, stash, [keys["new"]])


@cocotb.test(timeout_time=600, timeout_unit="us")
async def victim_deleted_in_chain(dut):
    # The flows of z are the only victims with a free way behind them, and age probes delete
    # them while the engine searches, so the chain's first move finds no record and ends.
    bench, keys, cut_short = await chain_with_deletions(dut, 183, "idle_timeout",
                                                        lambda keys: keys["z"])
    stash = await wait_stash(bench, 0, 4000)
    if cut_short < 1:
        bench.failures.add("no chain ended without placing the mover")
    if stash != 0:
        bench.failures.add(f"stash_used {stash} after the next attempt, expected 0")
    finish(bench, "victim_deleted_in_chain", cut_short, stash, keys["z"])


@cocotb.test(timeout_time=800, timeout_unit="us")
async def middle_victim_deleted_in_chain(dut):
    # The records of x and y move only to z and those of z only to w, so the newcomer's chain
    # moves a flow of z to w and then one of x or y into z. Age probes delete every flow of x and
    # y once the chain has taken its first victim, so the move after the first finds no record.
    bench = await fresh_bench(dut, 185)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    x, y, z, w = rng.sample(range(1 << bench.cfg["bucket_log2"]), 4)
    keys = two_step_keys(solver, rng, x, y, z, w)
    await establish(bench, keys["z"], ports=(1, 1))
    await establish(bench, keys["x"] + keys["y"], ports=(0, 0))
    disp = dut.u_flow.u_table.u_disp
    bench.send(T.Connection(keys["mover"], rng, ports=(0, 0)).desc(0, "S"))

    start = bench.cycle
    while (any(bench.pending) or int(disp.depth.value) == 0) and bench.cycle - start < 4000:
        await RisingEdge(dut.clk)
    if bench.cycle - start >= 4000:
        bench.failures.add("the chain took no victim within 4000 cycles of the SYN")
    bench.set_now(bench.now + bench.cfg["idle_timeout"] + 1)
    for key in keys["x"] + keys["y"]:
        bench.control(L.SOURCE_AGE_PROBE, key)

    cut_short = 0
    start = bench.cycle
    while bench.cycle - start < 4000:
        await RisingEdge(dut.clk)
        if int(disp.moves_done.value) and not int(disp.moves_placed.value):
            cut_short += 1
    await bench.drain(settle=40)
    stash = await wait_stash(bench, 0, 4000)

    alive = [key for key in keys["x"] + keys["y"] if bench.model.flow_of(key) is not None]
    if alive:
        bench.failures.add(f"{len(alive)} flows of x and y not deleted in the model")
    if cut_short != 1:
        bench.failures.add(f"{cut_short} chains ended without placing the mover, expected 1")
    if stash != 0:
        bench.failures.add(f"stash_used {stash} after the next attempt, expected 0")
    bench.check_table()
    await evict_sets(bench, keys["z"] + [keys["mover"]], per_set=6)
    check_dram_records(bench, keys["z"] + [keys["mover"]])
    finish(bench, "middle_victim_deleted_in_chain", cut_short, stash, keys["x"] + keys["y"])


@cocotb.test(timeout_time=800, timeout_unit="us")
async def merged_victim_deleted_in_chain(dut):
    # The lines of z are evicted, so while the newcomer's chain searches, an ACK and an age probe
    # of each flow of z miss and merge in one miss entry. Their reads wait for the chain's locks,
    # the chain moves one of them from its DRAM copy, and the replays then delete every flow of z.
    bench = await fresh_bench(dut, 187)
    rng = bench.rng
    solver = T.KeySolver(bench.cfg)
    keys = chain_keys(solver, rng, rng.sample(range(1 << bench.cfg["bucket_log2"]), 16))
    await establish(bench, keys["full"] + keys["x"], ports=(0, 1))
    z_connections = await establish(bench, keys["z"], ports=(1, 1))
    await evict_sets(bench, keys["z"], per_set=6)
    disp = dut.u_flow.u_table.u_disp
    bench.send(T.Connection(keys["new"], rng, ports=(0, 0)).desc(0, "S"))

    start = bench.cycle
    while (any(bench.pending) or int(disp.state.value) == 0) and bench.cycle - start < 4000:
        await RisingEdge(dut.clk)
    if bench.cycle - start >= 4000:
        bench.failures.add("the engine did not start an attempt within 4000 cycles of the SYN")
    bench.set_now(bench.now + bench.cfg["idle_timeout"] + 1)
    for connection in z_connections:
        bench.send(connection.desc(0, "A"))
        bench.control(L.SOURCE_AGE_PROBE, connection.key)

    cut_short = 0
    start = bench.cycle
    while bench.cycle - start < 4000:
        await RisingEdge(dut.clk)
        if int(disp.moves_done.value) and not int(disp.moves_placed.value):
            cut_short += 1
    await bench.drain(settle=40)
    stash = await wait_stash(bench, 0, 4000)

    alive = [key for key in keys["z"] if bench.model.flow_of(key) is not None]
    if alive:
        bench.failures.add(f"{len(alive)} flows of z not deleted in the model")
    if stash != 0:
        bench.failures.add(f"stash_used {stash} after the chain, expected 0")
    await evict_sets(bench, [keys["new"]], per_set=6)
    check_dram_records(bench, [keys["new"]])
    finish(bench, "merged_victim_deleted_in_chain", cut_short, stash, keys["z"])
