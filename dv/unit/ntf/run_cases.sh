#!/bin/sh
# Notification engine case runner

binary=$1
logs=$2
shift 2
mkdir -p "$logs"

passed=0
failed=0

echo "running $# cases"
for spec in "$@"; do
    name=${spec%%:*}
    seed=${spec#*:}
    log=$logs/$name-$seed.log
    printf '%-16s seed %-4s ' "$name" "$seed"
    coverage=${CW_COV_DIR:+"+verilator+coverage+file+$CW_COV_DIR/ntf-$name-$seed.dat"}
    if timeout "${NTF_TIMEOUT:-600}" "$binary" +TEST="$name" +SEED="$seed" \
        +verilator+seed+"$seed" +verilator+rand+reset+2 $coverage >"$log" 2>&1 \
        && grep -q "^PASS $name" "$log"; then
        passed=$((passed + 1))
        echo "pass"
    else
        failed=$((failed + 1))
        echo "fail, log $log"
        grep -E "ERROR|Assertion|%Error|watchdog" "$log" | head -5 | sed 's/^/    /'
    fi
    grep -E "per cycle|cycles$|^entries|^records|^write errors|^holdoff MSIs" "$log" | sort -u | sed 's/^/    /'
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
