#!/bin/bash
# Run mutants from the mutant table
set -uo pipefail

table=${MUTANTS_TABLE:-dv/mutants/table.tsv}
limit=${MUTANTS_TIMEOUT:-1800}
verilator=${VERILATOR:-verilator}
root=$(pwd)
[ -f "$table" ] || { echo "no mutant table $table"; exit 1; }

# Lint the design, errors only
builds() {
    "$verilator" --lint-only -Wno-fatal -Wno-lint -Wno-style -f rtl/cw_rma.f --top-module cw_rma \
        >"$1" 2>&1
}

# Record a result in the table
record() {
    awk -F'\t' -v OFS='\t' -v id="$1" -v result="$2" '$1 == id { $7 = result } { print }' \
        "$table" >"$table.new" && mv "$table.new" "$table"
}

# Check the unmutated tree first, so that a broken tree is not read as build errors
mkdir -p build/mutants
if ! builds build/mutants/baseline.log; then
    echo "unmutated design does not build, see build/mutants/baseline.log"
    exit 1
fi

killed=0
survived=0
other=0
rows=$(awk -F'\t' '$1 ~ /^[0-9]+$/' "$table")
while IFS=$'\t' read -r id file line old new test result; do
    [ -n "$id" ] || continue
    if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
        continue
    fi
    dir=build/mutants/$id
    echo "mutant $id: $file:$line, test $test"

    # Copy the tree without build output and history
    rm -rf "$dir"
    mkdir -p "$dir"
    tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$dir" -xf -

    # Apply the one-line change
    if ! OLD=$old NEW=$new perl -i -ne '
        if ($. == '"$line"') {
            my $pos = index($_, $ENV{OLD});
            if ($pos < 0) { $gone = 1 } else { substr($_, $pos, length $ENV{OLD}) = $ENV{NEW} }
        }
        print;
        END { exit($gone ? 3 : 0) }' "$dir/$file"; then
        echo "  line gone"
        record "$id" "line gone"
        other=$((other + 1))
        continue
    fi

    # Build, then run the test
    if ! (cd "$dir" && builds lint.log); then
        echo "  build error"
        record "$id" "build error"
        other=$((other + 1))
        continue
    fi
    # shellcheck disable=SC2086
    (cd "$dir" && timeout "$limit" make $test BUILD=build >test.log 2>&1)
    status=$?

    # Classify the run. A testbench watchdog fails the test and kills the mutant, but a
    # wall-clock time-out or a build error is no kill.
    if [ $status -eq 0 ]; then
        outcome=survived
        survived=$((survived + 1))
    elif [ $status -eq 124 ]; then
        outcome="wall-clock time-out"
        other=$((other + 1))
    elif grep -q "Exiting due to" "$dir/test.log"; then
        outcome="build error"
        other=$((other + 1))
    else
        outcome=killed
        killed=$((killed + 1))
    fi
    echo "  $outcome"
    record "$id" "$outcome"
done <<<"$rows"

echo "$killed killed, $survived survived, $other not counted"
