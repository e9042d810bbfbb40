from test_top import known, run_checked
from test_top_age import expect

MODULE = "top_stall_tb"


def test_stall_nine_segments():
    run_checked("stall_nine_segments", module=MODULE)


def test_stall_random_1():
    expect("stall_random_1", "stall_random_1_queued", "stall_random_1", MODULE)


@known("EVENT_QUOTA_FLUSH of flow 0x11 dir 0 carries 486 blocks, the model gives 483")
def test_stall_random_1_queued():
    expect("stall_random_1", "stall_random_1_queued", "stall_random_1_queued", MODULE)


def test_stall_random_2():
    expect("stall_random_2", "stall_random_2_queued", "stall_random_2", MODULE)


def test_stall_random_2_queued():
    expect("stall_random_2", "stall_random_2_queued", "stall_random_2_queued", MODULE)
