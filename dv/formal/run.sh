#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")"

out=$(realpath -m "${CRO_BUILD:-../../build}/formal")
jobs=${JOBS:-3}
limit=${FORMAL_LIMIT:-600}

# "file:task", longest first so that the slowest ones start at once
tasks=(
  cro_buf:stack_blocks
  cro_buf:stack_nodes
  cro_seg:build_owned_two
  cro_buf:stack_arrays
  cro_seg:update_order
  cro_seg:build_owned
  cro_buf:counts
  cro_seg:build_order
  cro_buf:decide
)

# abc inside yosys can hang on a long TMPDIR
export TMPDIR=/tmp

mkdir -p "$out"

run_task() {
  local file=${1%%:*} task=${1#*:} start
  start=$(date +%s)
  rm -rf "$out/${file}_$task"
  timeout "$limit" sby -f -d "$out/${file}_$task" "$file.sby" "$task" \
    >"$out/${file}_$task.log" 2>&1 || true
  echo $(($(date +%s) - start)) >"$out/${file}_$task.seconds"
}
export -f run_task
export out limit

start=$(date +%s)
printf '%s\n' "${tasks[@]}" | xargs -P "$jobs" -I{} bash -c 'run_task {}'

# anything but PASS fails, a missing status file included
failed=0
for entry in "${tasks[@]}"; do
  name=${entry%%:*}_${entry#*:}
  status=$(cut -d ' ' -f 1 "$out/$name/status" 2>/dev/null || echo "NO_STATUS")
  printf 'formal  %-8s %-16s %-9s %4ss  %s\n' "${entry%%:*}" "${entry#*:}" "$status" \
    "$(cat "$out/$name.seconds")" "$out/$name.log"
  [[ $status == PASS ]] || failed=1
done
printf 'formal  %d tasks, %ss with %d jobs\n' "${#tasks[@]}" "$(($(date +%s) - start))" "$jobs"

exit "$failed"
