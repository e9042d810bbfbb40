from pathlib import Path

import cro_sim
from test_mem import KNOWN_ORDER_FAILURE, SOURCES, run_order_failure

HERE = Path(__file__).parent


def test_mem_status():
    cro_sim.run("mem_status", "tb_cro_mem", SOURCES, "status_tb", module_dir=HERE,
                testcase=["write_stall_under_backpressure", "read_stall_and_reads_in_flight"])


@KNOWN_ORDER_FAILURE
def test_mem_status_random():
    run_order_failure("mem_status_random", "status_tb", "random_traffic_with_errors")
