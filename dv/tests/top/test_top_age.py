import fcntl

import cro_sim
from test_top import SESSION, run_checked, simulate, verdicts

MODULE = "top_age_tb"


def run_pair(case, check, module=MODULE):
    """Runs a case and its known-issue check in one simulation, once per pytest session."""
    test_dir = cro_sim.BUILD / "sim" / f"top_{case}"
    test_dir.mkdir(parents=True, exist_ok=True)
    stamp = test_dir / "session"
    with open(test_dir / "shared.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        results = test_dir / "results.xml"
        if not (stamp.exists() and stamp.read_text() == SESSION and results.exists()):
            if stamp.exists():
                stamp.unlink()
            if results.exists():
                results.unlink()
            checks = [check] if isinstance(check, str) else list(check)
            try:
                results = simulate(case, [case] + checks, module=module)
            except RuntimeError:
                # a design assertion ends the run, and the results file tells why
                pass
            stamp.write_text(SESSION)
        return verdicts(results) if results.exists() else {}


def expect(case, check, name, module=MODULE):
    found = run_pair(case, check, module)
    if name not in found:
        raise RuntimeError(f"cocotb test {name} did not run")
    if found[name] is None:
        return
    kind, message = found[name]
    if kind in ("AssertionError", "SimFailure") and "did not run" not in message:
        raise AssertionError(f"{kind}: {message}")
    raise RuntimeError(f"cocotb test {name} could not check: {kind}: {message}")


def test_age_sweep_idle():
    expect("age_sweep_idle", "age_sweep_idle_abort", "age_sweep_idle")


def test_age_sweep_idle_abort():
    expect("age_sweep_idle", "age_sweep_idle_abort", "age_sweep_idle_abort")


def test_age_syn_flood():
    run_checked("age_syn_flood", module=MODULE)


def test_age_close_timeout():
    run_checked("age_close_timeout", module=MODULE)


def test_age_probe_race():
    expect("age_probe_race", "age_probe_race_abort", "age_probe_race")


def test_age_probe_race_abort():
    expect("age_probe_race", "age_probe_race_abort", "age_probe_race_abort")


def test_age_pressure_largest():
    run_checked("age_pressure_largest", module=MODULE)


def test_age_pressure_arrays():
    run_checked("age_pressure_arrays", module=MODULE)


def test_age_flush_stale():
    run_checked("age_flush_stale", module=MODULE)


def test_age_eviction_race():
    expect("age_eviction_race", "age_eviction_race_abort", "age_eviction_race")


def test_age_eviction_race_abort():
    expect("age_eviction_race", "age_eviction_race_abort", "age_eviction_race_abort")


def test_age_abort_beats():
    expect("age_abort_beats", "age_abort_beats_abort", "age_abort_beats")


def test_age_abort_beats_abort():
    expect("age_abort_beats", "age_abort_beats_abort", "age_abort_beats_abort")


def test_age_deleted_ways():
    run_checked("age_deleted_ways", module=MODULE)


def test_age_deleted_ways_three_buckets():
    run_checked("age_deleted_ways_three_buckets", module=MODULE)


def test_age_refused_after_fin():
    run_checked("age_refused_after_fin", module=MODULE)


def test_age_refused_after_fin_lane():
    run_checked("age_refused_after_fin_lane", module=MODULE)


def test_age_old_after_quota_flush():
    run_checked("age_old_after_quota_flush", module=MODULE)


def test_age_fin_below_held_fin():
    run_checked("age_fin_below_held_fin", module=MODULE)
