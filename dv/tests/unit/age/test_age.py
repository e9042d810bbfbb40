import random
from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/age/age.f", "dv/chk/common_chk.f",
           "dv/chk/age_chk.f", "dv/tests/unit/age/tb.f"]


def test_model_expiry_rule():
    from cro_model import layout as L
    from cro_model.age_model import looks_expired
    from cro_model.tcpst_model import is_expired
    cfg = L.cfg_t.zero()
    cfg.update(idle_timeout=100, half_open_timeout=10, close_timeout=5)
    fields = L.flow_fields_t.zero()
    fields.update(valid=1, last_seen=0xFFFFF0)
    fields["dir0"]["state"] = L.TCP_OPEN

    # the shortest timeout set decides, whatever the class of the copy
    assert not looks_expired(fields, 0xFFFFF0 + 5 - (1 << 24), cfg)
    assert looks_expired(fields, 0xFFFFF0 + 6 - (1 << 24), cfg)
    cfg["close_timeout"] = 0
    assert not looks_expired(fields, 0xFFFFF0 + 10 - (1 << 24), cfg)
    assert looks_expired(fields, 0xFFFFF0 + 11 - (1 << 24), cfg)
    cfg.update(idle_timeout=0, half_open_timeout=0)
    assert not looks_expired(fields, 0x7FFFFF, cfg)
    cfg.update(idle_timeout=100, close_timeout=5)
    fields["valid"] = 0
    assert not looks_expired(fields, 0x7FFFFF, cfg)

    # a cached record seen no earlier than its DRAM copy is asked about whenever it is expired
    rng = random.Random(5)
    states = [L.TCP_NONE, L.TCP_SYN, L.TCP_OPEN, L.TCP_PICKED, L.TCP_CLOSED, L.TCP_RESET]
    for _ in range(2000):
        cfg.update(idle_timeout=rng.choice([0, rng.randrange(1, 1 << 23)]),
                   half_open_timeout=rng.choice([0, rng.randrange(1, 1 << 23)]),
                   close_timeout=rng.choice([0, rng.randrange(1, 1 << 23)]))
        copy = L.flow_fields_t.zero()
        copy.update(valid=1, last_seen=rng.getrandbits(24))
        cached = L.flow_fields_t.zero()
        cached.update(valid=1, last_seen=(copy["last_seen"] + rng.randrange(1 << 22)) & 0xFFFFFF,
                      reset_seen=rng.getrandbits(1))
        for record in (copy, cached):
            record["dir0"]["state"] = rng.choice(states)
            record["dir1"]["state"] = rng.choice(states)
        now = (cached["last_seen"] + rng.randrange(1 << 23)) & 0xFFFFFF
        if is_expired(cached, now, cfg):
            assert looks_expired(copy, now, cfg)


def test_model_tracker():
    from cro_model.age_model import Tracker
    rng = random.Random(3)
    tracker = Tracker()
    for index in range(16):
        tracker.report(index, 0, 10 + index, key=1000 + index)
    tracker.report(99, 1, 10, key=1099)
    assert (99, 1) not in tracker.contents()
    tracker.report(98, 1, 50)
    assert (98, 1) not in tracker.contents()
    tracker.report(99, 1, 11, key=1099)
    assert (99, 1) in tracker.contents() and (0, 0) not in tracker.contents()
    tracker.report(5, 0, 0)
    tracker.report(100, 0, 1, key=1100)
    assert tracker.contents()[(100, 0)] == 1 and (5, 0) not in tracker.contents()
    tracker.report(7, 0, 70)
    assert tracker.contents()[(7, 0)] == 70
    chosen = [tracker.select() for _ in range(16)]
    assert [entry[2] for entry in chosen] == sorted((entry[2] for entry in chosen), reverse=True)
    assert chosen[0] == (7, 0, 70, 1007)
    assert tracker.select() is None
    for _ in range(500):
        tracker.report(rng.randrange(40), rng.getrandbits(1), rng.choice([0, rng.randrange(99)]),
                       key=rng.choice([None, 1]))
        assert len(tracker.contents()) <= 16


def test_age():
    cro_sim.run("age", "tb_cro_age", SOURCES, "age_tb", module_dir=HERE)
