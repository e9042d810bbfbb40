from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/buf/buf.f", "rtl/seg/ctrl.f",
           "dv/chk/common_chk.f", "dv/chk/buf_chk.f", "dv/chk/seg_chk.f",
           "dv/tests/unit/seg/tb.f"]


def test_seg():
    cro_sim.run("seg", "tb_cro_seg", SOURCES, "seg_tb", module_dir=HERE)


def test_seg_spill():
    # a ready list of four, so that drains spill to the segment arrays in dram
    cro_sim.run("seg_spill", "tb_cro_seg", SOURCES, "seg_spill_tb", module_dir=HERE,
                parameters={"READY_DEPTH": 4, "LINES": 4})
