import os

import pytest

from test_top import run_checked

MODULE = "top_frag_tb"
MEASURE = os.environ.get("CRO_MEASURE", "0") == "1"


def test_frag_orders():
    run_checked("frag_orders", module=MODULE)


def test_frag_drops():
    run_checked("frag_drops", module=MODULE)


def test_frag_size_limit():
    run_checked("frag_size_limit", module=MODULE)


def test_frag_timeout():
    run_checked("frag_timeout", module=MODULE)


def test_frag_placement():
    run_checked("frag_placement", module=MODULE)


def test_frag_table_full():
    run_checked("frag_table_full", module=MODULE)


# about 160,000 cycles, so make measure runs it and test_frag_table_full covers the refusal in CI
@pytest.mark.skipif(not MEASURE, reason="4,096 open datagrams run under make measure "
                                        "(CRO_MEASURE=1)")
def test_frag_open_4096():
    run_checked("frag_open_4096", module=MODULE)


def test_frag_full_pool():
    run_checked("frag_full_pool", module=MODULE)


def test_frag_reset_in_traffic():
    run_checked("frag_reset_in_traffic", module=MODULE)


# datagrams against buffered bytes, one arrangement per flow

def test_frag_lands_late():
    run_checked("frag_lands_late", module=MODULE)


def test_frag_fills_hole():
    run_checked("frag_fills_hole", module=MODULE)


def test_frag_surrounds_first_wins():
    run_checked("frag_surrounds_first_wins", module=MODULE)


def test_frag_surrounds_last_wins():
    run_checked("frag_surrounds_last_wins", module=MODULE)


def test_frag_recreate_half_open():
    run_checked("frag_recreate_half_open", module=MODULE)


@pytest.mark.xfail(strict=True, raises=AssertionError,
                   reason="rule 5: a datagram that deletes and recreates a flow holding segments "
                          "is not yet stored")
def test_frag_recreate_expired():
    run_checked("frag_recreate_expired", module=MODULE)


def test_frag_syn_unfragmented():
    run_checked("frag_syn_unfragmented", module=MODULE)


def test_frag_fin_old_payload():
    run_checked("frag_fin_old_payload", module=MODULE)


def test_frag_atomic():
    run_checked("frag_atomic", module=MODULE)


def test_frag_checksum():
    run_checked("frag_checksum", module=MODULE)


# datagrams over the first and last blocks of buffered segments

def test_frag_bridges_first_wins():
    run_checked("frag_bridges_first_wins", module=MODULE)


def test_frag_bridges_last_wins():
    run_checked("frag_bridges_last_wins", module=MODULE)


def test_frag_recreate_closed():
    run_checked("frag_recreate_closed", module=MODULE)


@pytest.mark.xfail(strict=True, raises=AssertionError,
                   reason="rule 5: a datagram that deletes and recreates a flow holding segments "
                          "is not yet stored")
def test_frag_recreate_reset():
    run_checked("frag_recreate_reset", module=MODULE)


def test_frag_recreate_in_line():
    run_checked("frag_recreate_in_line", module=MODULE)


# datagrams against the packets that follow them, in any processing order

def test_frag_next_segment_close():
    run_checked("frag_next_segment_close", module=MODULE)


def test_frag_extended_behind_hole():
    run_checked("frag_extended_behind_hole", module=MODULE)


def test_frag_sixteen_last_shuffled():
    run_checked("frag_sixteen_last_shuffled", module=MODULE)


def test_frag_random_split():
    run_checked("frag_random_split", module=MODULE)
