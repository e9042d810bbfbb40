from test_top import run_checked

MODULE = "top_buf_tb"


def test_acked_fill_seed_2024():
    run_checked("acked_fill_2024", module=MODULE, seed=2024)


def test_acked_fill_flows_160():
    run_checked("acked_fill_160", module=MODULE, seed=2024)


def test_out_of_window_refusals():
    run_checked("out_of_window_refusals", module=MODULE)
