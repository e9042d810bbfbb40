#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

out=$(realpath -m "${CRO_BUILD:-build}/syn")
mkdir -p "$out"

# abc inside yosys can hang on a long TMPDIR
export TMPDIR=/tmp

[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || { echo "synth: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
command -v sta >/dev/null || { echo "synth: sta (OpenSTA) is not on PATH"; exit 1; }

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$out")
results=$("${flow[@]}" --no-print-directory print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")
reports=$("${flow[@]}" --no-print-directory print-REPORTS_DIR | sed -n "s/^REPORTS_DIR: //p")
libs=$("${flow[@]}" --no-print-directory print-LIB_FILES | sed -n "s/^LIB_FILES: //p")

if ! "${flow[@]}" synth >"$out/flow.log" 2>&1; then
  echo "synth: the OpenROAD flow failed, log in $out/flow.log"
  tail -n 5 "$out/flow.log"
  exit 1
fi

rm -f "$out/timing.txt"
if ! NETLIST="$results/1_2_yosys.v" SDC="$PWD/syn/constraints.sdc" LIBS="$libs" TIMING="$out/timing.txt" \
  sta -no_init -no_splash -exit syn/timing.tcl >"$out/timing.log" 2>&1; then
  echo "synth: static timing failed, log in $out/timing.log"
  exit 1
fi

python3 syn/report.py --stat "$reports/synth_stat.txt" --timing "$out/timing.txt" | tee "$out/report.txt"
