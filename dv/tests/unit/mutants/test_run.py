import importlib.util

import pytest

import cro_sim

spec = importlib.util.spec_from_file_location("mutant_run", cro_sim.REPO / "dv" / "mutants" / "run.py")
run = importlib.util.module_from_spec(spec)
spec.loader.exec_module(run)

HARNESS = "dv/mutants/harness/cro_flow_slots_used.sv"


def row(waiver, name="m016"):
    return {"id": name, "waiver": waiver}


def table_rows():
    return {entry["id"]: entry for entry in run.read_rows(run.TABLE)}


def test_table_proofs_parse():
    for entry in table_rows().values():
        if run.proved(entry):
            settings, problem = run.proof_settings(entry)
            assert problem is None, f"{entry['id']}: {problem}"
            assert settings["ID"] == entry["id"]


def test_quoted_settings():
    waiver = (f'equivalent by eqy: make mutants-prove ID=m016 HARNESS={HARNESS} NOMATCH="u.a u.b c" '
              "DEPTH=20 proves all partitions; it's the prose")
    settings, problem = run.proof_settings(row(waiver))
    assert problem is None
    assert settings == {"ID": "m016", "HARNESS": HARNESS, "NOMATCH": "u.a u.b c", "DEPTH": "20"}

    waiver = 'equivalent by eqy: make mutants-prove ID=m016 NOMATCH="u.a" MERGE="cfg table" proves it'
    settings, problem = run.proof_settings(row(waiver))
    assert problem is None
    assert settings == {"ID": "m016", "NOMATCH": "u.a", "MERGE": "cfg table"}


@pytest.mark.parametrize("waiver", [
    "equivalent by eqy, see the notes",
    "equivalent by eqy: make mutants-prove proves it",
    "equivalent by eqy: make mutants-prove ID=m004 proves it",
    "equivalent by eqy: make mutants-prove ID=m016, proves it",
    "equivalent by eqy: make mutants-prove ID=m016 ID=m016 proves it",
    "equivalent by eqy: make mutants-prove ID=m016 SEED=3 proves it",
    "equivalent by eqy: make mutants-prove ID=m016 DEPTH=twenty proves it",
    "equivalent by eqy: make mutants-prove ID=m016 DEPTH=0 proves it",
    "equivalent by eqy: make mutants-prove ID=m016 HARNESS=dv/mutants/harness/none.sv proves it",
    'equivalent by eqy: make mutants-prove ID=m016 NOMATCH="u.a u.b proves it',
    'equivalent by eqy: make mutants-prove ID=m016 NOMATCH=" " proves it',
    'equivalent by eqy: make mutants-prove ID=m016 MERGE="" proves it',
    'equivalent by eqy: make mutants-prove ID=m016 NOMATCH="u.a"u.b proves it',
])
def test_rejected_commands(waiver):
    settings, problem = run.proof_settings(row(waiver))
    assert settings is None and problem


def simulation(build, name, binary=True, error=False, tested=True):
    folder = build / "sim" / name
    folder.mkdir(parents=True)
    (folder / "build.log").write_text("%Error: rtl/x.sv:1:1: syntax error\n" if error else "make: Leaving directory\n")
    (folder / "Vtop.mk").write_text(f"default: {name}_top\n")
    if binary:
        (folder / f"{name}_top").write_text("")
    if tested:
        (folder / "test.log").write_text("")


def test_top_level_kill_is_no_build_error(tmp_path):
    simulation(tmp_path, "top", tested=False)
    (tmp_path / "sim" / "top_flows").mkdir()
    (tmp_path / "sim" / "top_flows" / "test.log").write_text("")
    assert not run.build_failed(tmp_path)


def test_build_errors(tmp_path):
    simulation(tmp_path / "good", "csr")
    assert not run.build_failed(tmp_path / "good")
    simulation(tmp_path / "unlinked", "csr", binary=False, tested=False)
    assert run.build_failed(tmp_path / "unlinked")
    simulation(tmp_path / "rebuilt", "top", error=True, tested=False)
    assert run.build_failed(tmp_path / "rebuilt")
    simulation(tmp_path / "elaboration", "top", binary=False, tested=False)
    (tmp_path / "elaboration" / "sim" / "top" / "Vtop.mk").unlink()
    assert run.build_failed(tmp_path / "elaboration")


def test_verdicts():
    table = table_rows()
    plain, proved = table["m009"], table["m016"]
    argued = row("the default arm cannot be reached", name="m900")
    assert run.verdict(plain, "killed", None) == ("killed", "killed")
    assert run.verdict(plain, "passed", None) == ("survived", "survived")
    assert run.verdict(plain, "build error", None) == ("build error", "could not run")
    assert run.verdict(argued, "passed", None) == ("waived", "waived")
    assert run.verdict(proved, "passed", "passed") == ("proved equivalent", "proved equivalent")
    assert run.verdict(proved, "passed", "failed") == ("not proved", "not proved")
    assert run.verdict(proved, "passed", "timeout") == ("not proved", "not proved")
    assert run.verdict(proved, "killed", "passed") == ("killed though proved", "not proved")
    assert run.verdict(proved, "timeout", "passed") == ("timeout", "could not run")
    assert run.verdict(proved, "waiver rejected", None) == ("waiver rejected", "not proved")
