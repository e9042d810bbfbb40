#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")"

out=$(realpath -m "${CRO_BUILD:-../../build}/formal")
jobs=${JOBS:-3}
tasks=(counts decide stack_blocks stack_nodes stack_arrays)

# abc inside yosys can hang on a long TMPDIR
export TMPDIR=/tmp

mkdir -p "$out"

run_task() {
  local task=$1 start
  start=$(date +%s)
  rm -rf "$out/cro_buf_$task"
  timeout 600 sby -f -d "$out/cro_buf_$task" cro_buf.sby "$task" >"$out/$task.log" 2>&1 || true
  echo $(($(date +%s) - start)) >"$out/$task.seconds"
}
export -f run_task
export out

printf '%s\n' "${tasks[@]}" | xargs -P "$jobs" -I{} bash -c 'run_task {}'

# anything but PASS fails, a missing status file included
failed=0
for task in "${tasks[@]}"; do
  status=$(cut -d ' ' -f 1 "$out/cro_buf_$task/status" 2>/dev/null || echo "NO_STATUS")
  printf 'formal  %-18s %-8s %4ss  %s\n' "$task" "$status" "$(cat "$out/$task.seconds")" \
    "$out/$task.log"
  [[ $status == PASS ]] || failed=1
done

exit "$failed"
