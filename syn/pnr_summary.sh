#!/usr/bin/env bash
# Layout results table

set -u

pnr_dir=$1
shift
failed=0

# Read one figure from a key-value file, empty when missing
figure() {
  [ -f "$1" ] && awk -v key="$2" '$1 == key { print $2; exit }' "$1"
}

# Check that a figure is a number
is_number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?$ ]]
}

printf '%-8s %8s %7s %8s %9s %9s %9s %9s %7s %5s %8s %5s  %s\n' unit cells macros latency \
  "setup WC" "hold WC" "setup BC" "hold BC" routed drc minutes cores result
for unit in "$@"; do
  run=$pnr_dir/$unit/run.txt
  summary=$pnr_dir/$unit/summary.txt
  problems=()

  # Collect the figures
  status=$(figure "$run" flow_status)
  minutes=$(figure "$run" minutes)
  cores=$(figure "$run" cores)
  drc=$(figure "$run" drc)
  cells=$(figure "$summary" cells)
  macros=$(figure "$summary" macros)
  latency=$(figure "$summary" port_latency)
  routed=$(figure "$summary" routed)
  slacks=()
  for key in setup_WC hold_WC setup_BC hold_BC; do
    slacks+=("$(figure "$summary" $key)")
  done

  # Judge the unit
  [ -f "$run" ] || problems+=("no run record")
  [ "${status:-1}" = 0 ] || problems+=("flow failed")
  [ -f "$summary" ] || problems+=("no timing summary")
  is_number "${cells:-}" || problems+=("no cell count")
  for index in 0 1 2 3; do
    value=${slacks[$index]}
    if ! is_number "$value"; then
      problems+=("slack not parsed")
    elif awk -v v="$value" 'BEGIN { exit !(v < 0) }'; then
      problems+=("negative slack")
    fi
  done
  [ "${routed:-}" = 1 ] || problems+=("not routed")
  if ! is_number "${drc:-}"; then
    problems+=("no DRC report")
  elif [ "$drc" -gt 0 ]; then
    problems+=("DRC violations")
  fi

  if [ ${#problems[@]} -eq 0 ]; then
    result=PASS
  else
    result="FAIL ($(printf '%s\n' "${problems[@]}" | awk '!seen[$0]++' | paste -sd ',' - | sed 's/,/, /g'))"
    failed=1
  fi
  printf '%-8s %8s %7s %8s %9s %9s %9s %9s %7s %5s %8s %5s  %s\n' "cw_$unit" "${cells:--}" \
    "${macros:--}" "${latency:--}" "${slacks[0]:--}" "${slacks[1]:--}" "${slacks[2]:--}" \
    "${slacks[3]:--}" "$([ "${routed:-}" = 1 ] && echo yes || echo no)" "${drc:--}" \
    "${minutes:--}" "${cores:--}" "$result"
done

exit $failed
