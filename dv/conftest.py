import heapq
import json
import os
import sys
import threading
import time
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parent / "model"))

import cro_sim  # noqa: E402

# seconds of every node and of the top-level build, from the last parallel run of this build folder
RECORD = cro_sim.BUILD / "durations.json"
TOP_MODULE = "test_top"

durations = {}
prebuild = {}


def read_record():
    try:
        record = json.loads(RECORD.read_text())
    except (OSError, ValueError):
        return {}
    return record if isinstance(record, dict) else {}


def uses_top(item):
    module = getattr(item, "module", None)
    if module is None:
        return False
    if module.__name__ == TOP_MODULE:
        return True
    return any(getattr(value, "__module__", None) == TOP_MODULE for value in vars(module).values())


def plan(items, record, workers):
    """Order of a list schedule on the given workers, longest first.

    A node of the top-level bench is held back until the top-level build of the last run would
    have finished, so that the workers run unit benches while it builds."""
    seconds = record.get("nodes", {})
    ready = float(record.get("top_build", 0.0))
    known = sorted(seconds.values())
    guess = known[len(known) // 2] if known else 0.0
    pending = [(float(seconds.get(item.nodeid, guess)), index, uses_top(item))
               for index, item in enumerate(items)]
    free = [0.0] * workers
    order = []
    while pending:
        now = heapq.heappop(free)
        startable = [entry for entry in pending if not entry[2] or now >= ready]
        if not startable:
            now = ready
            startable = pending
        chosen = max(startable, key=lambda entry: (entry[0], -entry[1]))
        pending.remove(chosen)
        order.append(items[chosen[1]])
        heapq.heappush(free, now + chosen[0])
    return order


def newest_object(folder):
    return max((path.stat().st_mtime for path in folder.glob("*.o")), default=None)


def build_top(module):
    folder = cro_sim.BUILD / "sim" / "top"
    before = newest_object(folder)
    start = time.monotonic()
    try:
        module.build()
    except BaseException:
        # every top-level node then builds on its own and reports the failure itself
        return
    # a build that compiled nothing says nothing about the next one
    if newest_object(folder) != before:
        prebuild["seconds"] = time.monotonic() - start


def pytest_collection_modifyitems(session, config, items):
    workerinput = getattr(config, "workerinput", None)
    if workerinput is None or int(workerinput.get("workercount", 1)) < 2:
        return
    items[:] = plan(items, read_record(), int(workerinput["workercount"]))

    # the first worker starts the top-level build in the background, and any worker that needs
    # it before it is done waits on its lock
    if workerinput.get("workerid") == "gw0" and TOP_MODULE in sys.modules and any(
            uses_top(item) for item in items):
        thread = threading.Thread(target=build_top, args=(sys.modules[TOP_MODULE],), daemon=True)
        prebuild["thread"] = thread
        thread.start()


def pytest_runtest_logreport(report):
    durations[report.nodeid] = durations.get(report.nodeid, 0.0) + report.duration


@pytest.hookimpl(optionalhook=True)
def pytest_testnodedown(node, error):
    seconds = getattr(node, "workeroutput", {}).get("top_build")
    if seconds is not None:
        prebuild["seconds"] = seconds


def pytest_sessionfinish(session, exitstatus):
    config = session.config
    thread = prebuild.get("thread")
    if thread is not None:
        thread.join()
    if hasattr(config, "workerinput"):
        if "seconds" in prebuild:
            config.workeroutput["top_build"] = prebuild["seconds"]
        return
    if not durations or not getattr(config.option, "numprocesses", None):
        return

    record = read_record()
    nodes = dict(record.get("nodes", {}))
    nodes.update(durations)
    record["nodes"] = nodes
    if "seconds" in prebuild:
        record["top_build"] = prebuild["seconds"]
    RECORD.parent.mkdir(parents=True, exist_ok=True)
    partial = RECORD.with_suffix(".partial")
    partial.write_text(json.dumps(record, indent=1, sort_keys=True))
    os.replace(partial, RECORD)
