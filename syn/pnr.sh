#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

out=$(realpath -m "${CRO_BUILD:-build}/pnr")
mkdir -p "$out"

# abc inside yosys can hang on a long TMPDIR
export TMPDIR=/tmp

[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || { echo "pnr: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
for tool in yosys openroad slang; do
  command -v $tool >/dev/null || { echo "pnr: $tool is not on PATH"; exit 1; }
done

# smallest first, so the layouts that fit the machine finish early
all_layouts=(cro_age cro_age_sweep cro_tcpst cro_age_track cro_buf cro_mem cro_csr cro_frag
  cro_parse_0 cro_parse_1 cro_flow cro_fcache cro_emit cro_seg)
read -r -a layouts <<<"${CRO_PNR_LAYOUTS:-${all_layouts[*]}}"
jobs=${CRO_PNR_JOBS:-1}
cores=$(( $(nproc) / jobs ))
(( cores >= 1 )) || cores=1
memory_kb=$(awk '/^MemTotal:/ {print $2}' /proc/meminfo)

for layout in "${layouts[@]}"; do
  [[ " ${all_layouts[*]} " == *" $layout "* ]] || { echo "pnr: no layout named $layout"; exit 1; }
done

status() {
  echo "$*" >>"$out/$layout/status.txt"
}

run_layout() {
  local layout=$1
  local unit=$layout index=1
  case $layout in
    cro_parse_0) unit=cro_parse index=1 ;;
    cro_parse_1) unit=cro_parse index=2 ;;
  esac

  local work=$out/$layout
  rm -rf "$work"
  mkdir -p "$work"
  local flow=(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$PWD/syn/config.mk"
    WORK_HOME="$work" CRO_UNIT=$unit CRO_UNIT_INDEX=$index CRO_LAYOUT=$layout NUM_CORES=$cores)
  local results reports
  results=$("${flow[@]}" print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")
  reports=$("${flow[@]}" print-REPORTS_DIR | sed -n "s/^REPORTS_DIR: //p")
  local start=$SECONDS

  if ! "${flow[@]}" CRO_READ=1 "$results/1_1_yosys_canonicalize.rtlil" >"$work/flow.log" 2>&1 ||
    ! "${flow[@]}" "$results/1_2_yosys.v" >>"$work/flow.log" 2>&1; then
    status "fail synthesis, log in $work/flow.log"
    return
  fi

  # the die is square, sized for 40% utilization or for the pins on two
  # layers per side, whichever is larger
  local sizing
  if ! sizing=$(python3 syn/pnr_report.py --die --top $unit \
    --stat "$reports/synth_stat.txt" --memory-kb $(( memory_kb / jobs ))); then
    status "fail sizing: $sizing"
    return
  fi
  status "size $sizing"
  local side need
  side=$(sed -n 's/.*side_um=\([0-9.]*\).*/\1/p' <<<"$sizing")
  need=$(sed -n 's/.*fits=\([a-z]*\).*/\1/p' <<<"$sizing")
  if [[ $need != yes ]]; then
    status "fail not run: the layout needs more memory than this machine gives one job"
    return
  fi
  local core
  core=$(python3 -c "print(round($side - 2, 3))")

  if ! "${flow[@]}" CORE_UTILIZATION= DIE_AREA="0 0 $side $side" CORE_AREA="2 2 $core $core" \
    finish >>"$work/flow.log" 2>&1; then
    status "fail flow stopped at $(ls "$work/logs/asap7/$layout/base" 2>/dev/null | tail -n 1), log in $work/flow.log"
    return
  fi

  if ! "${flow[@]}" CORE_UTILIZATION= DIE_AREA="0 0 $side $side" CORE_AREA="2 2 $core $core" \
    CRO_CHECK_OUT="$work/check.txt" run RUN_SCRIPT="$PWD/syn/pnr_check.tcl" \
    RUN_LOG_NAME_STEM=cro_check >>"$work/flow.log" 2>&1; then
    status "fail check script, log in $work/flow.log"
    return
  fi
  cp "$results/6_final.v" "$work/netlist.v"
  status "done in $(( (SECONDS - start) / 60 )) min"
}

# parallel layouts share the cores of the machine
running=0
for layout in "${layouts[@]}"; do
  echo "pnr: $layout started $(date +%H:%M)"
  run_layout "$layout" &
  running=$(( running + 1 ))
  if (( running >= jobs )); then
    wait -n || true
    running=$(( running - 1 ))
  fi
done
wait

# gate level: the routed netlist of every unit from X and inside the RTL of
# cro_tre through one top-level test, and the netlist of make synth the same way
gls=$out/gls.txt
rm -f "$gls"
for layout in "${layouts[@]}"; do
  unit=${layout%_[01]}
  if [[ -f $out/$layout/netlist.v ]]; then
    if bash dv/gls/run.sh "$out/$layout/netlist.v" --check all --top $unit >"$out/$layout/gls.log" 2>&1; then
      echo "$layout all PASS" >>"$gls"
    else
      echo "$layout all FAIL $(tail -n 1 "$out/$layout/gls.log")" >>"$gls"
    fi
  fi
done
netlist=$(realpath -m "${CRO_BUILD:-build}/syn/results/asap7/cro_tre/base/1_2_yosys.v")
if [[ ${#layouts[@]} -ne ${#all_layouts[@]} ]]; then
  echo "cro_tre all FAIL not run on a subset of the layouts" >>"$gls"
elif [[ ! -f $netlist ]]; then
  echo "cro_tre all FAIL no netlist of make synth at $netlist" >>"$gls"
elif bash dv/gls/run.sh "$netlist" --check all >"$out/gls_top.log" 2>&1; then
  echo "cro_tre all PASS" >>"$gls"
else
  echo "cro_tre all FAIL $(tail -n 1 "$out/gls_top.log")" >>"$gls"
fi

python3 syn/pnr_report.py --pnr "$out" --layouts "${layouts[*]}" --all "${all_layouts[*]}" |
  tee "$out/report.txt"
exit "${PIPESTATUS[0]}"
