import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "tests" / "top"))

import cro_sim  # noqa: E402
import test_top  # noqa: E402


# the case that run.sh --check test runs on a netlist, here on the rtl under verilator
def test_one_connection_rtl():
    cro_sim._python_path(HERE)
    test_top.run_checked("one_connection", module="gls_tb")
