from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/mem/mem.f", "dv/chk/common_chk.f",
           "dv/chk/mem_chk.f", "dv/tests/unit/mem/tb.f"]


def test_mem_status():
    cro_sim.run("mem_status", "tb_cro_mem", SOURCES, "status_tb", module_dir=HERE)
