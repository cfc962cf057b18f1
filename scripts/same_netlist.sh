#!/bin/bash
# Same-netlist check against a git revision
set -uo pipefail

rev=${1:?usage: same_netlist.sh REV [OUT_DIR]}
out=${2:-build/same_netlist}
yosys=${YOSYS:-yosys}
abc=${YOSYS_ABC:-yosys-abc}
mode=${SAME_NETLIST_MODE:-equiv}
unit=${SAME_NETLIST_UNIT:-}
reduced=${SAME_NETLIST_REDUCED:-0}
macros=${SAME_NETLIST_MACROS:-0}
path_map=${SAME_NETLIST_MAP:-}
read_args=${SAME_NETLIST_READ_ARGS:-}
root=$(pwd)
scripts=$root/scripts

say() { echo "[same-netlist] $*"; }
fail() { say "FAIL: $*"; exit 2; }

case $mode in
equiv | text) ;;
*) fail "SAME_NETLIST_MODE must be equiv or text, not $mode" ;;
esac
if [ "$mode" = text ] && [ -n "$path_map" ]; then
    fail "SAME_NETLIST_MAP needs SAME_NETLIST_MODE=equiv"
fi

rm -rf "$out"
mkdir -p "$out/ref"
out=$(cd "$out" && pwd)
git archive "$rev" rtl syn | tar -C "$out/ref" -xf - || fail "cannot export $rev"

# Print the top, defines and sources of one tree from its own syn/config.mk
sources() {
    make -s --no-print-directory -C "$1" -f syn/config.mk CW_UNIT="$unit" CW_REDUCED="$reduced" \
        --eval 'cw_sources:
	@echo "top $(DESIGN_NAME)"
	@echo "include $(VERILOG_INCLUDE_DIRS)"
	@echo "rtl $(CW_RTL_FILES)"
	@echo "reduced $(CW_PNR_DEFINES)"
	@echo "macro_files $(VERILOG_FILES) $(foreach macro,$(CW_MACROS),$(CW_ROOT)/syn/models/$(macro).v)"
	@echo "macro_defines $(VERILOG_DEFINES)"' cw_sources
}

# Write the read_slang line of one tree
read_line() {
    local listing
    listing=$(sources "$1") || return 1
    field() { echo "$listing" | sed -n "s/^$1 //p"; }
    local top files defines
    top=$(field top)
    if [ "$macros" = 1 ]; then
        files=$(field macro_files)
        defines=$(field macro_defines)
    else
        files=$(field rtl)
        defines=$(field reduced)
    fi
    [ -n "$top" ] && [ -n "$files" ] || return 1
    echo "read_slang $defines $read_args -I$(field include) $files --top $top"
    echo "hierarchy -check -top $top"
}

say "reference $rev, top ${unit:+cw_}${unit:-cw_rma}, reduced $reduced, macros $macros, mode $mode"
read_ref=$(read_line "$out/ref") || fail "cannot read the sources of $rev from its syn/config.mk"
read_new=$(read_line "$root") || fail "cannot read the sources of the tree from syn/config.mk"
say "reference: ${read_ref%%$'\n'*}"
say "tree: ${read_new%%$'\n'*}"

# Run one Yosys script in a tree
run_yosys() {
    (cd "$1" && TMPDIR=/tmp nice -n 10 "$yosys" -q -l "$2.log" -s "$2.ys" >/dev/null 2>&1) ||
        fail "Yosys failed or was stopped in $1: $(grep -m1 ERROR "$2.log")"
}

# Compare statement by statement
if [ "$mode" = text ]; then
    for side in ref new; do
        tree=$root
        lines=$read_new
        if [ "$side" = ref ]; then
            tree=$out/ref
            lines=$read_ref
        fi
        printf '%s\nproc\nopt_clean\nwrite_rtlil %s\n' "$lines" "$out/$side.il" >"$out/$side.ys"
        say "elaborating the $side netlist"
        run_yosys "$tree" "$out/$side"
        python3 "$scripts/rtlil_norm.py" "$out/$side.il" >"$out/${side}_netlist.txt" ||
            fail "cannot read $out/$side.il"
    done
    lines=$(wc -l <"$out/new_netlist.txt")
    if cmp -s "$out/ref_netlist.txt" "$out/new_netlist.txt"; then
        say "PASS: $lines statements, the same as $rev"
        exit 0
    fi
    diff "$out/ref_netlist.txt" "$out/new_netlist.txt" >"$out/diff.txt"
    say "FAIL: the netlist differs from $rev ($(grep -c '^[<>]' "$out/diff.txt") lines, see $out/diff.txt)"
    exit 1
