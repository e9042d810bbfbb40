from test_top import known, run_checked

MODULE = "top_stall_tb"


def test_stall_nine_segments():
    run_checked("stall_nine_segments", module=MODULE)


def test_stall_random_1():
    run_checked("stall_random_1", module=MODULE)


@known("EVENT_QUOTA_FLUSH of flow 0x24 dir 0 carries 511 blocks, the model gives 497")
def test_stall_random_2():
    run_checked("stall_random_2", module=MODULE)
