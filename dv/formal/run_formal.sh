#!/usr/bin/env bash
# Run the SymbiYosys proofs
set -uo pipefail

build_dir=${1:-build/formal}
jobs=${FORMAL_JOBS:-2}
export TMPDIR=/tmp

mkdir -p "$build_dir"
proofs=$(ls dv/formal/*.sby 2>/dev/null | sort)
if [ -z "$proofs" ]; then
  echo "formal: no proofs in dv/formal" >&2
  exit 1
fi

# Run one proof and write its result line
run_proof() {
  local sby_file=$1
  local name
  local engine
  local mode
  local depth
  local status
  local reach
  local start
  name=$(basename "$sby_file" .sby)
  engine=$(sed -n '/^\[engines\]/{n;p;q}' "$sby_file")
  mode=$(sed -n 's/^mode *//p' "$sby_file")
  depth=$(sed -n 's/^depth *//p' "$sby_file")
  start=$(date +%s)
  if command -v sby >/dev/null 2>&1; then
    sby -f "$sby_file" -d "$build_dir/$name" >"$build_dir/$name.log" 2>&1
    status=$(awk '{print $1; exit}' "$build_dir/$name/status" 2>/dev/null)
  else
    status="NO_TOOL"
  fi
  if [ "$mode" = "prove" ]; then
    reach="full"
  else
    reach="depth ${depth:-20}"
  fi
  printf '%-16s %-10s %-8s %-10s %4ss\n' "$name" "$engine" "${status:-ERROR}" "$reach" \
    "$(($(date +%s) - start))"
  echo "${status:-ERROR}" >"$build_dir/$name.status"
}

# Keep at most the given number of proofs running
echo "formal: $(echo "$proofs" | wc -l) proofs, $jobs at a time"
for sby_file in $proofs; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_proof "$sby_file" &
done
wait

# Count the results
passed=0
failed=0
for sby_file in $proofs; do
  name=$(basename "$sby_file" .sby)
  if [ "$(cat "$build_dir/$name.status" 2>/dev/null)" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
