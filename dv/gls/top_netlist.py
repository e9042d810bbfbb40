import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
for folder in (REPO / "dv" / "tests" / "top", REPO / "dv" / "model", REPO / "dv", HERE):
    sys.path.insert(0, str(folder))

import cro_sim  # noqa: E402


def main(netlist, work, models):
    work = Path(work)
    results = work / "results.xml"
    results.unlink(missing_ok=True)
    runner = cro_sim.get_runner("icarus")
    runner.build(
        sources=[Path(netlist)] + [Path(model) for model in models],
        hdl_toplevel="cro_tre",
        build_dir=work,
        build_args=["-gno-specify"],
        timescale=("1ns", "1ps"),
        always=True,
        log_file=work / "build.log",
    )
    try:
        runner.test(
            test_module="gls_tb",
            hdl_toplevel="cro_tre",
            build_dir=work,
            test_dir=work,
            testcase=["one_connection"],
            results_xml=str(results),
            log_file=work / "test.log",
        )
    except SystemExit:
        pass
    if not results.exists():
        print(f"one_connection: no results, log in {work / 'test.log'}")
        return 1
    for case in ElementTree.parse(results).iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            print(f"one_connection: {failure.get('message', 'failed')}, log in {work / 'test.log'}")
            return 1
        print(f"one_connection: passed, log in {work / 'test.log'}")
        return 0
    print("one_connection: did not run")
    return 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2], sys.argv[3:]))
