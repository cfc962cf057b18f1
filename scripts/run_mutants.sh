#!/bin/bash
# Mutant runner
set -uo pipefail

table=${MUTANTS_TABLE:-dv/mutants/table.tsv}
quick=${MUTANTS_QUICK:-dv/mutants/quick.tsv}
out=${MUTANTS_OUT:-build/mutants}
verilator=${VERILATOR:-verilator}
eqy=${EQY:-eqy}
prover=${MUTANTS_PROVER:-abc}
cores=$(nproc 2>/dev/null || echo 2)
jobs=${MUTANTS_JOBS:-$cores}
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1
root=$(pwd)
base=$out/baseline
max_waivers=2

# Keep the outer make's job server away from the builds in the copies
unset MAKEFLAGS MFLAGS MAKELEVEL

# Share one compiler cache between the copies, so each build compiles only what its fault changed
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

# Print the table row of one mutant
row_of() {
    awk -F'\t' -v id="$1" '$1 == id { print; exit }' "$table"
}

# Print the quickest killing test of one mutant, empty when it has none or quick tests are off
quick_of() {
    [ "${MUTANTS_QUICK_OFF:-0}" = 1 ] && return
    [ -f "$quick" ] || return
    awk -F'\t' -v id="$1" '$1 == id { print $2; exit }' "$quick"
}

# Copy the tree without build output and history, keeping the file times to the nanosecond
copy_tree() {
    rm -rf "$2"
    mkdir -p "$2"
    tar -C "$1" --exclude=./build --exclude=./.git --format=posix -cf - . | tar -C "$2" -xf -
}

# Lint the design, errors only
lint_design() {
    (cd "$1" && "$verilator" --lint-only -Wno-fatal -Wno-lint -Wno-style -f rtl/cw_rma.f \
        --top-module cw_rma >lint.log 2>&1)
}

# Build the testbench a test needs. The copies use the coverage builds of make test, so after
# make test their unchanged objects come from the compiler cache.
build_for() {
    local dir=$1 test=$2 target
    case $test in
    unit-test | unit-test:*) target=cov-unit-build ;;
    tlb-test | tlb-test:*) target=cov-tlb-build ;;
    ntf-test | ntf-test:*) target=cov-ntf-build ;;
    tb:*) target=cov-tb-build ;;
    *) return 2 ;;
    esac
    (cd "$dir" && make --no-print-directory "$target" >>"build-$target.log" 2>&1)
}

