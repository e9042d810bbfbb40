from test_top import run_checked

MODULE = "top_cover_tb"


def test_wrap_each_scale():
    run_checked("wrap_each_scale", module=MODULE)


def test_root_node_full():
    run_checked("root_node_full", module=MODULE)


def test_reset_idle():
    run_checked("reset_idle", module=MODULE)


def test_segments_left():
    run_checked("segments_left", module=MODULE)
