import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/tcpst/tcpst.f", "dv/chk/common_chk.f",
           "dv/chk/tcpst_chk.f", "dv/tests/unit/tcpst/tb.f"]


def cases():
    import sys
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))
    import tcpst_cases
    return tcpst_cases


@pytest.mark.parametrize("name", [scenario.__name__ for scenario in cases().SCENARIOS])
def test_model_scenario(name):
    scenario = getattr(cases(), name)
    stream = scenario()
    assert stream.steps


def test_model_random_stream():
    stream = cases().random_stream(3000, seed=5)
    ambiguous = sum(1 for step in stream.steps if step.expected.ambiguous)
    assert ambiguous < len(stream.steps) // 10
    quiet_fins, other_binds = cases().lane_rule_counts(stream)
    assert quiet_fins > 0 and other_binds > 0


def test_tcpst():
    cro_sim.run("tcpst", "tb_cro_tcpst", SOURCES, "tcpst_tb", module_dir=HERE,
                testcase=["directed_scenarios", "reset_in_traffic"])


def test_tcpst_random():
    cro_sim.run("tcpst_random", "tb_cro_tcpst", SOURCES, "tcpst_tb", module_dir=HERE,
                testcase=["random_stream"])


# the same stream with its datagrams on expired flows that hold segments checked as well
@pytest.mark.xfail(strict=True, raises=AssertionError,
                   reason="rule 5: a datagram that deletes and recreates a flow holding segments "
                          "is not yet stored")
def test_tcpst_random_strict():
    # its own build folder, so that under xdist it never shares results.xml with another test
    results = cro_sim.BUILD / "sim" / "tcpst_random_strict" / "results.xml"
    if results.exists():
        results.unlink()
    try:
        cro_sim.run("tcpst_random_strict", "tb_cro_tcpst", SOURCES, "tcpst_tb",
                    module_dir=HERE, testcase=["random_stream_strict"])
    except SystemExit as failure:
        # the runner exits on a failed cocotb test, and only a failed check may count as the
        # expected failure
        if not results.exists():
            raise RuntimeError("random_stream_strict left no results") from failure
        for case in ElementTree.parse(results).iter("testcase"):
            found = case.find("failure")
            if found is None:
                found = case.find("error")
            if found is not None and found.get("type", "") == "AssertionError":
                raise AssertionError(found.get("message", "")) from failure
        raise RuntimeError("random_stream_strict failed without a failed check") from failure
