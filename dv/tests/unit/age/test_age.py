import random
from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/age/age.f", "dv/chk/common_chk.f",
           "dv/chk/age_chk.f", "dv/tests/unit/age/tb.f"]


def test_model_expiry_rule():
    from cro_model import layout as L
    from cro_model.age_model import looks_expired
    cfg = L.cfg_t.zero()
    cfg.update(idle_timeout=100, half_open_timeout=10, close_timeout=5)
    fields = L.flow_fields_t.zero()
    fields.update(valid=1, last_seen=0xFFFFF0)
    fields["dir0"]["state"] = L.TCP_OPEN
    assert not looks_expired(fields, 0xFFFFF0 + 100 - (1 << 24), cfg)
    assert looks_expired(fields, 0xFFFFF0 + 101 - (1 << 24), cfg)
    fields["dir0"]["state"] = L.TCP_SYN
    assert looks_expired(fields, 0x5, cfg)
    fields["reset_seen"] = 1
    assert not looks_expired(fields, 0xFFFFF5, cfg) and looks_expired(fields, 0xFFFFF6, cfg)
    cfg["close_timeout"] = 0
    assert not looks_expired(fields, 0x7FFFFF, cfg)
    fields["valid"] = 0
    cfg["close_timeout"] = 5
    assert not looks_expired(fields, 0x7FFFFF, cfg)


def test_model_tracker():
    from cro_model.age_model import Tracker
    rng = random.Random(3)
    tracker = Tracker()
    for index in range(16):
        tracker.report(index, 0, 10 + index)
    tracker.report(99, 1, 10)
    assert (99, 1) not in tracker.contents()
    tracker.report(99, 1, 11)
    assert (99, 1) in tracker.contents() and (0, 0) not in tracker.contents()
    tracker.report(5, 0, 0)
    tracker.report(100, 0, 1)
    assert tracker.contents()[(100, 0)] == 1 and (5, 0) not in tracker.contents()
    chosen = [tracker.select() for _ in range(16)]
    assert [entry[2] for entry in chosen] == sorted((entry[2] for entry in chosen), reverse=True)
    assert tracker.select() is None
    for _ in range(500):
        tracker.report(rng.randrange(40), rng.getrandbits(1), rng.choice([0, rng.randrange(99)]))
        assert len(tracker.contents()) <= 16


def test_age():
    cro_sim.run("age", "tb_cro_age", SOURCES, "age_tb", module_dir=HERE)
