import fcntl
import os
import uuid
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

import cro_sim

HERE = Path(__file__).resolve().parent
FILELIST = "rtl/cro_tre.f"
SESSION = os.environ.get("PYTEST_XDIST_TESTRUNUID") or uuid.uuid4().hex
def known(reason):
    # only a failed check counts as the expected failure, a build that breaks does not
    return pytest.mark.xfail(reason=reason, strict=True, raises=AssertionError)


KNOWN_CHECKS = {
    "bypass_reasons": "bypass_reasons_rst_abort",
    "flows_context_mode": "flows_context_mode_rst_abort",
    "expiry_aborts_open_streams": "expiry_aborts_open_streams_abort",
    "aging_sweep": "aging_sweep_abort",
    "line_rate": "line_rate_target",
}


def filelists():
    lists = [FILELIST, "dv/tests/top/tb.f"]
    return [entry for entry in lists if (cro_sim.REPO / entry).exists()]


def build():
    build_dir = cro_sim.BUILD / "sim" / "top"
    build_dir.mkdir(parents=True, exist_ok=True)
    if not (cro_sim.REPO / FILELIST).exists():
        pytest.fail(f"{FILELIST} is missing, the top level cannot be built")
    sources = []
    for filelist in filelists():
        for entry in cro_sim.read_filelist(filelist):
            if entry not in sources:
                sources.append(entry)
    runner = cro_sim.get_runner("verilator")
    # every case shares one build, so builds from parallel workers take turns
    with open(build_dir.parent / "top.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        binary = build_dir / "Vtop"
        newest = max(path.stat().st_mtime for path in sources)
        # no output groups, because one group of two held most of the code and took three
        # minutes to compile alone
        build_args = ["--assert", "--x-assign", "unique", "--x-initial", "unique",
                      "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-DECLFILENAME", "-O2",
                      "-j", "2", "--output-groups", "0"] + cro_sim.coverage_build_args()
        used_args = build_dir / "build_args.txt"
        # relinking under a running simulation of another worker kills it
        if (binary.exists() and binary.stat().st_mtime > newest and used_args.exists()
                and used_args.read_text() == " ".join(build_args)):
            return runner, build_dir
        used_args.unlink(missing_ok=True)
        runner.build(
            sources=sources,
            hdl_toplevel="cro_tre",
            build_dir=build_dir,
            build_args=build_args,
            includes=[cro_sim.REPO / "rtl" / "pkg"],
            timescale=("1ns", "1ps"),
            log_file=build_dir / "build.log",
        )
        used_args.write_text(" ".join(build_args))
    return runner, build_dir


def simulate(case, testcases, seed=None, extra_env=None, module="top_tb"):
    runner, build_dir = build()
    if seed is None:
        seed = int(os.environ.get("CRO_SEED", "12345"))
    test_dir = cro_sim.BUILD / "sim" / f"top_{case}"
    test_dir.mkdir(parents=True, exist_ok=True)
    cro_sim._python_path(HERE)
    results = test_dir / "results.xml"
    if results.exists():
        results.unlink()
    # a failing case ends the run with SystemExit, and its results file tells why
    try:
        runner.test(
            test_module=module,
            hdl_toplevel="cro_tre",
            build_dir=build_dir,
            test_dir=test_dir,
            seed=seed,
            testcase=list(testcases),
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed & 0x7fffffff or 1}"]
            + cro_sim.coverage_plusargs(f"top_{case}"),
            extra_env=dict(extra_env or {}, CRO_BUILD=str(cro_sim.BUILD)),
            results_xml=str(results),
            log_file=test_dir / "test.log",
        )
    except SystemExit:
        pass
    return results


def run_case(case, seed=None, extra_env=None):
    cro_sim.check_results(simulate(case, [case], seed, extra_env))