# Run one named test in a built copy. Prints the first failure line, returns 0 on a pass,
# 124 on a wall-clock time-out and 1 on a failure. A unit test may name one case
# (unit-test:<case>:<seed>), which runs alone.
run_test() {
    local dir=$1 test=$2 limit=$3 log=$4 name seed status cases=()
    case $test in
    unit-test* | tlb-test* | ntf-test*)
        case $test in
        unit-test:*) cases=("UNIT_CASES=${test#*:}") ;;
        tlb-test:*) cases=("TLB_CASES=${test#*:}") ;;
        ntf-test:*) cases=("NTF_CASES=${test#*:}") ;;
        esac
        mkdir -p "$dir/build/cov/data"
        (cd "$dir" && CW_COV_DIR=$(pwd)/build/cov/data timeout "$limit" \
            make --no-print-directory "cov-${test%%:*}" "${cases[@]}") >"$log" 2>&1
        status=$?
        [ $status -eq 124 ] && return 124
        if [ $status -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed$' "$log"; then
            return 0
        fi
        grep -m1 -E 'fail|ERROR|Error|Assertion|watchdog' "$log" | cut -c1-160
        return 1
        ;;
    tb:*:*)
        name=${test#tb:}
        seed=${name#*:}
        name=${name%%:*}
        mkdir -p "$dir/build/cov/data"
        # End the run at its first error, which already decides the row
        (cd "$dir" && timeout "$limit" build/cov/tb/obj/Vcw_tb_top +TEST="$name" +SEED="$seed" \
            +ERROR_LIMIT=1 +verilator+seed+"$seed" +verilator+rand+reset+2 \
            +verilator+coverage+file+build/cov/data/"$name-$seed.dat") >"$log" 2>&1
        status=$?
        [ $status -eq 124 ] && return 124
        if [ $status -eq 0 ] && grep -q "^PASS $name" "$log" && ! grep -q '^FAIL' "$log"; then
            return 0
        fi
        {
            grep -m1 -E '^FAIL|ERROR|Error|Assertion|watchdog' "$log" || echo "exit $status, no PASS line"
        } | cut -c1-160
        return 1
        ;;
    esac
    echo "unknown test $test"
    return 1
}

# Time limit for a test, from its unmutated run time
limit_for() {
    local seconds
    if [ -n "${MUTANTS_TIMEOUT:-}" ]; then
        echo "$MUTANTS_TIMEOUT"
        return
    fi
    seconds=$(awk -v t="$1" '$1 == t { print $2; exit }' "$out/baseline/times")
    seconds=${seconds:-300}
    echo $((seconds * 5 > 300 ? seconds * 5 : 300))
}

# Run one test on the unmutated tree and record its time and exit status
baseline_test() {
    local test=$1 start detail status
    start=$(date +%s)
    detail=$(run_test "$base" "$test" "${MUTANTS_TIMEOUT:-1200}" "$base/logs/${test//:/_}.log")
    status=$?
    printf '%s\t%s\t%s\n' "$test" "$(($(date +%s) - start))" "$status" >>"$base/times"
    if [ $status -eq 0 ]; then
        echo "baseline: $test passes in $(($(date +%s) - start)) s"
    else
        echo "baseline: $test FAILS on the unmutated tree (exit $status) $detail"
    fi
}

# Run a test on the unmutated tree unless it has run there, for a row whose quick test missed.
# Fails if the test fails on the unmutated tree.
ensure_baseline() {
    (
        flock 9
        if ! awk -F'\t' -v t="$1" '$1 == t { found = 1 } END { exit !found }' "$base/times"; then
            build_for "$base" "$1" && baseline_test "$1" >/dev/null
        fi
    ) 9>"$base/lock"
    awk -F'\t' -v t="$1" '$1 == t && $3 == 0 { ok = 1 } END { exit !ok }' "$base/times"
}

# Copy the unmutated tree with the coverage testbenches of make test. The copy keeps the file
# times, so make rebuilds a testbench there only if a source changed after it was built.
copy_baseline() {
    local binary
    copy_tree "$root" "$base"
    for binary in build/cov/tb/obj/Vcw_tb_top build/cov/unit/obj/Vcw_req_tb \
        build/cov/tlb_unit/obj/Vcw_tlb_tb build/cov/ntf_unit/obj/Vcw_ntf_tb build/cov/tb/flags.txt; do
        if [ -f "$binary" ]; then
            mkdir -p "$base/$(dirname "$binary")"
            cp -p "$binary" "$base/$binary"
        fi
    done
    mkdir -p "$base/logs"
    : >"$base/times"
}

# Copy the tree for one row and keep the unmutated file beside it for a proof
copy_with_gold() {
    copy_tree "$root" "$1"
    mkdir -p "$1/gold/$(dirname "$2")"
    cp "$root/$2" "$1/gold/$2"
}

# Replace the old text on one line of a file, fail if the line no longer holds it
mutate() {
    OLD=$3 NEW=$4 perl -i -ne '
        if ($. == '"$2"') {
            my $pos = index($_, $ENV{OLD});
            if ($pos < 0) { $gone = 1 } else { substr($_, $pos, length $ENV{OLD}) = $ENV{NEW} }
        }
        print;
        END { exit($gone ? 3 : 0) }' "$1" 2>/dev/null
}

# Run one mutant, leave its result line in its directory
run_one() {
    local id=$1 row file line old new test result proof dir start outcome detail status added limit
    local quick_test ran missed=""
    row=$(row_of "$id")
    IFS=$'\t' read -r _ file line old new test result proof <<<"$row"
    ran=$test
    dir=$out/$id
    start=$(date +%s)
    copy_with_gold "$dir" "$file"

    # Apply the one-line change. Only a proof row is linted, because the build of a test row
    # stops on a fault that does not build.
    outcome=""
    detail=""
    if ! mutate "$dir/$file" "$line" "$old" "$new"; then
        outcome="line gone"
        detail="$file:$line no longer holds the old text"
    elif [ "${proof%% *}" = eqy ] && ! lint_design "$dir"; then
        outcome="build error"
        detail=$(grep -m1 '%Error' "$dir/lint.log" | cut -c1-160)
    elif [ "${proof%% *}" = eqy ] && [ "$prover" = eqy ]; then
        # Prove the mutant equivalent with eqy instead of running its test
        if (cd "$dir" && TMPDIR=/tmp "$eqy" -f -j 2 -d eqy "$root/${proof#eqy }" >eqy.log 2>&1) &&
            [ -f "$dir/eqy/PASS" ]; then
            outcome=equivalent
            detail="eqy ${proof#eqy }"
        else
            outcome="proof failed"
            detail=$(grep -m1 -E 'ERROR|FAIL|Error' "$dir/eqy.log" | cut -c1-160)
            detail=${detail:-see $dir/eqy.log}
        fi
    elif [ "${proof%% *}" = eqy ]; then
        # Prove the mutant equivalent with a miter and ABC instead of running its test
        if (cd "$dir" && bash "$root/scripts/mutant_equiv.sh" "$root/${proof#eqy }" equiv >equiv.log 2>&1); then
            outcome=equivalent
            detail="miter of ${proof#eqy }, $(grep -m1 -o 'kept registers: .*' "$dir/equiv.log")"
        else
            outcome="proof failed"
            detail=$(grep -E '^equiv: ' "$dir/equiv.log" | tail -n 1 | cut -c1-160)
            detail=${detail:-see $dir/equiv.log}
        fi
    else
        # Try the quickest killing test first, a kill there settles the row
        quick_test=$(quick_of "$id")
        if [ -n "$quick_test" ] && [ "$quick_test" != "$test" ]; then
            if ! build_for "$dir" "$quick_test"; then
                outcome="build error"
                detail=$(grep -h -m1 '%Error' "$dir"/build/*/build.log 2>/dev/null | head -1 | cut -c1-160)
            else
                limit=$(limit_for "$quick_test")
                detail=$(run_test "$dir" "$quick_test" "$limit" "$dir/quick.log")
                status=$?
                case $status in
                0) detail="" ;;
                124) detail="$quick_test stopped after $limit s" ;;
                *)
                    outcome=killed
                    ran=$quick_test
                    ;;
                esac
                [ -n "$outcome" ] || missed="quick test $quick_test ${detail:-passes}, "
            fi
        fi
    fi
    if [ -n "$outcome" ]; then
        :
    elif ! build_for "$dir" "$test"; then
        outcome="build error"
        detail=$(grep -h -m1 '%Error' "$dir"/build/*/build.log 2>/dev/null | head -1 | cut -c1-160)

        # A tool killed from outside, as by the kernel when memory runs out, says nothing of the fault
        if grep -qs 'threw signal' "$dir"/build/*/build.log; then
            outcome="build killed"
        fi
    elif ! ensure_baseline "$test"; then
        outcome="baseline failure"
        detail="$missed$test fails on the unmutated tree"
    else
        limit=$(limit_for "$test")
        detail=$(run_test "$dir" "$test" "$limit" "$dir/test.log")
        status=$?
        case $status in
        0) outcome=survived ;;
        124)
            outcome="wall-clock time-out"
            detail="$test stopped after $limit s"
            ;;
        *) outcome=killed ;;
        esac
        detail="$missed$detail"

        # Give a survivor its added test
        added=${proof#test }
        if [ "$outcome" = survived ] && [ "${proof%% *}" = test ]; then
            ran=$added
            if ! build_for "$dir" "$added"; then
                outcome="added test build error"
                detail="$added does not build on the mutant"
            elif ! ensure_baseline "$added"; then
                outcome="baseline failure"
                detail="$added fails on the unmutated tree"
            else
                limit=$(limit_for "$added")
                detail=$(run_test "$dir" "$added" "$limit" "$dir/added.log")
                status=$?
                case $status in
                0) outcome=survived ;;
                124)
                    outcome="wall-clock time-out"
                    detail="$added stopped after $limit s"
                    ;;
                *) outcome=killed ;;
                esac
                detail="${missed}survived $test, added test $added: ${detail:-passes}"
            fi
        fi
    fi

    # Drop the compiled testbench, each copy holds about 200 MB of it
    rm -rf "$dir"/build/cov/*/obj

    # Record and show the result
    printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$ran" "$outcome" "$(($(date +%s) - start))" "$detail" \
        >"$dir/result.tsv"
    printf 'mutant %-3s %-26s %-20s %4s s  %s\n' "$id" "$ran" "$outcome" \
        "$(($(date +%s) - start))" "$detail"
}

if [ "${1:-}" = --one ]; then
    run_one "$2"
    exit 0
fi

# Run candidate tests on one mutant, in the order given, and print the time of each and whether
# it kills the mutant. This is how the entries of the quick test file are measured.
if [ "${1:-}" = --measure ]; then
    id=$2
    shift 2
    IFS=$'\t' read -r _ file line old new test result proof <<<"$(row_of "$id")"
    dir=$out/measure-$id
    copy_with_gold "$dir" "$file"
    if ! mutate "$dir/$file" "$line" "$old" "$new"; then
        echo "measure $id: $file:$line no longer holds the old text"
        exit 1
    fi
    [ -f "$base/times" ] || copy_baseline
    for candidate in "$@"; do
        if ! build_for "$dir" "$candidate"; then
            echo "measure $id: $candidate does not build"
            continue
        fi
        if ! ensure_baseline "$candidate"; then
            echo "measure $id: $candidate fails on the unmutated tree"
            continue
        fi
        start=$(date +%s.%N)
        detail=$(run_test "$dir" "$candidate" "$(limit_for "$candidate")" "$dir/${candidate//:/_}.log")
        status=$?
        seconds=$(awk -v s="$start" -v e="$(date +%s.%N)" 'BEGIN { printf "%.1f", e - s }')
        case $status in
        0) verdict=passes ;;
        124) verdict="times out" ;;
        *) verdict=kills ;;
        esac
        printf 'measure %s\t%s\t%s\t%s s\t%s\n' "$id" "$candidate" "$verdict" "$seconds" "$detail"
    done
    rm -rf "$dir"/build/cov/*/obj
    exit 0
fi

# Check that a proof script fails on the fault of a killed row. Each argument is ID:SCRIPT.
if [ "${1:-}" = --control ]; then
    shift
    failed=0
    for pair in "$@"; do
        id=${pair%%:*}
        script=${pair#*:}
        IFS=$'\t' read -r _ file line old new test result proof <<<"$(row_of "$id")"
        dir=$out/control-$id
        copy_with_gold "$dir" "$file"
        if ! mutate "$dir/$file" "$line" "$old" "$new"; then
            echo "control $id: $file:$line no longer holds the old text"
            failed=1
            continue
        fi
        (cd "$dir" && bash "$root/scripts/mutant_equiv.sh" "$root/$script" equiv >equiv.log 2>&1)
        status=$?
        verdict=$(grep -E '^equiv: ' "$dir/equiv.log" | tail -n 1)
        # Accept only a counterexample, never a miter that failed to build
        if [ $status -ne 0 ] && echo "$verdict" | grep -Eq 'equiv: (SATISFIABLE|Networks are not equivalent|Networks are NOT EQUIVALENT)'; then
            echo "control $id with $script: refuted as it must be ($verdict)"
        else
            echo "control $id with $script: FAIL, the proof did not refute the fault ($verdict)"
            failed=1
        fi
    done
    exit $failed
fi

[ -f "$table" ] || { echo "no mutant table $table"; exit 1; }
mkdir -p "$out"

# Read the rows to run
ids=()
if [ $# -gt 0 ]; then
    ids=("$@")
else
    mapfile -t ids < <(awk -F'\t' '$1 ~ /^[0-9]+$/ { print $1 }' "$table")
fi
[ ${#ids[@]} -gt 0 ] || { echo "no mutant rows in $table"; exit 1; }

# Check the rows, their proofs and the waivers
bad=0
waivers=0
tests=()
for id in "${ids[@]}"; do
    row=$(row_of "$id")
    if [ -z "$row" ]; then
        echo "mutant $id is not in $table"
        bad=1
        continue
    fi
    IFS=$'\t' read -r _ file line old new test result proof <<<"$row"
    quick_test=$(quick_of "$id")
    case $quick_test in
    "" | unit-test | tlb-test | ntf-test | unit-test:*:* | tlb-test:*:* | ntf-test:*:* | tb:*:*) ;;
    *)
        echo "mutant $id: unknown quick test '$quick_test'"
        bad=1
        ;;
    esac
    case $proof in
    "") tests+=("${quick_test:-$test}") ;;
    "test "*)
        if [ -n "$quick_test" ]; then
            tests+=("$quick_test")
        else
            tests+=("$test" "${proof#test }")
        fi
        case ${proof#test } in
        unit-test | tlb-test | ntf-test | tb:*:*) ;;
        *)
            echo "mutant $id: unknown added test '${proof#test }'"
            bad=1
            ;;
        esac
        ;;
    "eqy "*)
        if [ ! -f "${proof#eqy }" ]; then
            echo "mutant $id: proof script ${proof#eqy } is missing"
            bad=1
        elif grep -Eq '^\s*use\s+sat\b' "${proof#eqy }"; then
            # The sat strategy of eqy passes designs whose registers differ
            echo "mutant $id: ${proof#eqy } uses the sat strategy, which is not a proof here"
            bad=1
        fi
        ;;
    waived:*)
        tests+=("${quick_test:-$test}")
        if [ -z "$(echo "${proof#waived:}" | tr -d '[:space:]')" ]; then
            echo "mutant $id: waiver without a reason"
            bad=1
        fi
        ;;
    *)
        echo "mutant $id: unknown proof or waiver '$proof'"
        bad=1
        ;;
    esac
    case $test in
    unit-test | tlb-test | ntf-test | tb:*:*) ;;
    *)
        echo "mutant $id: unknown test '$test'"
        bad=1
        ;;
    esac
done
waivers=$(awk -F'\t' '$1 ~ /^[0-9]+$/ && $8 ~ /^waived:/' "$table" | wc -l)
if [ "$waivers" -gt "$max_waivers" ]; then
    echo "$waivers mutants are waived, at most $max_waivers may be"
    bad=1
fi
[ $bad -eq 0 ] || exit 1
mapfile -t tests < <(printf '%s\n' "${tests[@]}" | grep . | sort -u)

# Check the unmutated tree, so that a broken tree is not read as build errors or kills
echo "baseline: copying and linting the unmutated tree"
copy_baseline
if ! lint_design "$base"; then
    echo "baseline: the unmutated design does not build, see $base/lint.log"
    exit 1
fi

# Build each testbench the rows need
targets=()
printf '%s\n' "${tests[@]}" | grep -q '^unit-test' && targets+=(unit-test)
printf '%s\n' "${tests[@]}" | grep -q '^tlb-test' && targets+=(tlb-test)
printf '%s\n' "${tests[@]}" | grep -q '^ntf-test' && targets+=(ntf-test)
printf '%s\n' "${tests[@]}" | grep -q '^tb:' && targets+=(tb:any:0)
for test in "${targets[@]}"; do
    echo "baseline: building the ${test%%:*} testbench"
    build_for "$base" "$test" &
done
failed=0
for _ in "${targets[@]}"; do
    wait -n || failed=1
done
if [ $failed -ne 0 ]; then
    echo "baseline: a testbench does not build on the unmutated tree, see $base/build-*.log"
    exit 1
fi

# Run every named test unmutated. A test that fails here would kill every mutant of its rows.
if [ ${#tests[@]} -gt 0 ]; then
    echo "baseline: running ${#tests[@]} tests, $jobs at a time"
    export -f baseline_test run_test
    export base
    printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'baseline_test "$1"' _ {}
    if awk -F'\t' '$3 != 0 { bad = 1 } END { exit !bad }' "$base/times"; then
        echo "baseline: the rows of a failing test mean nothing, fix the tree or the test first"
        exit 1
    fi
fi

# Run the mutants, each in its own copy
echo "running ${#ids[@]} mutants, $jobs at a time"
start=$(date +%s)
for id in "${ids[@]}"; do
    rm -f "$out/$id/result.tsv"
done

# Start the longest rows first, so no core is left with a long row at the end. The two-node
# rows rebuild the largest testbench, the unit rows a small one, and a proof takes about a minute.
for id in "${ids[@]}"; do
    IFS=$'\t' read -r _ file line old new test result proof <<<"$(row_of "$id")"
    quick_test=$(quick_of "$id")
    test=${quick_test:-$test}
    seconds=$(awk -F'\t' -v t="$test" '$1 == t { print $2; exit }' "$base/times")
    case $proof:$test in
    eqy*) echo "3 0 $id" ;;
    *:unit-test* | *:tlb-test* | *:ntf-test*) echo "2 ${seconds:-0} $id" ;;
    *) echo "1 ${seconds:-0} $id" ;;
    esac
done | sort -s -k1,1n -k2,2nr | cut -d' ' -f3 | xargs -P "$jobs" -n 1 bash "$0" --one

# Collect the results in table order
results=$out/results.tsv
printf 'id\ttest\tresult\tseconds\tdetail\n' >"$results"
killed=0
survived=0
other=0
failed=0
equivalent=0
waived=0
for id in "${ids[@]}"; do
    IFS=$'\t' read -r _ file line old new test result proof <<<"$(row_of "$id")"
    if [ ! -f "$out/$id/result.tsv" ]; then
        printf '%s\t%s\tnot run\t0\t\n' "$id" "$test" >>"$results"
        echo "mutant $id was not run"
        other=$((other + 1))
        failed=1
        continue
    fi
    cat "$out/$id/result.tsv" >>"$results"
    outcome=$(cut -f3 "$out/$id/result.tsv")
    case $outcome in
    killed) killed=$((killed + 1)) ;;
    equivalent)
        survived=$((survived + 1))
        equivalent=$((equivalent + 1))
        ;;
    survived)
        survived=$((survived + 1))
        if [ "${proof%%:*}" = waived ]; then
            waived=$((waived + 1))
        elif [ "${proof%% *}" = test ]; then
            echo "mutant $id survived $test and its added test ${proof#test }"
            failed=1
        else
            echo "mutant $id survived $test with no proof, waiver or added test"
            failed=1
        fi
        ;;
    "proof failed")
        other=$((other + 1))
        echo "mutant $id: the equivalence proof did not pass, see $out/$id/eqy.log"
        failed=1
        ;;
    "build error" | "line gone")
        other=$((other + 1))
        echo "mutant $id: $outcome, the row must leave the table"
        failed=1
        ;;
    *)
        other=$((other + 1))
        echo "mutant $id: $outcome, not a kill"
        failed=1
        ;;
    esac
done

echo "$killed killed, $survived survived, $other not counted"
echo "$equivalent proved equivalent, $waived waived, $(($(date +%s) - start)) s for the mutants, results in $results"
exit $failed
