from pathlib import Path

import pytest

import cro_sim
from cro_model.buf_model import (RESERVE_NODES_EMPTY, RESERVE_OK, RESERVE_POOL_EMPTY,
                                 RESERVE_QUOTA, OwnershipError, PoolModel, Request)

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/buf/buf.f", "dv/chk/common_chk.f",
           "dv/chk/buf_chk.f", "dv/tests/unit/buf/tb.f"]
TESTS = ["first_cycle_and_bump", "exhaust_and_recover", "quota_refusals", "random_traffic",
         "sustained_rate", "alternating_without_thrash", "pressure_hysteresis",
         "pressure_gauges", "reset_mid_traffic"]
SMALL_TESTS = ["first_cycle_and_bump", "exhaust_and_recover", "quota_refusals",
               "random_traffic", "pressure_gauges", "reset_mid_traffic"]

# the configuration of the block ownership proof: 16 blocks, nodes and arrays
SMALL = {
    "BLOCK_W": 4,
    "NODE_W": 4,
    "ARRAY_W": 4,
    "BLOCK_CACHE": 64,
    "BLOCK_REFILL": 16,
    "BLOCK_SPILL": 48,
    "SMALL_CACHE": 64,
    "SMALL_REFILL": 16,
    "SMALL_SPILL": 48,
    "STAGE_BLOCKS": 8,
    "STAGE_NODES": 4,
    "STAGE_ARRAYS": 2,
}


def test_model_decisions():
    model = PoolModel(blocks=10, nodes=4, arrays=2, quota=10, low=2, high=5)
    model.capture(0, Request(blocks=9, quota=True, dir_blocks=0))
    model.answer(0, RESERVE_OK, cycle=0)
    model.capture(1, Request(blocks=2, nodes=5, quota=True, dir_blocks=9))
    assert model.allowed(1, model.pending[1][0], cycle=1) == {RESERVE_QUOTA}
    model.answer(1, RESERVE_QUOTA, cycle=1)
    model.capture(1, Request(blocks=2, nodes=5))
    assert model.allowed(1, model.pending[1][0], cycle=2) == {RESERVE_POOL_EMPTY}
    model.answer(1, RESERVE_POOL_EMPTY, cycle=2)
    model.capture(1, Request(blocks=1, nodes=5))
    model.answer(1, RESERVE_NODES_EMPTY, cycle=3)
    assert [event.detail for event in model.events] == [0, 1]
    for number in range(9):
        model.pop(0, "block", number)

    # a young free may or may not count yet
    model.free("block", 3, cycle=10)
    model.capture(0, Request(blocks=2))
    assert model.allowed(0, model.pending[0][0], cycle=11) == {RESERVE_OK, RESERVE_POOL_EMPTY}
    assert model.allowed(0, model.pending[0][0], cycle=100) == {RESERVE_OK}


def test_model_ownership():
    model = PoolModel(blocks=4, nodes=4, arrays=2, quota=8, low=1, high=2)
    model.capture(0, Request(blocks=2))
    model.answer(0, RESERVE_OK, cycle=0)
    model.pop(0, "block", 0)
    with pytest.raises(OwnershipError, match="never handed out"):
        model.free("block", 1, cycle=1)
    model.free("block", 0, cycle=1)
    with pytest.raises(OwnershipError, match="freed twice"):
        model.free("block", 0, cycle=2)
    model.pop(0, "block", 1)
    with pytest.raises(AssertionError, match="beyond its reservation"):
        model.pop(0, "block", 2)
    model.capture(0, Request(blocks=1))
    model.answer(0, RESERVE_OK, cycle=3)
    with pytest.raises(OwnershipError, match="while still held"):
        model.pop(0, "block", 1)


def test_buf():
    results = cro_sim.BUILD / "results" / "buf.txt"
    results.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    cro_sim.run("buf", "tb_cro_buf", SOURCES, "buf_tb", testcase=TESTS, module_dir=HERE,
                extra_env={"BUF_RESULTS": str(results)})


def test_buf_small():
    cro_sim.run("buf_small", "tb_cro_buf", SOURCES, "buf_tb", parameters=SMALL,
                testcase=SMALL_TESTS, module_dir=HERE)
