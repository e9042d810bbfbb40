import os
import random
import sys
from pathlib import Path


import cro_sim

HERE = Path(__file__).parent
SOURCES = ["rtl/pkg/pkg.f", "rtl/common/common.f", "rtl/mem/mem.f", "rtl/tcpst/tcpst.f",
           "rtl/flow/flow.f", "rtl/fcache/fcache.f", "dv/chk/common_chk.f", "dv/chk/mem_chk.f",
           "dv/chk/tcpst_chk.f", "dv/chk/flow_chk.f", "dv/chk/fcache_chk.f",
           "dv/tests/unit/lookup/tb.f"]

if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))


def test_model_stash_refusal():
    from cro_model import layout as L
    from cro_model.lookup_model import LookupModel
    import lookup_traffic as T

    rng = random.Random(3)
    cfg = T.make_cfg(3)
    model = LookupModel(cfg)
    keys = T.KeySolver(cfg).same_buckets(T.random_key(rng), 74, rng)
    assert len({model.hasher(key)[:2] for key in keys}) == 1
    reasons = []
    for slot, key in enumerate(keys):
        desc = T.Connection(key, rng, ports=(0, 0)).desc(0, "S")
        desc["slot"] = slot & 0xFF
        reasons.append(model.packet(desc, 1000).verdict["reason"])
    assert reasons[:72] == [L.REASON_NONE] * 72
    assert reasons[72:] == [L.REASON_TABLE_FULL] * 2
    assert model.table.stash_used() == 64


def test_model_handles():
    from cro_model.lookup_model import FlowIdent, Handles

    handles = Handles(2)
    first, second, third = FlowIdent(1), FlowIdent(2), FlowIdent(3)
    handles.allocate(first)
    handles.allocate(second)
    assert handles.bind(second, 0) is None
    assert handles.bind(first, 1) is None
    assert not handles.available()
    handles.release(first)
    handles.allocate(third)
    assert handles.bind(third, (1 << 22) | 1) is None

    fresh = Handles(4)
    early = FlowIdent(4)
    fresh.allocate(early)
    assert fresh.bind(early, 3) is not None


def test_model_recreate_after_rst():
    from cro_model import layout as L
    from cro_model.lookup_model import LookupModel
    import lookup_traffic as T

    rng = random.Random(5)
    cfg = T.make_cfg(5)
    model = LookupModel(cfg)
    connection = T.Connection(T.random_key(rng), rng, ports=(0, 1))
    steps = connection.handshake() + [connection.data(0, 10), connection.desc(0, "AR"),
                                      connection.data(1, 5)]
    outcomes = [model.packet(desc, 1000) for desc in steps]
    assert outcomes[4].verdict["abort"] == 1
    assert outcomes[5].verdict["reason"] == L.REASON_FLOW_RESET
    connection.isn[0] ^= 0x5555
    again = model.packet(connection.desc(0, "S"), 1001)
    assert again.deleted is outcomes[0].created and again.created is not None


def selected():
    names = os.environ.get("CRO_LOOKUP_TESTS")
    return names.split(",") if names else None


def test_lookup():
    cro_sim.run("lookup", "tb_cro_lookup", SOURCES, "lookup_tb", module_dir=HERE,
                testcase=selected())


# deletions, their ways and the records and offers around them
def test_lookup_deletions():
    cro_sim.run("lookup_delete", "tb_cro_lookup", SOURCES, "lookup_delete_tb", module_dir=HERE)


# a record deleted while a displacement chain is under way
def test_lookup_chain_deletions():
    cro_sim.run("lookup_chain", "tb_cro_lookup", SOURCES, "lookup_chain_tb", module_dir=HERE)


# the 2^12-bucket fill takes about ten minutes, so make test runs the 2^10 one and make measure both
def test_table_fill():
    cases = None if os.environ.get("CRO_MEASURE") else ["table_fill_1k"]
    cro_sim.run("lookup_fill", "tb_cro_lookup", SOURCES, "lookup_fill_tb", module_dir=HERE,
                testcase=cases)


def test_lookup_full_buckets():
    cro_sim.run("lookup_buckets", "tb_cro_lookup", SOURCES, "lookup_buckets_tb", module_dir=HERE)
