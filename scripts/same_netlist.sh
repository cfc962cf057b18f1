#!/bin/bash
# Compare the elaborated netlist of the working tree with that of a git revision.
# Usage: scripts/same_netlist.sh REV [OUT_DIR]
# Both trees are read by Yosys (read_slang, hierarchy, proc, opt_clean) and dumped as RTLIL;
# the dumps are compared statement by statement with source locations removed. Exit 0 when
# they are the same, 1 when they differ, 2 when a step could not run.
set -uo pipefail

rev=${1:?usage: same_netlist.sh REV [OUT_DIR]}
out=${2:-build/same_netlist}
yosys=${YOSYS:-yosys}
# Extra read_slang options, for example -DCW_ASAP7_MACROS to compare the macro build
read_args=${SAME_NETLIST_READ_ARGS:-}
root=$(pwd)

rm -rf "$out"
mkdir -p "$out/ref"
git archive "$rev" rtl | tar -C "$out/ref" -xf - || { echo "[same-netlist] FAIL: cannot export $rev"; exit 2; }

dump() {
    (cd "$1" && TMPDIR=/tmp "$yosys" -q -l "$2.log" -p \
        "read_slang $read_args -f rtl/cw_rma.f --top cw_rma; hierarchy -check -top cw_rma; proc; opt_clean; write_rtlil $2.il") ||
        { echo "[same-netlist] FAIL: yosys failed in $1, see $2.log"; exit 2; }
    python3 "$root/scripts/rtlil_norm.py" "$2.il" >"$2.txt" || { echo "[same-netlist] FAIL: cannot read $2.il"; exit 2; }
}

dump "$out/ref" "$(cd "$out" && pwd)/ref_netlist"
dump "$root" "$(cd "$out" && pwd)/new_netlist"
lines=$(wc -l <"$out/new_netlist.txt")
if cmp -s "$out/ref_netlist.txt" "$out/new_netlist.txt"; then
    echo "[same-netlist] PASS: $lines statements, the same as $rev"
    exit 0
fi
diff "$out/ref_netlist.txt" "$out/new_netlist.txt" >"$out/diff.txt"
echo "[same-netlist] FAIL: the netlist differs from $rev ($(grep -c '^[<>]' "$out/diff.txt") lines, see $out/diff.txt)"
exit 1
