#!/bin/sh
# Requester unit case runner

binary=$1
logs=$2
known=$3
shift 3
mkdir -p "$logs"

passed=0
failed=0
unexpected=0

for spec in "$@"; do
    name=${spec%%:*}
    seed=${spec#*:}
    log=$logs/$name-$seed.log
    printf '%-20s seed %-4s ' "$name" "$seed"

    # Run one case, a wall-clock time-out counts as a failure
    coverage=${CW_COV_DIR:+"+verilator+coverage+file+$CW_COV_DIR/req-$name-$seed.dat"}
    if timeout 1200 "$binary" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 $coverage >"$log" 2>&1 && grep -q "^PASS $name" "$log"; then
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
    grep -E "rate .* per cycle" "$log" | sed 's/^/    /'
done

echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
