#!/bin/bash
# Mutant equivalence proof
set -uo pipefail

if [ $# -ne 2 ]; then
    echo "usage: scripts/mutant_equiv.sh PROOF_SCRIPT OUT_DIR (run from the mutant copy)"
    exit 2
fi
script=$1
out=$2
yosys=${YOSYS:-yosys}
abc=${YOSYS_ABC:-yosys-abc}
mkdir -p "$out"

# Print one section of the proof script without comments
section() {
    awk -v name="[$1]" '/^\[/ { on = ($0 == name); next } on && !/^[[:space:]]*#/ && NF' "$script"
}

# Registers named gold-nomatch stay sequential, every other register is cut
kept=$(awk '$1 == "gold-nomatch" { print $2 }' "$script")
kept_set=""
if [ -n "$kept" ]; then
    for name in $kept; do
        kept_set="$kept_set w:$name"
    done
    for _ in $(echo "$kept" | sed 1d); do
        kept_set="$kept_set %u"
    done
    kept_set="$kept_set %ci1 t:\$dff %i"
fi

# Write the Yosys commands of one side. The boxed submodules become ports, so both sides share
# their outputs and compare their inputs. Enables and resets are unmapped before the registers
# are cut, because a cut register would otherwise hide a changed reset value. A box derived at
# its instance parameters is named \$paramod..., so it is taken out of the internal cell types.
side() {
    local internal="t:\$* t:\$paramod* %d"
    section "$1"
    echo "write_json $out/$1.json"
    echo "memory_map"
    echo "async2sync"
    echo "dffunmap"
    echo "select -assert-none t:\$*ff* t:\$*latch* %u $internal %i t:\$dff %d"
    echo "expose -evert c:* $internal %d"
    if [ -n "$kept" ]; then
        echo "select -set kept $kept_set"
        echo "select -list @kept"
        echo "expose -evert-dff t:\$dff @kept %d"
    else
        echo "expose -evert-dff t:\$dff"
    fi
    echo "rename -top $1"
    echo "design -stash $1"
}

# Build the miter of the two sides
{
    side gold
    side gate
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "miter -equiv -flatten gold gate miter"
    echo "hierarchy -top miter"
    echo "flatten"
    echo "opt -fast"
    echo "techmap"
    echo "opt -fast"
    echo "dffunmap"
    echo "setundef -undriven -zero"
    echo "setundef -init -zero"
    echo "aigmap"
    echo "opt_clean"
    echo "stat"
    echo "write_aiger -zinit $out/miter.aig"
} >"$out/miter.ys"

echo "equiv: building the miter of $(basename "$script")"
if ! TMPDIR=/tmp "$yosys" -q -l "$out/miter.log" "$out/miter.ys" >/dev/null 2>&1; then
    echo "equiv: FAIL, Yosys could not build the miter: $(grep -m1 ERROR "$out/miter.log")"
    exit 1
fi

# Refuse a box whose ports are not at the widths of its instance, because the high bits of a
# wider instance port would go unchecked
for name in gold gate; do
    if ! python3 "$(dirname "$0")/box_widths.py" "$out/$name.json" >"$out/$name-boxes.log"; then
        echo "equiv: FAIL, the $name side boxes a port at another width than its instance:"
        grep -v ' boxed cells, ' "$out/$name-boxes.log" | head -n 5
        exit 1
    fi
    echo "equiv: $name side, $(tail -n 1 "$out/$name-boxes.log")"
done

header=$(head -n 1 "$out/miter.aig")
echo "equiv: miter $header (aig M I L O A), kept registers: $(echo ${kept:-none})"

# Prove with ABC. dprove runs CEC when no register is left and sequential equivalence otherwise.
TMPDIR=/tmp "$abc" -c "read_aiger $out/miter.aig; dprove" >"$out/abc.log" 2>&1
verdict=$(grep -E '^(UNSATISFIABLE|SATISFIABLE|Networks are |UNDECIDED)' "$out/abc.log" | tail -n 1)
echo "equiv: ${verdict:-no verdict from ABC}"
case $verdict in
UNSATISFIABLE* | "Networks are equivalent"*) exit 0 ;;
*) exit 1 ;;
esac