fi

# Cut every register and memory into ports named after it
# Registers are cut before any opt_clean, because opt_clean would name a register after an
# output port it drives, and that choice changes when the hierarchy changes.
for side in ref new; do
    lines=$read_new
    [ "$side" = ref ] && lines=$read_ref
    cat >"$out/$side.ys" <<EOF
$lines
proc
flatten
memory_collect
dffunmap
select -assert-none t:\$*ff* t:\$*latch* %u t:\$dff %d
select -assert-none t:* t:\$* %d
select t:\$dff t:\$mem_v2 %u
write_rtlil -selected $out/${side}_state.il
select -clear
rename -hide w:* t:\$dff %x:+[Q] t:\$dff %d %d
expose -evert-dff t:\$dff
expose -evert t:\$mem_v2
delete t:\$scopeinfo
opt_clean
write_rtlil $out/${side}_cut.il
EOF
done

# Run both sides at once
run_pair() {
    run_yosys "$1" "$out/ref$2" &
    local ref_job=$!
    run_yosys "$3" "$out/new$2" &
    local new_job=$!
    wait $ref_job || exit 2
    wait $new_job || exit 2
}
say "elaborating and cutting both netlists"
run_pair "$out/ref" "" "$root"

# Map moved paths of the reference
if [ -n "$path_map" ]; then
    say "path map: $path_map"
fi
python3 "$scripts/netlist_map.py" rename "$out/ref_cut.il" "$out/ref_mapped.il" "$path_map" ||
    fail "the path map does not apply to $rev"
python3 "$scripts/netlist_map.py" rename "$out/new_cut.il" "$out/new_mapped.il" "" >/dev/null ||
    fail "cannot read $out/new_cut.il"

# Compare the registers, memories and ports
python3 "$scripts/netlist_map.py" state "$out/ref_state.il" "$path_map" >"$out/ref_state.txt" &&
    python3 "$scripts/netlist_map.py" state "$out/new_state.il" "" >"$out/new_state.txt" ||
    fail "cannot list the registers and memories"
python3 "$scripts/netlist_map.py" ports "$out/ref_mapped.il" >"$out/ref_ports.txt"
python3 "$scripts/netlist_map.py" ports "$out/new_mapped.il" >"$out/new_ports.txt"
registers=$(grep -c '^register' "$out/new_state.txt")
memories=$(grep -c '^memory' "$out/new_state.txt")
say "$registers register cells, $memories memories, $(wc -l <"$out/new_ports.txt") ports after cutting"
for list in state ports; do
    if ! cmp -s "$out/ref_$list.txt" "$out/new_$list.txt"; then
        diff "$out/ref_$list.txt" "$out/new_$list.txt" >"$out/${list}_diff.txt"
        say "FAIL: the $list lists differ ($(grep -c '^[<>]' "$out/${list}_diff.txt") lines, see $out/${list}_diff.txt), first ones:"
        grep '^[<>]' "$out/${list}_diff.txt" | head -n 10
        exit 1
    fi
done

# Lower each side to an AIG with named inputs and outputs
for side in ref new; do
    cat >"$out/${side}_aig.ys" <<EOF
read_rtlil $out/${side}_mapped.il
setundef -zero
opt
wreduce
opt_clean
techmap
opt -fast
aigmap
opt_clean
setundef -zero
select -assert-none t:* t:\$_AND_ t:\$_NOT_ %u %d
write_aiger -symbols $out/$side.aig
EOF
done
# Lower one side at a time, because each can take 2 GB on the full design
for side in ref new; do
    say "lowering the $side netlist"
    run_yosys "$out" "$out/${side}_aig"
done
say "reference $(head -n 1 "$out/ref.aig"), tree $(head -n 1 "$out/new.aig") (aig M I L O A)"

# Prove with ABC, pairing inputs and outputs by name
# Only an explicit proof passes. An undecided or failed ABC run fails the check.
TMPDIR=/tmp nice -n 10 "$abc" -c "cec -T 1800 $out/ref.aig $out/new.aig" >"$out/abc.log" 2>&1
verdict=$(grep -E '^Networks are ' "$out/abc.log" | tail -n 1)
case $verdict in
"Networks are equivalent"*)
    say "PASS: equivalent to $rev, $registers register cells and $memories memories matched by name"
    exit 0
    ;;
"Networks are NOT EQUIVALENT"*)
    say "FAIL: not equivalent to $rev, see $out/abc.log"
    exit 1
    ;;
*)
    say "FAIL: ABC did not decide (${verdict:-no verdict}), see $out/abc.log"
    exit 2
    ;;
esac
