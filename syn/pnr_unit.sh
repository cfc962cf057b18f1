#!/usr/bin/env bash
# Layout of one unit

set -u

unit=$1
work=$(realpath -m "$2")
root=$(cd "$(dirname "$0")/.." && pwd)
cores=${NUM_CORES:-2}
design=cw_$unit

# Keep the calling make's flags and variables away from the flow
unset MAKEFLAGS MFLAGS MAKELEVEL

# Lay out at the reduced sizes, which config.mk gives for the large units only
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  CW_UNIT="$unit" CW_REDUCED=1 WORK_HOME="$work" NUM_CORES="$cores" TMPDIR=/tmp)

# Start clean so no stale report is read, unless PNR_RESUME=1 continues a
# stopped run from the stage results already in its folder
resume=${PNR_RESUME:-0}
if [ "$resume" = 1 ]; then
  [ -d "$work/results" ] || { echo "[pnr] $design: FAIL: nothing to resume in $work"; exit 1; }
  rm -f "$work/run.txt" "$work/summary.txt" "$work/stages.txt" "$work/steps.txt"
  [ -f "$work/flow.log" ] && mv "$work/flow.log" "$work/flow.before_resume.log"
else
  rm -rf "$work"
fi
mkdir -p "$work"

# Run the flow to the final report
echo "[pnr] $design: layout started on $cores cores, log in $work/flow.log"
start=$(date +%s)
"${flow[@]}" finish > "$work/flow.log" 2>&1
status=$?
minutes=$(awk -v s=$(( $(date +%s) - start )) 'BEGIN { printf "%.1f", s / 60 }')
echo "flow_status $status" > "$work/run.txt"
echo "minutes $minutes" >> "$work/run.txt"
echo "cores $cores" >> "$work/run.txt"
echo "resumed $resume" >> "$work/run.txt"
echo "[pnr] $design: flow exit status $status after $minutes min"

# Report slack per corner and routing state
if [ "$status" -eq 0 ]; then
  echo "[pnr] $design: per-corner timing report"
  "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" CW_PNR_DIR="$work" \
    > "$work/report.log" 2>&1 || echo "[pnr] $design: report script failed, see $work/report.log"
fi

# Count router DRC violations
drc=$work/reports/asap7/$design/base/5_route_drc.rpt
if [ -f "$drc" ]; then
  echo "drc $(grep -c 'violation type' "$drc")" >> "$work/run.txt"
fi

# Record the wall-clock minutes of every flow stage
logs=$work/logs/asap7/$design/base
for log in "$logs"/[0-9]*.log; do
  [ -f "$log" ] || continue
  awk -v stage="$(basename "$log" .log)" '/^Elapsed time: / {
    sub(/\[.*/, "", $3)
    count = split($3, part, ":")
    seconds = 0
    for (i = 1; i <= count; i++) seconds = seconds * 60 + part[i]
    printf "%s %.1f\n", stage, seconds / 60
  }' "$log"
done > "$work/stages.txt"

# Record the commands that took a minute or more, to show where a stage spends its time
for log in "$logs"/[0-9]*.log; do
  [ -f "$log" ] || continue
  awk -v stage="$(basename "$log" .log)" '/^Took [0-9]+ seconds: / && $2 >= 60 {
    printf "%s %s %.1f\n", stage, $4, $2 / 60
  }' "$log"
done > "$work/steps.txt"

# Copy the synthesized cell count
stat=$work/reports/asap7/$design/base/synth_stat.txt
if [ -f "$stat" ]; then
  echo "synth_cells $(awk '$3 == "cells" { print $1 }' "$stat" | tail -1)" >> "$work/run.txt"
fi
exit 0
