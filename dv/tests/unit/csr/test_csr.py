from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/csr/csr.f", "dv/chk/common_chk.f",
           "dv/chk/csr_chk.f", "dv/tests/unit/csr/tb.f"]


def test_model_registers():
    from cro_model import layout
    from cro_model.csr_model import REGISTERS, CsrModel, status_t

    assert layout.cfg_t.width == 3914 and status_t.width == 110
    model = CsrModel()
    assert model.read(0x0000) == (0x43520100, True)
    assert model.read(0x001C) == (0, False)
    assert not model.write(0x0040, 21) and model.write(0x0040, 20)
    assert model.write(0x0004, 1) and not model.write(0x0040, 12)
    assert model.read(0x0008) == (0x6, True)
    assert len([r for r in REGISTERS.values() if r.name.startswith("STAT[")]) == 2 * 55


def test_csr():
    cro_sim.run("csr", "tb_cro_csr", SOURCES, "csr_tb", module_dir=HERE)