def run_checked(case, module="top_tb", seed=None):
    """Runs a case and tells a failed check from a case that could not check.

    A failed check, or an assertion of the design stopping the simulation, raises
    AssertionError. Anything else (a model that does not cover the stimulus, a testbench
    error, a crash without results) raises RuntimeError, so a strict xfail does not hide it."""
    results = cro_sim.BUILD / "sim" / f"top_{case}" / "results.xml"
    # results of an earlier run must not stand in for a build that failed
    if results.exists():
        results.unlink()
    # a design assertion stops the simulator with an exit code, and its results file tells why
    try:
        extra_env = None if seed is None else {"CRO_SEED": str(seed)}
        results = simulate(case, [case], seed=seed, extra_env=extra_env, module=module)
    except RuntimeError as failure:
        if not results.exists():
            raise RuntimeError(f"cocotb test {case} left no results: {failure}") from failure
    if not results.exists():
        raise RuntimeError(f"cocotb test {case} left no results")
    found = verdicts(results)
    if case not in found:
        raise RuntimeError(f"cocotb test {case} did not run")
    if found[case] is None:
        return
    kind, message = found[case]
    if kind in ("AssertionError", "SimFailure"):
        raise AssertionError(f"{kind}: {message}")
    raise RuntimeError(f"cocotb test {case} could not check: {kind}: {message}")


def verdicts(results):
    found = {}
    for testcase in ElementTree.parse(results).iter("testcase"):
        failure = testcase.find("failure")
        if failure is None:
            failure = testcase.find("error")
        found[testcase.get("name")] = None if failure is None else (
            failure.get("type", ""), failure.get("message", ""))
    return found


