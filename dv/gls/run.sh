#!/usr/bin/env bash
cd "$(dirname "$0")/../.."

check=all
for ((index = 1; index < $#; index++)); do
  next=$((index + 1))
  [[ ${!index} == --check ]] && check=${!next}
done

# the x check needs python alone, the test check also cocotb from the venv
python=$(command -v python3)
for candidate in "${CRO_BUILD:-build}/venv/bin/python" build/venv/bin/python; do
  if [[ -x $candidate ]]; then
    python=$candidate
    break
  fi
done
if [[ -z $python ]]; then
  echo "gls: $check FAIL no python3"
  exit 1
fi
exec "$python" dv/gls/gls.py "$@"
