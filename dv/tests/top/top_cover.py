import json
import os
from collections import Counter
from pathlib import Path

import cocotb
from cocotb import regression

from cro_model.top_model import CLASS_BINS, CROSSING

SCALES = ("scale 0", "scale 1 to 13", "scale 14", "unknown")
BEAT_KINDS = ("context", "fresh context", "replay of fewer than r bytes", "replay of r bytes",
              "data", "data with gap", "empty end beat", "end_of_stream", "abort")

POINTS = {
    "Reason code": [str(code) for code in range(19)],
    "Event kind": [str(kind) for kind in range(18)],
    "TCP packet class": list(CLASS_BINS.values()),
    "Sequence wrap and window scale": [name + suffix for name in SCALES
                                       for suffix in ("", CROSSING)],
    "Flush cause": ["valid RST", "deletion", "quota", "root node full", "pool pressure"],
    "Scanner beat kind": list(BEAT_KINDS),
}

# benches of the running cocotb test, and counts a test adds without a bench
BENCHES = []
EXTRA = Counter()


def register(bench):
    BENCHES.append(bench)


def counts():
    total = Counter(EXTRA)
    for bench in BENCHES:
        models = [model for model, _, _ in bench.archive] + [bench.model]
        for model in {id(model): model for model in models}.values():
            total.update(model.cover)
        for lane in bench.lanes:
            total.update({("Scanner beat kind", kind): count
                          for kind, count in lane.kinds.items()})
    return total


def table(total):
    result = {point: {name: total[point, name] for name in bins} for point, bins in POINTS.items()}
    # a bin outside the plan is a bench fault, kept in the file so the report shows it
    for (point, name), count in total.items():
        if name not in result.setdefault(point, {}):
            cocotb.log.error(f"cover bin {point!r}: {name!r} is not in the plan")
            result[point][name] = count
    return result


def write(test_name):
    folder = Path(os.environ.get("CRO_BUILD", "build")) / "coverage" / "bench"
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"{test_name}.json"
    try:
        path.write_text(json.dumps(table(counts()), indent=1) + "\n")
    finally:
        BENCHES.clear()
        EXTRA.clear()


def _install():
    # a failed test still writes its counts, so the file is written when cocotb scores the test
    manager = regression.RegressionManager
    original = manager._test_complete
    if getattr(original, "writes_cover", False):
        return

    def test_complete(self):
        write(self._test.name)
        return original(self)

    test_complete.writes_cover = True
    manager._test_complete = test_complete


_install()