def run_shared(case):
    """Runs a case and its known-issue check in one simulation, once per pytest session.

    Both pytest tests of the pair call this, possibly from different workers, and the second
    one reads the results of the first."""
    test_dir = cro_sim.BUILD / "sim" / f"top_{case}"
    test_dir.mkdir(parents=True, exist_ok=True)
    stamp = test_dir / "session"
    with open(test_dir / "shared.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        results = test_dir / "results.xml"
        if not (stamp.exists() and stamp.read_text() == SESSION and results.exists()):
            if stamp.exists():
                stamp.unlink()
            results = simulate(case, [case, KNOWN_CHECKS[case]])
            stamp.write_text(SESSION)
        return verdicts(results) if results.exists() else {}


def expect_pass(case):
    found = run_shared(case)
    if case not in found:
        raise AssertionError(f"cocotb test {case} did not run")
    if found[case] is not None:
        raise AssertionError(f"cocotb test {case} failed: {found[case][1]}")


def expect_known_failure(case):
    # only a check that ran and failed is the known failure, anything else fails the test
    name = KNOWN_CHECKS[case]
    found = run_shared(case)
    if name not in found:
        raise RuntimeError(f"cocotb test {name} did not run")
    if found[name] is not None:
        kind, message = found[name]
        if kind != "AssertionError" or "did not run" in message:
            raise RuntimeError(f"cocotb test {name} could not check: {message}")
        raise AssertionError(message)


def test_registers_and_bring_up():
    run_case("registers_and_bring_up")


def test_bypass_reasons():
    expect_pass("bypass_reasons")


def test_bypass_reasons_rst_abort():
    expect_known_failure("bypass_reasons")


def test_flows_context_mode():
    expect_pass("flows_context_mode")


def test_flows_context_mode_rst_abort():
    expect_known_failure("flows_context_mode")


def test_replay_mode_and_mode_change():
    run_case("replay_mode_and_mode_change")


def test_midstream_pickup():
    run_case("midstream_pickup")


def test_lanes_and_other_port():
    run_case("lanes_and_other_port")


def test_reset_in_traffic():
    run_case("reset_in_traffic")


def test_lazy_expiry():
    run_case("lazy_expiry")


def test_expiry_aborts_open_streams():
    expect_pass("expiry_aborts_open_streams")


def test_expiry_aborts_open_streams_abort():
    expect_known_failure("expiry_aborts_open_streams")


def test_fin_without_payload():
    run_case("fin_without_payload")


def test_line_rate():
    expect_pass("line_rate")


def test_line_rate_target():
    name = KNOWN_CHECKS["line_rate"]
    found = run_shared("line_rate")
    if name not in found:
        raise AssertionError(f"cocotb test {name} did not run")
    if found[name] is not None:
        raise AssertionError(f"line rate missed: {found[name][1]}")


def test_latency():
    run_case("latency")


def test_out_of_order_delivery():
    run_checked("out_of_order_delivery")


def test_other_port_delivery():
    run_checked("other_port_delivery")


def test_free_gauges():
    run_case("free_gauges")


def test_fragment_delivery():
    run_case("fragment_delivery")


def test_aging_sweep():
    expect_pass("aging_sweep")


def test_aging_sweep_abort():
    expect_known_failure("aging_sweep")


def test_pressure_flush():
    run_case("pressure_flush")


# out-of-order path

@pytest.mark.parametrize("percent", (5, 10))
def test_reorder(percent):
    run_checked(f"reorder_{percent}")


def test_fill_cases():
    run_checked("fill_cases")


def test_merge_racing_drain():
    run_checked("merge_racing_drain")


def test_retransmission_differs():
    run_checked("retransmission_differs")


def test_retransmission_differs_deep():
    run_checked("retransmission_differs_deep")


def test_rst_with_eight_segments():
    run_checked("rst_with_eight_segments")


def test_wrap_hole_scale_14():
    run_checked("wrap_hole_scale_14")


def test_fill_steps_aside():
    run_checked("fill_steps_aside")


def test_overlap_waits_for_store():
    run_checked("overlap_waits_for_store")


def test_scattered_pool_single_connection():
    run_checked("scattered_pool_single_connection")


def test_latency_during_drains():
    run_checked("latency_during_drains")


# shorter than the measured run of make measure (CRO_MEASURE=1)
@pytest.mark.parametrize("percent", (5, 10))
def test_line_rate_out_of_order(percent):
    run_checked(f"line_rate_ooo{percent}")


def test_block_fill():
    run_checked("block_fill")


# drain-done reports once waited behind deletions in dispatch, which left these directions undrained
def test_block_fill_seed_2024():
    run_checked("block_fill_2024", seed=2024)


def test_quota_and_pool():
    run_checked("quota_and_pool")


def test_recreate_with_buffered_data():
    run_checked("recreate_with_buffered_data")


def test_owed_gap():
    run_checked("owed_gap")


# stream ends and connection rules

def test_fin_after_drain_closes():
    run_checked("fin_after_drain_closes")


def test_fin_after_drain_expires():
    run_checked("fin_after_drain_expires")


def test_payload_beyond_reached_fin():
    run_checked("payload_beyond_reached_fin")


def test_payload_beyond_held_fin():
    run_checked("payload_beyond_held_fin")


@pytest.mark.parametrize("case", ("payload", "fin_only", "across", "cut", "inside", "between",
                                  "fin"))
def test_fin_below_held(case):
    run_checked(f"fin_below_held_{case}")


@pytest.mark.parametrize("way", ("cut", "other_lane", "refused", "quota", "datagram"))
def test_held_fin_reached(way):
    run_checked(f"held_fin_reached_{way}")


def test_syn_window_unscaled():
    run_checked("syn_window_unscaled")


def test_simultaneous_open_options():
    run_checked("simultaneous_open_options")


def test_syn_data_established():
    run_checked("syn_data_established")


# flow table, stash and pool limits

def test_new_flow_beside_full_buckets():
    run_checked("new_flow_beside_full_buckets")


def test_backpressure_while_paused():
    run_checked("backpressure_while_paused")


def test_stash_slot_of_deleted_flow():
    run_checked("stash_slot_of_deleted_flow")


def test_largest_pool():
    run_checked("largest_pool")


# a draining head segment extended past the 961 blocks of its root
def test_drain_root_other_port():
    run_checked("drain_root_other_port")


def test_drain_root_own_port():
    run_checked("drain_root_own_port")


def test_largest_sizes():
    run_checked("largest_sizes")
