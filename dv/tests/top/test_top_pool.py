from test_top import run_checked
from test_top_age import expect

MODULE = "top_pool_tb"
RESET_CHECKS = ("pool_reset_abort", "pool_reset_gate", "pool_reset_stale")


def test_pool_race():
    expect("pool_race", "pool_race_flush", "pool_race", MODULE)


def test_pool_race_flush():
    expect("pool_race", "pool_race_flush", "pool_race_flush", MODULE)


def test_pool_arrays():
    expect("pool_arrays", "pool_arrays_flush", "pool_arrays", MODULE)


def test_pool_arrays_flush():
    expect("pool_arrays", "pool_arrays_flush", "pool_arrays_flush", MODULE)


def test_pool_nodes():
    expect("pool_nodes", "pool_nodes_flush", "pool_nodes", MODULE)


def test_pool_nodes_flush():
    expect("pool_nodes", "pool_nodes_flush", "pool_nodes_flush", MODULE)


def test_pool_stale_key():
    expect("pool_stale_key", "pool_stale_key_abort", "pool_stale_key", MODULE)


def test_pool_stale_key_abort():
    expect("pool_stale_key", "pool_stale_key_abort", "pool_stale_key_abort", MODULE)


def test_pool_context_refused():
    expect("pool_context_refused", "pool_context_refused_fresh", "pool_context_refused",
           MODULE)


def test_pool_context_refused_fresh():
    expect("pool_context_refused", "pool_context_refused_fresh", "pool_context_refused_fresh",
           MODULE)


def test_pool_context_datagram():
    expect("pool_context_datagram", "pool_context_datagram_fresh", "pool_context_datagram",
           MODULE)


def test_pool_context_datagram_fresh():
    expect("pool_context_datagram", "pool_context_datagram_fresh",
           "pool_context_datagram_fresh", MODULE)


def test_pool_reset():
    expect("pool_reset", RESET_CHECKS, "pool_reset", MODULE)


def test_pool_reset_abort():
    expect("pool_reset", RESET_CHECKS, "pool_reset_abort", MODULE)


def test_pool_reset_gate():
    expect("pool_reset", RESET_CHECKS, "pool_reset_gate", MODULE)


def test_pool_reset_stale():
    expect("pool_reset", RESET_CHECKS, "pool_reset_stale", MODULE)


def test_pool_flushed_streams_end():
    expect("pool_flushed_streams_end", "pool_flushed_streams_end_flush",
           "pool_flushed_streams_end", MODULE)


def test_pool_flushed_streams_end_flush():
    expect("pool_flushed_streams_end", "pool_flushed_streams_end_flush",
           "pool_flushed_streams_end_flush", MODULE)


def test_pool_queued_extend():
    run_checked("pool_queued_extend", module=MODULE)


def test_pool_queued_merge():
    run_checked("pool_queued_merge", module=MODULE)


def test_pool_waiting_extend():
    run_checked("pool_waiting_extend", module=MODULE)


def test_pool_flushed_extend():
    run_checked("pool_flushed_extend", module=MODULE)
