import cocotb
from cocotb.triggers import RisingEdge

from cro_model import layout as L
import lookup_traffic as T
from lookup_tb import chain_keys, establish, fresh_bench, report, wait_stash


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


def finish(bench, name, cut_short, stash):
    bench.check_all()
    placed = bench.check_table()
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
    finish(bench, "mover_deleted_in_chain", cut_short, stash)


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
    finish(bench, "victim_deleted_in_chain", cut_short, stash)
