import os

import pytest

import cro_sim
from test_top import run_checked, simulate, verdicts

MODULE = "top_fin_tb"


@pytest.mark.parametrize("case", ("payload_lane", "payload_other", "bare_other"))
def test_fin_reached(case):
    run_checked(f"fin_reached_{case}", module=MODULE)


@pytest.mark.parametrize("case", ("end", "bare", "hole"))
def test_fin_rst(case):
    run_checked(f"fin_rst_{case}", module=MODULE)


@pytest.mark.parametrize("case", ("lazy_end", "lazy_hole", "sweep_end", "sweep_hole"))
def test_fin_expiry(case):
    run_checked(f"fin_expiry_{case}", module=MODULE)


@pytest.mark.parametrize("case", ("end", "hole"))
def test_fin_pressure(case):
    run_checked(f"fin_pressure_{case}", module=MODULE)


def test_fin_event_fields():
    run_checked("fin_event_fields", module=MODULE)


@pytest.mark.parametrize("case", ("expiry_lazy", "expiry_sweep", "rst_initiator",
                                  "rst_responder", "refused_below", "refused_beyond"))
def test_fin_bare(case):
    run_checked(f"fin_bare_{case}", module=MODULE)


def test_fin_bare_reached():
    run_checked("fin_bare_reached", module=MODULE)


@pytest.mark.parametrize("ending", ("lazy", "sweep", "rst_initiator", "rst_responder"))
def test_fin_bare_partial(ending):
    run_checked(f"fin_bare_partial_{ending}", module=MODULE)


def sweep_seeds():
    text = os.environ.get("CRO_FIN_SEEDS", "1,2")
    if "-" in text:
        first, last = (int(value) for value in text.split("-"))
        return list(range(first, last + 1))
    return [int(value) for value in text.split(",")]


@pytest.mark.parametrize("seed", sweep_seeds())
def test_fin_sweep(seed):
    name = f"fin_sweep_{seed}"
    results = cro_sim.BUILD / "sim" / f"top_{name}" / "results.xml"
    # a design assertion stops the simulator with an exit code, and its results file tells why
    try:
        simulate(name, ["fin_sweep"], seed=seed, extra_env={"CRO_SEED": str(seed)},
                 module=MODULE)
    except RuntimeError as failure:
        if not results.exists():
            raise RuntimeError(f"cocotb test fin_sweep (seed {seed}) left no results: "
                               f"{failure}") from failure
    if not results.exists():
        raise RuntimeError(f"cocotb test fin_sweep (seed {seed}) left no results")
    found = verdicts(results).get("fin_sweep", "missing")
    if found == "missing":
        raise RuntimeError(f"cocotb test fin_sweep (seed {seed}) did not run")
    if found is not None:
        kind, message = found
        if kind in ("AssertionError", "SimFailure"):
            raise AssertionError(f"{kind}: {message}")
        raise RuntimeError(f"cocotb test fin_sweep (seed {seed}) could not check: {message}")
