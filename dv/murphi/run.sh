#!/bin/sh
# usage: dv/murphi/run.sh [flow_msg|flow_pipe]...
set -eu

root=$(cd "$(dirname "$0")/../.." && pwd)
src=$root/dv/murphi
out=$root/build/model
mkdir -p "$out"
status=0

# verify NAME MODEL EXPECTED: EXPECTED is "pass" or the invariant that must fail
verify() {
    name=$1
    model=$2
    expected=$3
    log=$out/$name.log

    rumur --threads 2 --pack-state off "$model" -o "$out/$name.c" >/dev/null
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

    start=$(date +%s)
    set +e
    timeout 300 "$out/$name" >"$log" 2>&1
    rc=$?
    set -e
    seconds=$(($(date +%s) - start))
    states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

    if [ "$rc" -eq 124 ]; then
        echo "FAIL $name: time-out after 300 s ($log)"
        status=1
    elif [ "$expected" = pass ]; then
        if [ "$rc" -eq 0 ] && grep -q "No error found" "$log"; then
            echo "pass $name: $states states in $seconds s"
        else
            echo "FAIL $name: $(grep -m 1 -E 'failed|violated|deadlock|undefined|error' "$log") ($log)"
            status=1
        fi
    else
        if grep -q -E "\"$expected\" failed|Assertion failed: .*: $expected\$" "$log"; then
            echo "pass $name: fails \"$expected\" as expected after $states states in $seconds s"
        else
            echo "FAIL $name: expected \"$expected\" to fail ($log)"
            status=1
        fi
    fi
}

# variant BASE NAME SED: a copy of the model with its constants edited
variant() {
    sed "$3" "$src/$1.m" >"$out/$1_$2.m"
    if cmp -s "$src/$1.m" "$out/$1_$2.m"; then
        echo "variant $1_$2 changes nothing" >&2
        exit 1
    fi
    echo "$out/$1_$2.m"
}

models=${*:-flow_msg flow_pipe}
for model in $models; do
    case $model in
    flow_msg)
        verify flow_msg "$src/flow_msg.m" pass
        verify flow_msg_mover "$(variant flow_msg mover \
            's/^  LIMIT_B : 2;/  LIMIT_B : 1;/; s/^  LIMIT_C : 1;/  LIMIT_C : 2;/')" pass
        verify flow_msg_noclaim "$(variant flow_msg noclaim \
            's/^  FIX_CLAIM : true;/  FIX_CLAIM : false;/')" \
            "no two records share a slot"
        verify flow_msg_norehome "$(variant flow_msg norehome \
            's/^  FIX_REHOME : true;/  FIX_REHOME : false;/')" \
            "memory and cache hold the newest version"
        verify flow_msg_noclear "$(variant flow_msg noclear \
            's/^  FIX_CLEAR : true;/  FIX_CLEAR : false;/')" \
            "every live record has exactly one home"
        ;;
    flow_pipe)
        verify flow_pipe "$src/flow_pipe.m" pass
        verify flow_pipe_window "$(variant flow_pipe window \
            's/^  FIX_WINDOW : true;/  FIX_WINDOW : false;/')" \
            "every request reads the newest record"
        ;;
    *)
        echo "unknown model $model"
        exit 2
        ;;
    esac
done

exit $status
