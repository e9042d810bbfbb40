#!/usr/bin/env python3
"""prove a surviving mutant equivalent to the design with eqy"""
import argparse
import os
import subprocess
import sys
from pathlib import Path

from run import REPO, TABLE, apply, read_rows

sys.path.insert(0, str(REPO / "dv"))
from cro_sim import read_filelist  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--harness", type=Path,
                        help="module around the mutated one that uses its outputs as the parent "
                        "does, proved in its place")
    parser.add_argument("--nomatch", nargs="*", default=[],
                        help="nets left unmatched, so the logic driving them joins the partitions "
                        "that read them (for a harness, the nets that the mutant changes)")
    parser.add_argument("--merge", nargs="*", default=[],
                        help="nets whose bit partitions are proved as one partition")
    parser.add_argument("--depth", type=int, help="induction depth of the sat strategy (eqy: 5)")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_rows(TABLE)}
    row = rows[args.id]
    source = REPO / row["file"]
    top = source.stem
    files = []
    for filelist in ("rtl/pkg/pkg.f", "rtl/common/common.f", f"rtl/{row['unit']}/{row['unit']}.f"):
        files += [path for path in read_filelist(filelist) if path not in files]
    # a harness is flattened with the mutated module, so only its own ports are compared
    prepare = f"prep -top {top}"
    if args.harness:
        harness = args.harness.resolve()
        files.append(harness)
        top = harness.stem
        prepare = f"prep -top {top}\nflatten\nmemory_map\nopt_clean"

    work = Path(os.environ.get("CRO_BUILD", REPO / "build")).resolve() / "mutants-prove" / args.id
    work.mkdir(parents=True, exist_ok=True)
    gate = work / row["file"]
    gate.parent.mkdir(parents=True, exist_ok=True)
    gate.write_text(source.read_text())
    problem = apply(row, work)
    if problem:
        sys.exit(f"prove {args.id}: {problem}")

    gold_files = " ".join(str(path) for path in files)
    gate_files = " ".join(str(gate if path == source else path) for path in files)
    config = work / f"{args.id}.eqy"
    match = "".join(f"gold-nomatch {net}\n" for net in args.nomatch)
    # the partitioner rejects a merge rule with one net, so each net is named twice
    merge = "".join(f"merge {net} {net}\n" for net in args.merge)
    config.write_text(
        f"[gold]\nread_slang {gold_files} --top {top} --allow-toplevel-iface-ports\n"
        f"{prepare}\n\n"
        f"[gate]\nread_slang {gate_files} --top {top} --allow-toplevel-iface-ports\n"
        f"{prepare}\n\n"
        + (f"[match *]\n{match}\n" if match else "")
        + (f"[partition *]\n{merge}\n" if merge else "")
        + "[strategy sat]\nuse sat\n"
        + (f"depth {args.depth}\n" if args.depth else ""))
    environment = dict(os.environ, TMPDIR="/tmp")
    status = subprocess.call(["eqy", "-f", "-j", str(args.jobs), config.name],
                             cwd=work, env=environment, stdin=subprocess.DEVNULL)
    print(f"prove {args.id}: {'equivalent' if status == 0 else 'not proved'} (logs in {work})")
    sys.exit(status)


if __name__ == "__main__":
    main()
