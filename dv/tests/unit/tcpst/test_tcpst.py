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
    cro_sim.run_known_failure("tcpst_random_strict", "tb_cro_tcpst", SOURCES, "tcpst_tb",
                              module_dir=HERE, testcase=["random_stream_strict"])
