from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/mem/mem.f", "dv/chk/common_chk.f",
           "dv/chk/mem_chk.f", "dv/tests/unit/mem/tb.f"]


def test_model_mapping():
    from cro_model.mem_model import Arbiter, MemModel, block_of, port_of, write_id
    assert port_of(0x00_0000_0100) == 1 and port_of(0x00_0000_0300) == 0
    assert port_of(0x80_0000_0000) == 1 and port_of(0xFF_FFFF_FF00) == 0
    assert block_of(0x12_3456_78C0) == 0x12345678
    assert write_id(0x00_0000_0000) == 0x80 and write_id(0x00_0000_0100) == 0x80
    assert write_id(0x00_0000_0200) == 0x81 and write_id(0x00_0001_0000) == 0x81
    assert write_id(0x80_0000_0000) == 0x84 and write_id(0x20_0000_0000) == 0x81

    model = MemModel()
    model.write(10, 0x1000, 0xAB, 0x1)
    old = model.read(0x1000, 1)[0]
    assert old & 0xFF == 0xAB
    model.write(12, 0x1000, 0xCD00, 0x2)
    assert model.read_allowed(0x1000, 11, old, (old & ~0xFF00) | 0xCD00)
    assert not model.read_allowed(0x1000, 12, old, (old & ~0xFF00) | 0xCD00)
    assert not model.read_allowed(0x1000, 11, old, old ^ 0x10000)
    assert model.completion_allowed(10, 0x1000, 0xAB, 0x1, old)
    assert not model.completion_allowed(10, 0x1000, 0xAC, 0x1, old)

    arbiter = Arbiter(count=3, age_limit=4)
    grants = [arbiter.grant({0, 1, 2}) for _ in range(12)]
    assert grants[:6] == [0, 0, 0, 0, 1, 2]


def test_mem():
    cro_sim.run("mem", "tb_cro_mem", SOURCES, "mem_tb", module_dir=HERE,
                testcase=["first_cycle_after_reset", "priority_order", "starvation_guard_writes",
                          "starvation_guard_reads", "read_after_write", "throughput"])


def test_mem_random():
    cro_sim.run("mem_random", "tb_cro_mem", SOURCES, "mem_tb", module_dir=HERE,
                testcase=["random_traffic_with_reset"])


def test_mem_stalled_ar():
    cro_sim.run("mem_stalled_ar", "tb_cro_mem", SOURCES, "mem_tb", module_dir=HERE,
                testcase=["granted_read_behind_stalled_ar"])
