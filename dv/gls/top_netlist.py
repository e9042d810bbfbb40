import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
for folder in (REPO / "dv" / "tests" / "top", REPO / "dv" / "model", REPO / "dv", HERE):
    sys.path.insert(0, str(folder))

import cro_sim  # noqa: E402

VERILATOR_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal",
                  "-Wno-lint", "-Wno-style", "-Wno-DECLFILENAME", "-Wno-SPECIFYIGN", "-O2",
                  "-j", "2", "--output-groups", "0"]


def main(simulator, work, sources):
    work = Path(work)
    results = work / "results.xml"
    results.unlink(missing_ok=True)
    runner = cro_sim.get_runner(simulator)
    icarus = simulator == "icarus"
    runner.build(
        sources=[Path(source) for source in sources],
        hdl_toplevel="cro_tre",
        build_dir=work,
        build_args=["-gno-specify"] if icarus else VERILATOR_ARGS,
        includes=[] if icarus else [REPO / "rtl" / "pkg"],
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
            plusargs=[] if icarus else ["+verilator+rand+reset+2"],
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
