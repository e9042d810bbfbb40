from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/seg/store.f", "dv/chk/common_chk.f",
           "dv/chk/seg_store_chk.f", "dv/tests/unit/seg_store/tb.f"]


def test_seg_store():
    cro_sim.run("seg_store", "tb_cro_seg_store", SOURCES, "seg_store_tb", module_dir=HERE)
