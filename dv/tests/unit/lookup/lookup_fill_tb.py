import math

import cocotb
from cocotb.triggers import RisingEdge

from cro_model import layout as L
from cro_model.lookup_model import BUCKET_WAYS
from lookup_bench import LookupBench
import lookup_traffic as T

FILL_LOAD = 0.954
STASH_PACE = 16
CHUNK = 32


def report(name, text):
    cocotb.log.info(f"{name}: {text}")


async def paced(bench, timeout=200000, strict=True):
    """Wait until the background re-insertion has brought the stash down to STASH_PACE."""
    start = bench.cycle
    while int(bench.dut.stash_used.value) > STASH_PACE:
        await bench.cycles(32)
        if bench.cycle - start > timeout:
            if not strict:
                break
            bench.failures.add(f"cycle {bench.cycle}: stash stays at "
                               f"{int(bench.dut.stash_used.value)} for {timeout} cycles")
            raise AssertionError("\n  ".join(bench.failures))
    return bench.cycle - start


async def create(bench, keys, port_of, strict=True):
    connections = []
    for first in range(0, len(keys), CHUNK):
        await paced(bench, timeout=200000 if strict else 20000, strict=strict)
        steps = []
        for index in range(first, min(first + CHUNK, len(keys))):
            port = port_of(index)
            connection = T.Connection(keys[index], bench.rng, ports=(port, port))
            connections.append(connection)
            steps.append(connection.desc(0, "S"))
        await bench.feed(steps)
        # the stash is checked only once the chunk's creations are decided
        await bench.drain(settle=0, timeout=200000)
    await bench.drain(settle=50, timeout=200000)
    return connections


async def watch_stash(bench):
    while True:
        await RisingEdge(bench.dut.clk)
        bench.stash_peak = max(bench.stash_peak, int(bench.dut.stash_used.value))


async def fill(dut, seed, bucket_log2):
    cfg = T.make_cfg(seed, bucket_log2=bucket_log2, handle_count=1 << 16)
    bench = LookupBench(dut, cfg, seed, latency=40, jitter=8)
    await bench.start()
    await bench.reset()
    await bench.bring_up(timeout=200000)
    bench.stash_peak = 0
    cocotb.start_soon(watch_stash(bench))
    rng = bench.rng
    slots = BUCKET_WAYS << bucket_log2
    target = math.ceil(FILL_LOAD * slots)
    name = f"table_fill 2^{bucket_log2} buckets"

    keys = list({T.random_key(rng) for _ in range(target + slots // 8)})
    rng.shuffle(keys)
    start = bench.cycle
    connections = await create(bench, keys[:target], lambda index: index & 1)
    fill_cycles = bench.cycle - start
    refused = sum(1 for outcome in bench.verdict_log
                  if outcome.seen["reason"] == L.REASON_TABLE_FULL)
    if refused:
        bench.failures.add(f"{name}: {refused} of {target} SYNs refused")
    if len(bench.model.flows) != target:
        bench.failures.add(f"{name}: model holds {len(bench.model.flows)} flows, not {target}")
    await paced(bench)

    # every flow is found by its answer
    found_from = len(bench.verdict_log)
    await bench.feed([connection.desc(1, "SA") for connection in connections])
    await bench.drain(settle=300, timeout=200000)
    answered = bench.verdict_log[found_from:]
    lost = [outcome for outcome in answered if outcome.lookup != L.LOOKUP_FOUND]
    if len(answered) != target or lost:
        bench.failures.add(f"{name}: {len(answered)} answers, {len(lost)} not found")
    stash = int(dut.stash_used.value)
    placed = bench.check_table()
    bench.check_all()
    bench.assert_clean(name)

    # past the target, without the model, up to the first refusal
    bench.unchecked = True
    created = target
    first_refusal = None
    extra = keys[target:]
    for first in range(0, len(extra), CHUNK):
        await create(bench, extra[first:first + CHUNK], lambda index: index & 1, strict=False)
        reasons = bench.unchecked_reasons
        if L.REASON_TABLE_FULL in reasons:
            first_refusal = created + reasons.index(L.REASON_TABLE_FULL)
            break
        created += len(reasons)
        bench.unchecked_reasons = []
    if first_refusal is None:
        refusal_text = f"no refusal up to {created} flows ({created / slots:.3f})"
    else:
        refusal_text = (f"first refusal with {first_refusal} flows held "
                        f"(load {first_refusal / slots:.3f})")
    report(name, f"{target} flows ({target / slots:.3f} of {slots} slots) created in "
           f"{fill_cycles} cycles with no refusal, all found again, {len(placed)} in the "
           f"table and {stash} in the stash, stash peak {bench.stash_peak}; {refusal_text}")
    return first_refusal


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def table_fill_1k(dut):
    await fill(dut, 301, 10)


@cocotb.test(timeout_time=80000, timeout_unit="us")
async def table_fill_4k(dut):
    await fill(dut, 303, 12)
