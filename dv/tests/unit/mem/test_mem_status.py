from pathlib import Path

import cro_sim
from test_mem import SOURCES

HERE = Path(__file__).parent


def test_mem_status():
    cro_sim.run("mem_status", "tb_cro_mem", SOURCES, "status_tb", module_dir=HERE,
                testcase=["write_stall_under_backpressure", "read_stall_and_reads_in_flight"])


def test_mem_status_random():
    cro_sim.run("mem_status_random", "tb_cro_mem", SOURCES, "status_tb", module_dir=HERE,
                testcase=["random_traffic_with_errors"])
