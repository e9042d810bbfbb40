#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

out=$(realpath -m "${CRO_BUILD:-build}/syn")
mkdir -p "$out"

# abc inside yosys can hang on a long TMPDIR
export TMPDIR=/tmp

[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || { echo "synth: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
command -v sta >/dev/null || { echo "synth: sta (OpenSTA) is not on PATH"; exit 1; }
command -v slang >/dev/null || { echo "synth: slang is not on PATH"; exit 1; }

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$out")
results=$("${flow[@]}" --no-print-directory print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")
reports=$("${flow[@]}" --no-print-directory print-REPORTS_DIR | sed -n "s/^REPORTS_DIR: //p")
libs=$("${flow[@]}" --no-print-directory print-LIB_FILES | sed -n "s/^LIB_FILES: //p")

# macros are counted on the elaborated design, so a unit left out of a run
# as a black box still counts
macro_libs=$("${flow[@]}" --no-print-directory print-ADDITIONAL_LIBS | sed -n "s/^ADDITIONAL_LIBS: //p")
sources=$(source dv/scripts/builds.sh && build_sources rtl/cro_tre.f rtl/common/macros.f)
script="$(printf 'read_liberty -lib %s; ' $macro_libs)
read_slang -D CRO_RAM_MACROS --keep-hierarchy --ignore-assertions --top cro_tre -I rtl/pkg $(echo $sources)
hierarchy -top cro_tre
tee -q -o $out/macros.txt stat"
if ! yosys -q -l "$out/macros.log" -p "$script" >/dev/null 2>&1; then
  echo "synth: elaboration for the macro count failed, log in $out/macros.log"
  exit 1
fi

# make sram stops here with the macro count and the depth and width of every
# RAM wrapper, which slang dumps with its parameters
if [[ ${1:-} == sram ]]; then
  if ! slang -q -D CRO_RAM_MACROS --disable-instance-caching --ignore-unknown-modules --top cro_tre \
    -I rtl/pkg $sources --ast-json "$out/rams.json" >"$out/rams.log" 2>&1; then
    echo "synth: slang could not dump the RAM wrappers, log in $out/rams.log"
    exit 1
  fi
  python3 syn/report.py --macros "$out/macros.txt" --rams "$out/rams.json" | tee "$out/sram.txt"
  exit "${PIPESTATUS[0]}"
fi

# the flow does not see a change of defines or black boxes, so always start afresh
"${flow[@]}" clean_synth >/dev/null
if ! "${flow[@]}" "$results/1_2_yosys.v" >"$out/flow.log" 2>&1; then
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

python3 syn/report.py --stat "$reports/synth_stat.txt" --macros "$out/macros.txt" \
  --timing "$out/timing.txt" --blackbox "${CRO_BLACKBOX:-}" | tee "$out/report.txt"
