#!/bin/bash
# Draw mutant lines into the mutant table
set -euo pipefail

if [ $# -lt 2 ]; then
    echo "usage: scripts/mutants.sh COUNT UNIT..."
    exit 1
fi
count=$1
shift
units=("$@")
seed=${MUTANTS_SEED:-30}
table=${MUTANTS_TABLE:-dv/mutants/table.tsv}

# Mutation operators, tried in turn from the one the mutant id selects
operators=$(
    cat <<'PERL'
use strict;
use warnings;

my @operators = (
    \&invert_condition, \&swap_equality, \&constant_step, \&swap_and_or,
    \&reset_value,      \&swap_mux,      \&swap_plus_minus,
);

sub invert_condition {
    my ($t) = @_;
    return $t =~ s/^((?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?)$/$1!($2)$3/ ? $t : undef;
}

sub swap_equality {
    my ($t) = @_;
    return $t =~ s/(?<![=!<>])(==|!=)(?!=)/$1 eq '==' ? '!=' : '=='/e ? $t : undef;
}

sub constant_step {
    my ($t) = @_;
    if ($t =~ /(\d+)'([dh])([0-9a-fA-F_]+)/) {
        my ($width, $base, $digits) = ($1, $2, $3);
        (my $clean = $digits) =~ s/_//g;
        my $value = $base eq 'd' ? $clean : hex($clean);
        my $limit = $width >= 32 ? 2**32 : 2**$width;
        my $new = $value == 0 ? 1 : $value - 1;
        $new = $new % $limit;
        my $text = $base eq 'd' ? $new : sprintf('%x', $new);
        $t =~ s/\Q$width'$base$digits\E/$width'$base$text/;
        return $t;
    }
    return $t =~ s/(?<![\w'.])(\d+)(?![\w'.])/$1 == 0 ? 1 : $1 - 1/e ? $t : undef;
}

sub swap_and_or {
    my ($t) = @_;
    return $t =~ s/(&&|\|\|)/$1 eq '&&' ? '||' : '&&'/e ? $t : undef;
}

# A constant assigned to a register is a reset or load value
sub reset_value {
    my ($t) = @_;
    return undef unless $t =~ /^\w+_reg(?:\[[^\]]*\])?\s*<=\s*(.+);$/;
    return $t if $t =~ s/<=\s*'0;/<= '1;/ || $t =~ s/<=\s*'1;/<= '0;/;
    return $t if $t =~ s/<=\s*(\d+)'b0;/"<= $1'b" . ('0' x ($1 - 1)) . "1;"/e;
    return $t if $t =~ s/<=\s*(\d+)'b1;/<= $1'b0;/;
    return undef;
}

sub swap_mux {
    my ($t) = @_;
    return $t =~ s/\?\s*([^:?;]+?)\s*:\s*([^:?;]+?)\s*;/? $2 : $1;/ ? $t : undef;
}

sub swap_plus_minus {
    my ($t) = @_;
    return $t =~ s/ ([+-]) / $1 eq '+' ? ' - ' : ' + '/e ? $t : undef;
}

sub applies {
    my ($t) = @_;
    for my $op (@operators) {
        my $new = $op->($t);
        return 1 if defined $new && $new ne $t;
    }
    return 0;
}

sub is_control {
    my ($t) = @_;
    return 1 if $t =~ /^(?:end\s+)?(?:else\s+)?if\s*\(|^case[zx]?\s*\(|\?/;
    return 1 if $t =~ /^(?:assign\s+)?(\w+)(?:\[[^\]]*\])?\s*<?=/
        && $1 =~ /valid|ready|state|enable|_en(?:_|$)|busy|full|empty|last|head|tail|abort|err|grant|sel|done|stall|hold|flush|credit|push|pop|fire|start|issue|load|count/;
    return 0;
}

my $mode = shift @ARGV;

if ($mode eq 'candidates') {
    my $table = shift @ARGV;
    my $changed_list = shift @ARGV;
    my %taken;
    my %changed;
    if ($changed_list ne '') {
        open(my $fh, '<', $changed_list) or die "cannot read $changed_list\n";
        while (<$fh>) {
            chomp;
            $changed{$_} = 1;
        }
    }
    if (open(my $fh, '<', $table)) {
        while (<$fh>) {
            my @f = split /\t/;
            $taken{"$f[1]:$f[2]"} = 1 if @f > 2;
        }
    }
    for my $file (@ARGV) {
        open(my $fh, '<', $file) or die "cannot read $file\n";
        my $in_body = 0;
        while (my $line = <$fh>) {
            chomp $line;
            (my $t = $line) =~ s/^\s+|\s+$//g;
            if (!$in_body) {
                $in_body = 1 if $t =~ /^\)\s*;/;
                next;
            }
            next if $t eq '' || $t =~ m{^(//|/\*|\*|`)};
            next if $t =~ /^(wire|reg|logic|input|output|localparam|parameter|integer|genvar|module|endmodule)\b/;
            # A loop header fault gives a loop without end, which does not elaborate
            next if $t =~ /^for\s*\(/;
            next if $t =~ m{//} || $t =~ /\t/;
            next if $taken{"$file:$."};
            next if $changed_list ne '' && !$changed{"$file:$."};
            next unless applies($t);
            printf "%s\t%s\t%d\t%s\n", is_control($t) ? 'control' : 'other', $file, $., $t;
        }
    }
} elsif ($mode eq 'mutate') {
    my ($id, $t) = @ARGV;
    for my $i (0 .. $#operators) {
        my $op = $operators[($id + $i) % @operators];
        my $new = $op->($t);
        if (defined $new && $new ne $t) {
            print "$new\n";
            exit 0;
        }
    }
    die "no operator applies to: $t\n";
} else {
    die "usage: mutant_ops.pl candidates TABLE CHANGED FILE... | mutate ID TEXT\n";
}
PERL
)

# Start the table
if [ ! -f "$table" ]; then
    mkdir -p "$(dirname "$table")"
    {
        printf '# Deliberate test bugs. Each row is applied only to a copy of the tree in build/mutants/<id>/ and run against its test.\n'
        printf 'id\tfile\tline\told text\tnew text\ttest\tresult\tsurvivor\n'
    } >"$table"
fi

# Collect the RTL files of the landed units, less the excluded ones
files=()
for unit in "${units[@]}"; do
    while read -r entry; do
        case $entry in
        rtl/"$unit"/*.v)
            case " ${MUTANTS_EXCLUDE:-} " in
            *" $entry "*) ;;
            *) files+=("$entry") ;;
            esac
            ;;
        esac
    done <"rtl/$unit/$unit.f"
done
echo "drawing $count lines from ${#files[@]} files of: ${units[*]}"

# Give shuf a fixed byte stream
random_source() {
    perl -e 'srand($ARGV[0]); print pack("N*", map { int(rand(4294967296)) } 1 .. 262144)' "$1"
}

candidates=$(mktemp)
changed=""
trap 'rm -f "$candidates" ${changed:+"$changed"}' EXIT

# List the lines added or changed since the base commit, from the new side of each diff hunk
if [ -n "${MUTANTS_BASE:-}" ]; then
    git rev-parse --verify -q "${MUTANTS_BASE}^{commit}" >/dev/null ||
        { echo "unknown base commit $MUTANTS_BASE"; exit 1; }
    changed=$(mktemp)
    git diff -U0 "$MUTANTS_BASE" -- "${files[@]}" | awk '
        /^\+\+\+ / { file = substr($2, 3); next }
        /^@@ / {
            split($3, range, ",")
            start = substr(range[1], 2) + 0
            lines = (2 in range) ? range[2] + 0 : 1
            for (i = 0; i < lines; i++) print file ":" (start + i)
        }' >"$changed"
    echo "restricted to $(wc -l <"$changed") lines added or changed since $MUTANTS_BASE"
fi
perl -e "$operators" candidates "$table" "$changed" "${files[@]}" >"$candidates"
echo "$(grep -c '^control' "$candidates" || true) control and $(grep -c '^other' "$candidates" || true) other candidate lines"

control_count=${MUTANTS_CONTROL:-$(((count + 1) / 2))}
other_count=$((count - control_count))
next_id=$(awk -F'\t' '$1 ~ /^[0-9]+$/ && $1 + 0 > max { max = $1 + 0 } END { print max + 1 }' "$table")
draw=$(
    grep '^control' "$candidates" | shuf -n "$control_count" --random-source=<(random_source "$seed")
    grep '^other' "$candidates" | shuf -n "$other_count" --random-source=<(random_source "$((seed + 1))")
)

# Pick a fault for each line and add its row. Rows are only ever added, and a line already in
# the table is not drawn again, so earlier draws keep their ids.
while IFS=$'\t' read -r class file line text; do
    [ -n "$file" ] || continue
    new=$(perl -e "$operators" mutate "$next_id" "$text")
    unit=${file#rtl/}
    unit=${unit%%/*}
    case $unit in
    req) test=unit-test ;;
    tlb) test=tlb-test ;;
    ntf) test=ntf-test ;;
    *) test=${MUTANTS_TB_TEST:-tb:random_traffic:1} ;;
    esac
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$file" "$line" "$text" "$new" "$test" "not run" >>"$table"
    echo "  mutant $next_id ($class) $file:$line"
    next_id=$((next_id + 1))
done <<<"$draw"
echo "table: $table"
