#!/bin/sh
# Translation unit case runner

# Run one case, a wall-clock time-out counts as a failure
if [ "$1" = "--one" ]; then
    binary=$2
    log=$3/$4.log
    name=${4%%-*}
    seed=${4##*-}
    coverage=${CW_COV_DIR:+"+verilator+coverage+file+$CW_COV_DIR/tlb-$name-$seed.dat"}
    if timeout "${TLB_TIMEOUT:-900}" "$binary" +test="$name" +seed="$seed" \
        +verilator+seed+"$seed" +verilator+rand+reset+2 $coverage >"$log" 2>&1 \
        && grep -q "^PASS $name" "$log"; then
        echo pass >"$log.result"
    else
        echo fail >"$log.result"
    fi
    echo "  finished $name seed $seed"
    exit 0
fi

binary=$1
logs=$2
known=$3
shift 3
mkdir -p "$logs"

passed=0
failed=0
unexpected=0

# Run the cases, two at a time unless TLB_JOBS says otherwise
echo "running $# cases"
for spec in "$@"; do
    rm -f "$logs/${spec%%:*}-${spec#*:}.log.result"
    echo "${spec%%:*}-${spec#*:}"
done | xargs -P "${TLB_JOBS:-2}" -I{} sh "$0" --one "$binary" "$logs" {}

# Report each case in list order
for spec in "$@"; do
    name=${spec%%:*}
    seed=${spec#*:}
    log=$logs/$name-$seed.log
    printf '%-28s seed %-4s ' "$name" "$seed"
    if [ "$(cat "$log.result" 2>/dev/null)" = pass ]; then
        passed=$((passed + 1))
        echo "pass"
    else
        failed=$((failed + 1))
        if grep -Eq "^($name|$name:$seed)[[:space:]]" "$known" 2>/dev/null; then
            echo "fail (known issue)"
        else
            unexpected=$((unexpected + 1))
            echo "fail, log $log"
            grep -E "ERROR|Assertion|%Error|watchdog" "$log" | head -5 | sed 's/^/    /'
        fi
    fi

    # Show measured figures
    grep -E "hit latency|hit under miss|misses: peak|per cycle|took no results|pages filled|inv_done [0-9]+ cycles|after each reset" "$log" \
        | sed 's/^/    /'
done

echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
