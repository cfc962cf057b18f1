#!/usr/bin/env bash
# Top-level regression runner
set -u

build_dir=${1:-build/tb}
build_command=${2:-make tb-build}
list=${3:-dv/tests/cases/regression.txt}
known=dv/tests/known_issues.txt
binary=$build_dir/obj/Vcw_tb_top
jobs=${TB_JOBS:-$(nproc)}
timeout_seconds=${TB_TIMEOUT:-600}
mkdir -p "$build_dir/logs"
export build_dir binary timeout_seconds

# A list line is a test name, a seed and optional plusargs. Runs that differ only in their plusargs
# keep their own log and coverage file through a tag made of the plusargs' letters and digits.
run_tag() {
  printf '%s' "$1" | tr -cs 'A-Za-z0-9' '_' | sed 's/^_//; s/_$//'
}

run_label() {
  local tag
  tag=$(run_tag "$3")
  echo "$1.$2${tag:+.$tag}"
}
export -f run_tag run_label

# Build once
build_ok=1
if ! $build_command; then
  echo "testbench build failed"
  build_ok=0
fi

# Run the tests one per core, with a coverage file per run when CW_COV_DIR is set
run_one() {
  local name seed extra label log coverage=() args=()
  read -r name seed extra <<< "$1"
  read -r -a args <<< "$extra"
  label=$(run_label "$name" "$seed" "$extra")
  log=$build_dir/logs/$label.log
  [ -n "${CW_COV_DIR:-}" ] &&
    coverage=(+verilator+coverage+file+"$CW_COV_DIR/tb-${label//./-}.dat")
  timeout "$timeout_seconds" "$binary" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 "${coverage[@]}" "${args[@]}" > "$log" 2>&1
  local rc=$?
  echo $rc > "$log.rc"
  echo "  finished $name seed $seed${extra:+ $extra} (exit $rc)"
}
export -f run_one

if [ "$build_ok" = 1 ]; then
  echo "running $(grep -cv '^\s*\(#\|$\)' "$list") tests, $jobs at a time"
  grep -v '^\s*#' "$list" | grep -v '^\s*$' |
    xargs -d '\n' -n 1 -P "$jobs" bash -c 'run_one "$0"'
fi

# Report one line per test
echo
passed=0
failed=0
unexpected=0
while read -r name seed extra; do
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  log=$build_dir/logs/$(run_label "$name" "$seed" "$extra").log
  shown="$seed${extra:+ $extra}"
  status=FAIL
  detail="did not run"
  if [ "$build_ok" = 1 ] && [ -f "$log" ]; then
    rc=$(cat "$log.rc" 2>/dev/null || echo 1)
    if [ "$rc" = 0 ] && grep -q "^PASS $name" "$log" && ! grep -q "^FAIL" "$log"; then
      status=PASS
      detail=""
    else
      detail="exit $rc, $(grep -m1 -E 'ERROR|Error|FAIL|Assertion' "$log" | cut -c1-150)"
    fi
    perf=$(grep '^PERF' "$log" | sed 's/^PERF //' | paste -sd ';' -)
    [ -n "$perf" ] && detail="$detail${detail:+ | }$perf"
  fi
  reason=$(awk -v t="$name" '$1 == t { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null)
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    printf '%-20s seed %-3s PASS %s\n' "$name" "$shown" "$detail"
  else
    failed=$((failed + 1))
    if [ -n "$reason" ]; then
      printf '%-20s seed %-3s FAIL (known: %s) %s\n' "$name" "$shown" "$reason" "$detail"
    else
      unexpected=$((unexpected + 1))
      printf '%-20s seed %-3s FAIL %s\n' "$name" "$shown" "$detail"
    fi
  fi
done < "$list"

echo "$passed passed, $failed failed"
[ "$unexpected" = 0 ]
