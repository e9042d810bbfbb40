from test_top import run_checked

MODULE = "top_mixed_tb"


# longer under CRO_MEASURE=1 (make measure)
def test_mixed_plain():
    run_checked("mixed_plain", module=MODULE)


def test_mixed_fragments():
    run_checked("mixed_fragments", module=MODULE)


def test_wrap_edge_scale_14():
    run_checked("wrap_edge_scale_14", module=MODULE)


# initial state 31337, stimulus seed 90210
def test_mixed_plain_90210():
    run_checked("mixed_plain_90210", module=MODULE, seed=31337)
