#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
source dv/scripts/builds.sh

out=${CRO_BUILD:-build}/elab
mkdir -p "$out"
failed=0

# abc inside yosys can hang on a long TMPDIR
export TMPDIR=/tmp

# read_slang ties a never-assigned variable to x through a $buf instead of
# leaving it undriven, so check cannot see it and the netlist is searched here
undriven() {
  awk '/^ *cell \$buf / { buf = 1; x = 0 }
       buf && /^ *connect \\A [0-9]+'"'"'x+$/ { x = 1 }
       buf && x && /^ *connect \\Y / { sub(/^ *connect \\Y /, ""); print }
       /^ *end$/ { buf = 0 }' "$1"
}

builds=$(read_builds)
[[ -n $builds ]] || { echo "elab: no builds in $BUILDS_FILE"; exit 1; }
proof_builds=$(read_builds "$PROOF_BUILDS_FILE")
[[ -n $proof_builds ]] || { echo "elab: no builds in $PROOF_BUILDS_FILE"; exit 1; }
builds+=$'\n'$proof_builds

while read -r top rest; do
  name=$(build_name $top $rest)
  lists=$(build_lists $rest)
  overrides=($(build_params $rest))
  log=$out/$name.log
  if ! sources=$(build_sources $lists 2>&1); then
    printf 'elab  %-20s FAIL (%s)\n' "$name" "$(head -n 1 <<<"$sources")"
    failed=1
    continue
  fi

  # parameterized tops elaborate at their defaults unless the build line sets
  # them, and the modports of a unit's interface ports become its port directions
  script="read_slang --top $top ${overrides[*]/#/-G } --allow-toplevel-iface-ports -I rtl/pkg $(echo $sources)
hierarchy -check -top $top
proc
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
flatten
check -assert
write_rtlil $out/$name.il"

  if ! yosys -q -l "$log" -p "$script" >/dev/null 2>&1; then
    reason=$(sed -n '/Executing CHECK pass/,$p' "$log" | grep -m 1 '^Warning: ' || true)
    [[ -n $reason ]] || reason=$(grep -m 1 -E '^ERROR|error:' "$log" || true)
    reason=$(cut -c1-90 <<<"$reason")
    printf 'elab  %-20s FAIL (%s, %s)\n' "$name" "${reason:-see log}" "$log"
    failed=1
  elif wires=$(undriven "$out/$name.il") && [[ -n $wires ]]; then
    printf 'elab  %-20s FAIL (undriven %s)\n' "$name" "$(echo $wires)"
    failed=1
  else
    printf 'elab  %-20s ok\n' "$name"
  fi
done <<<"$builds"

exit "$failed"
