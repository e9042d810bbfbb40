from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/emit/emit.f", "dv/chk/common_chk.f",
           "dv/chk/emit_chk.f", "dv/tests/unit/emit/tb.f"]


def test_model_slots():
    from cro_model.emit_model import Packet, slot_address
    assert slot_address(0x1000, 0, 1) == 0x1040
    assert slot_address(0x1000, 5, 0) == 0x1000 + 10 * 64
    packet = Packet(0, 0, 1, 0, 0, bytes(range(130)))
    beats = packet.beats()
    assert [keep for _, keep, _ in beats] == [(1 << 64) - 1, (1 << 64) - 1, 0b11]
    assert [last for _, _, last in beats] == [0, 0, 1]
    assert Packet(1, 0, 1, 0, 0, b"", end_of_stream=True).beats() == [(0, 0, 1)]


def test_emit():
    cro_sim.run("emit", "tb_cro_emit", SOURCES, "emit_tb", module_dir=HERE)


# the mode cases alone, a short run that a fault seen by every case fails quickly
def test_emit_modes():
    cro_sim.run("emit_modes", "tb_cro_emit", SOURCES, "emit_tb", module_dir=HERE,
                testcase=["context_mode", "replay_mode", "mode_change"])
