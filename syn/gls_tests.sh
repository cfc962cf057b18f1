#!/usr/bin/env bash
# Gate-level test runs

set -u

binary=$1
log_dir=$2
list=$3
timeout_seconds=${GLS_TIMEOUT:-3600}
mkdir -p "$log_dir"

# Read the runs, one per line: test name, seed and optional plusargs
mapfile -t runs < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')
if [ "${#runs[@]}" = 0 ]; then
  echo "[gls] FAIL: no test in $list"
  exit 1
fi
echo "[gls] running ${#runs[@]} tests on the netlist, one at a time"

# Run each test, so that a slow or failing one does not hide the others
passed=0
failed=0
summary=()
for run in "${runs[@]}"; do
  read -r name seed extra <<< "$run"
  read -r -a args <<< "${extra:-}"
  log=$log_dir/$name.$seed.log
  echo "[gls] running $name seed $seed"
  start=$(date +%s)
  timeout "$timeout_seconds" "$binary" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 "${args[@]}" > "$log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  { grep -B2 -m1 -E '^(PASS|FAIL)' "$log" || tail -3 "$log"; } | sed 's/^/    /'
  if [ "$status" = 0 ] && grep -q "^PASS $name\$" "$log" && ! grep -q '^FAIL' "$log"; then
    passed=$((passed + 1))
    summary+=("$(printf '%-20s seed %-3s PASS in %s s' "$name" "$seed" "$seconds")")
  else
    failed=$((failed + 1))
    summary+=("$(printf '%-20s seed %-3s FAIL (exit %s) in %s s, see %s' "$name" "$seed" "$status" \
      "$seconds" "$log")")
  fi
done

# Report one line per test
for line in "${summary[@]}"; do echo "[gls] $line"; done
if [ "$failed" = 0 ]; then
  echo "[gls] PASS: $passed tests on the synthesized netlist"
else
  echo "[gls] FAIL: $failed of $((passed + failed)) tests on the synthesized netlist"
  exit 1
fi
