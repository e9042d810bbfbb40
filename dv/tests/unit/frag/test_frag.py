from pathlib import Path

import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/buf/buf.f", "rtl/frag/frag.f",
           "dv/chk/common_chk.f", "dv/chk/buf_chk.f", "dv/chk/frag_chk.f",
           "dv/tests/unit/frag/tb.f"]
TESTS = ["first_cycle_after_reset", "orders_ipv4_ipv6", "drops_and_events", "timeout",
         "timeout_under_traffic", "chain_return", "datagram_9216_in_8_byte_fragments", "full_pool",
         "reset_mid_traffic", "stash_and_full_rows", "small_fragments_latency_40",
         "small_fragments_latency_120"]


def test_frag():
    results = cro_sim.BUILD / "results" / "frag.txt"
    results.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    cro_sim.run("frag", "tb_cro_frag", SOURCES, "frag_tb", testcase=TESTS, module_dir=HERE,
                extra_env={"FRAG_RESULTS": str(results)})


def test_frag_open_4096():
    cro_sim.run("frag_4096", "tb_cro_frag", SOURCES, "frag_tb", testcase=["open_4096"],
                module_dir=HERE)
