from pathlib import Path

import pytest

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "dv/chk/common_chk.f"]


def run(name, top, module, parameters, testcase=None):
    cro_sim.run(name, top, SOURCES, module, parameters=parameters, testcase=testcase,
                module_dir=HERE)


@pytest.mark.parametrize(
    "width,depth",
    [(8, 2), (16, 5), (64, 128), (72, 100)],
)
def test_fifo(width, depth):
    run(f"common_fifo_w{width}_d{depth}", "cro_fifo", "fifo_tb", {"WIDTH": width, "DEPTH": depth})


@pytest.mark.parametrize("width,depth", [(8, 2), (72, 100)])
def test_fifo_direct(width, depth):
    run(f"common_fifo_direct_w{width}_d{depth}", "cro_fifo_direct", "fifo_tb",
        {"WIDTH": width, "DEPTH": depth})


@pytest.mark.parametrize("width", [24])
def test_skid(width):
    run(f"common_skid_w{width}", "cro_skid", "skid_tb", {"WIDTH": width})


@pytest.mark.parametrize("count", [1, 5])
def test_arb_rr(count):
    run(f"common_arb_rr_n{count}", "cro_arb_rr", "arb_tb", {"N": count},
        ["round_robin_random", "round_robin_fairness"])


@pytest.mark.parametrize("count", [6])
def test_arb_pri(count):
    run(f"common_arb_pri_n{count}", "cro_arb_pri", "arb_tb", {"N": count}, ["fixed_priority"])


@pytest.mark.parametrize("width,depth", [(72, 100)])
def test_ram_1rw(width, depth):
    run(f"common_ram_1rw_w{width}_d{depth}", "cro_ram_1rw", "ram_tb",
        {"WIDTH": width, "DEPTH": depth}, ["one_port_against_dict"])


@pytest.mark.parametrize("width,depth,ahead", [(72, 100, 0), (72, 100, 1)])
def test_ram_1r1w(width, depth, ahead):
    run(f"common_ram_1r1w_w{width}_d{depth}_a{ahead}", "cro_ram_1r1w", "ram_tb",
        {"WIDTH": width, "DEPTH": depth, "WRITE_AHEAD": ahead}, ["two_port_against_dict"])


# the synthesis mapping onto the PDK macros, run on the macro simulation models
MACRO_SOURCES = SOURCES + ["rtl/common/macros.f", "dv/tb/macros/macros.f"]


@pytest.mark.parametrize("width,depth", [(72, 100)])
def test_ram_1rw_macro(width, depth):
    cro_sim.run(f"common_ram_1rw_macro_w{width}_d{depth}", "cro_ram_1rw", MACRO_SOURCES, "ram_tb",
                parameters={"WIDTH": width, "DEPTH": depth}, defines={"CRO_RAM_MACROS": 1},
                testcase=["one_port_against_dict"], module_dir=HERE)


# 72 x 100 splits across columns, 40 x 300 across rows and 29 x 2048 folds two words into a
# row, which with the write ahead gives each macro its own lane decode
@pytest.mark.parametrize("width,depth,ahead", [(72, 100, 0), (40, 300, 0), (29, 2048, 0),
                                               (29, 2048, 1)])
def test_ram_1r1w_macro(width, depth, ahead):
    cro_sim.run(f"common_ram_1r1w_macro_w{width}_d{depth}_a{ahead}", "cro_ram_1r1w",
                MACRO_SOURCES, "ram_tb",
                parameters={"WIDTH": width, "DEPTH": depth, "WRITE_AHEAD": ahead},
                defines={"CRO_RAM_MACROS": 1}, testcase=["two_port_against_dict"], module_dir=HERE)


@pytest.mark.parametrize("stages", [2])
def test_rst_sync(stages):
    run(f"common_rst_sync_s{stages}", "cro_rst_sync", "rst_sync_tb", {"STAGES": stages})


FREE_STACK_SOURCES = SOURCES + ["dv/tests/unit/common/tb_free_stack.f"]
FREE_STACK_TESTS = ["bump_then_exhaust", "sequential_frees_come_back_consecutive",
                    "random_traffic_with_spills", "churn_around_the_thresholds",
                    "init_with_spill_pending", "init_with_reads_in_flight", "reset_mid_traffic"]


# a count of None takes the whole number space, and PTR_W 32 holds flow ids
@pytest.mark.parametrize(
    "ptr_w,cache_depth,refill_low,spill_high,count,tests",
    [
        (8, 64, 16, 48, None, FREE_STACK_TESTS),
        (12, 512, 192, 384, None, ["bump_then_exhaust", "sustained_rate"]),
        (32, 64, 16, 48, 300, FREE_STACK_TESTS + ["generation_wraps"]),
        (32, 512, 192, 384, 4096, ["bump_then_exhaust", "sustained_rate"]),
    ],
)
def test_free_stack(ptr_w, cache_depth, refill_low, spill_high, count, tests):
    parameters = {
        "PTR_W": ptr_w,
        "CACHE_DEPTH": cache_depth,
        "REFILL_LOW": refill_low,
        "SPILL_HIGH": spill_high,
        "TAG_BASE": 5,
    }
    name = f"common_free_stack_p{ptr_w}_c{cache_depth}"
    env = {}
    if count is not None:
        name += f"_n{count}"
        env["FREE_STACK_COUNT"] = str(count)
    cro_sim.run(name, "tb_cro_free_stack", FREE_STACK_SOURCES, "free_stack_tb",
                parameters=parameters, testcase=tests, extra_env=env, module_dir=HERE)
