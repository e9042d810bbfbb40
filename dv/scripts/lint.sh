#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
source dv/scripts/builds.sh

out=${CRO_BUILD:-build}/lint
mkdir -p "$out"
failed=0

# slang waivers
# a build reads whole file lists, so definitions outside its top's hierarchy
# and package items that only other units use are expected
slang_waivers=(
  -Wno-unused-def
  -Wno-unused-package-parameter
  -Wno-unused-package-typedef
  -Wno-unused-package-subroutine
)

report() {
  local tool=$1 top=$2 status=$3 log=$4 count
  if [[ $status -eq 0 ]]; then
    printf 'lint  %-10s %-20s ok\n' "$tool" "$top"
  else
    count=$(grep -E '^%(Warning|Error)|(^|: )(warning|error):' "$log" | grep -vc 'Exiting due to' || true)
    printf 'lint  %-10s %-20s FAIL (%s messages, %s)\n' "$tool" "$top" "$count" "$log"
    failed=1
  fi
}

builds=$(read_builds)
[[ -n $builds ]] || { echo "lint: no builds in $BUILDS_FILE"; exit 1; }

while read -r top rest; do
  name=$(build_name $top $rest)
  lists=$(build_lists $rest)
  params=($(build_params $rest))
  slang_params=()
  for param in "${params[@]}"; do
    slang_params+=(-G "$param")
  done

  # unreadable file lists fail both tools
  if ! sources=$(build_sources $lists 2>&1); then
    printf 'lint  %-10s %-20s FAIL (%s)\n' "files" "$name" "$(head -n 1 <<<"$sources")"
    failed=1
    continue
  fi

  log=$out/$name.verilator.log
  status=0
  verilator --lint-only -Wall --top-module "$top" "${params[@]/#/-G}" -Irtl/pkg \
    dv/lint/waivers.vlt $sources >"$log" 2>&1 || status=$?
  report verilator "$name" "$status" "$log"

  log=$out/$name.slang.log
  status=0
  slang --top "$top" "${slang_params[@]}" --allow-toplevel-iface-ports -Irtl/pkg \
    -Weverything -Werror "${slang_waivers[@]}" --error-limit=0 --color-diagnostics=false \
    $sources >"$log" 2>&1 || status=$?
  report slang "$name" "$status" "$log"
done <<<"$builds"

# a mutant row whose line moved would only fail at the end of make mutants
if python3 dv/mutants/run.py --check; then
  printf 'lint  %-10s %-20s ok\n' "mutants" "mutants.tsv"
else
  printf 'lint  %-10s %-20s FAIL\n' "mutants" "mutants.tsv"
  failed=1
fi

exit "$failed"
