from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/parse/parse.f", "dv/chk/common_chk.f",
           "dv/chk/parse_chk.f", "dv/tests/unit/parse/tb.f"]


def test_parse_enable():
    cro_sim.run("parse_enable", "tb_cro_parse", SOURCES, "enable_tb", module_dir=HERE)
