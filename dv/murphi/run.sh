#!/bin/sh
# usage: dv/murphi/run.sh [flow_msg|flow_pipe|seg_msg|seg_plan]...
set -eu

root=$(cd "$(dirname "$0")/../.." && pwd)
src=$root/dv/murphi
out=${CRO_BUILD:-$root/build}/model
mkdir -p "$out"
status=0

# verify NAME MODEL EXPECTED [THREADS]: EXPECTED is "pass" or the invariant that must fail
verify() {
    name=$1
    model=$2
    expected=$3
    threads=${4:-2}
    log=$out/$name.log

    rumur --threads "$threads" --pack-state off "$model" -o "$out/$name.c" >/dev/null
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
        if grep -q -E "\"$expected\" failed|Assertion failed: .*: $expected\$|^[[:space:]]*$expected\$" "$log"; then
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

models=${*:-flow_msg flow_pipe seg_msg seg_plan}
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
    seg_msg)
        verify seg_msg "$src/seg_msg.m" pass
        verify seg_msg_first "$(variant seg_msg first \
            's/^  LAST_WINS : true;/  LAST_WINS : false;/')" pass
        verify seg_msg_wide "$(variant seg_msg wide \
            's/^  UNITS : 4;/  UNITS : 5;/')" pass
        verify seg_msg_pub0 "$(variant seg_msg pub0 \
            's/^  PUBLISH : 2;/  PUBLISH : 0;/')" \
            "a drain finds an entry for every byte before its stop" 1
        verify seg_msg_pub1 "$(variant seg_msg pub1 \
            's/^  PUBLISH : 2;/  PUBLISH : 1;/')" \
            "a drain finds an entry for every byte before its stop" 1
        verify seg_msg_pub3 "$(variant seg_msg pub3 \
            's/^  PUBLISH : 2;/  PUBLISH : 3;/')" \
            "a drain finds an entry for every byte before its stop" 1
        verify seg_msg_norule4 "$(variant seg_msg norule4 \
            's/^  FIX_RULE4 : true;/  FIX_RULE4 : false;/')" \
            "a compare reads the buffered byte" 1
        verify seg_msg_nodeorder "$(variant seg_msg nodeorder \
            's/^  FIX_NODE_ORDER : true;/  FIX_NODE_ORDER : false;/')" \
            "a drain finds an entry for every byte before its stop" 1
        verify seg_msg_nowalk "$(variant seg_msg nowalk \
            's/^  FIX_WALK : true;/  FIX_WALK : false;/')" \
            "an overlap walk reads the current index node" 1
        verify seg_msg_noside "$(variant seg_msg noside \
            's/^  FIX_SIDE : true;/  FIX_SIDE : false;/')" \
            "bytes are delivered in order, each once" 1
        verify seg_msg_nogen "$(variant seg_msg nogen \
            's/^  FIX_GEN : true;/  FIX_GEN : false;/')" \
            "drain-done is for a running drain" 1
        verify seg_msg_nodying "$(variant seg_msg nodying \
            's/^  FIX_DYING : true;/  FIX_DYING : false;/')" \
            "every block is freed" 1
        # FIN on one flow of four packets; the full run fills both entries with a range of one byte
        fin='s/^  FIN : false;/  FIN : true;/; s/^  PACKETS_OLD : 3;/  PACKETS_OLD : 4;/; s/^  PACKETS_NEW : 1;/  PACKETS_NEW : 0;/'
        full='s/^  RANGE : 2;/  RANGE : 1;/; s/^  SEGMENTS : 2;/  SEGMENTS : 1;/'
        verify seg_msg_fin "$(variant seg_msg fin "$fin")" pass
        verify seg_msg_full "$(variant seg_msg full "$fin; $full")" pass
        verify seg_msg_noclose "$(variant seg_msg noclose \
            's/^  FIX_CLOSE : true;/  FIX_CLOSE : false;/')" \
            "an entry that ends at the in-order point stays within its field range" 1
        verify seg_msg_nofinwindow "$(variant seg_msg nofinwindow \
            "$fin; s/^  FIX_FIN_WINDOW : true;/  FIX_FIN_WINDOW : false;/")" \
            "every accepted byte is delivered before the stream end" 1
        verify seg_msg_nofinend "$(variant seg_msg nofinend \
            "$fin; s/^  FIX_FIN_END : true;/  FIX_FIN_END : false;/")" \
            "a FIN that the in-order point reaches ends the stream" 1
        verify seg_msg_noopen "$(variant seg_msg noopen \
            "$fin; s/^  FIX_OPEN : true;/  FIX_OPEN : false;/")" \
            "a stream end reaches the scanner only for a stream that began" 1
        # admission alone, with the dying table and the spill queue at one entry
        admit='s/^  ADMIT : false;/  ADMIT : true;/; s/^  DATA : true;/  DATA : false;/'
        verify seg_msg_admit "$(variant seg_msg admit "$admit")" pass 1
        verify seg_msg_dyingroom "$(variant seg_msg dyingroom \
            "$admit; s/^  FIX_DYING_ROOM : true;/  FIX_DYING_ROOM : false;/")" deadlock 1
        verify seg_msg_spillroom "$(variant seg_msg spillroom \
            "$admit; s/^  FIX_SPILL_ROOM : true;/  FIX_SPILL_ROOM : false;/")" deadlock 1
        ;;
    seg_plan)
        verify seg_plan "$src/seg_plan.m" pass
        verify seg_plan_long "$(variant seg_plan long \
            's/^  PLANS : 3;/  PLANS : 6;/')" pass
        verify seg_plan_wait "$(variant seg_plan wait \
            's/^  AT_ONCE : true;/  AT_ONCE : false;/')" pass
        verify seg_plan_noorder "$(variant seg_plan noorder \
            's/^  FIX_ORDER : true;/  FIX_ORDER : false;/')" \
            "the leaf header is written in creation order" 1
        verify seg_plan_noorderwait "$(variant seg_plan noorderwait \
            's/^  FIX_ORDER : true;/  FIX_ORDER : false;/; s/^  AT_ONCE : true;/  AT_ONCE : false;/')" \
            deadlock 1
        verify seg_plan_noqueue "$(variant seg_plan noqueue \
            's/^  FIX_QUEUE : true;/  FIX_QUEUE : false;/')" \
            "the leaf header is written in creation order" 1
        verify seg_plan_latejob "$(variant seg_plan latejob \
            's/^  JOB_AT_HEAD : true;/  JOB_AT_HEAD : false;/')" \
            "the leaf header is written in creation order" 1
        ;;
    *)
        echo "unknown model $model"
        exit 2
        ;;
    esac
done

exit $status
