#!/usr/bin/env bash
# ============================================================================
# mutants_draw.sh
# Draw one-line RTL mutants for a unit
# ============================================================================
#
# Usage: scripts/mutants_draw.sh <unit> <rows> <test>
# Lines come from rtl/<unit>/*.sv (packages, checkers and binds excluded),
# half from control logic. Rows are appended to dv/mutants/mutants.tsv and
# lines already in the table are never drawn again.

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

if [ $# -ne 3 ]; then
  echo "usage: $0 <unit> <rows> <test>" >&2
  exit 2
fi
unit=$1
rows=$2
test_name=$3
TABLE=dv/mutants/mutants.tsv
WORK=build/mutants/draw
mkdir -p "$WORK"

[ -d "rtl/$unit" ] || { echo "no rtl/$unit" >&2; exit 2; }
[ -d "dv/unit/$test_name" ] || { echo "no dv/unit/$test_name" >&2; exit 2; }
[ -f "$TABLE" ] || printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >"$TABLE"

# Fixed random stream, the same for every run with the same key
random_source() {
  openssl enc -aes-256-ctr -pass pass:"scn-mutants-$1" -nosalt </dev/zero 2>/dev/null
}

# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------

# Name and perl substitution, applied to the first match on the line
OPERATORS=(
  'eq_to_ne         s/ == / != /'
  'ne_to_eq         s/ != / == /'
  'land_to_lor      s/ && / || /'
  'lor_to_land      s/ \|\| / && /'
  'and_to_or        s/ & / | /'
  'or_to_and        s/ \| / & /'
  'add_to_sub       s/ \+ / - /'
  'sub_to_add       s/ - / + /'
  'lt_to_le         s/ < / <= /'
  'ge_to_gt         s/ >= / > /'
  'gt_to_ge         s/ > / >= /'
  'flip_zero        s/1'"'"'b0/1'"'"'b1/'
  'flip_one         s/1'"'"'b1/1'"'"'b0/'
  'invert_if        s/\bif \((.*)\)( begin)?$/if (!($1))$2/'
  'swap_ternary     s/\? ([^:?;]+) : ([^:?;]+);$/? $2 : $1;/'
)

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------

# file, line and class (control or data) of every line in an always block or
# assign, skipping comments and reset lines; control lines name a condition
# or handshake
find "rtl/$unit" -maxdepth 1 -name '*.sv' ! -name '*_pkg.sv' ! -name '*_chk.sv' \
  ! -name '*_binds.sv' | sort >"$WORK/files"
[ -s "$WORK/files" ] || { echo "no RTL files in rtl/$unit" >&2; exit 2; }

xargs perl -ne '
  next if /^\s*\/\// || /\brst_n\b/;
  if (/^\s*always(_ff|_comb|_latch)?\b/) { $inside = 1; $depth = 0; $opened = 0; }
  my $opens = () = /\bbegin\b/g;
  my $closes = () = /\bend\b/g;
  my $class = "";
  if ($inside) {
    $class = /\b(if|case|state|valid|ready|enable)/ ? "control" : "data";
  } elsif (/^\s*assign\b/) {
    $class = "data";
  }
  print "$ARGV\t$.\t$class\n" if $class ne "";
  if ($inside) {
    $depth += $opens - $closes;
    $opened = 1 if $opens > 0;
    $inside = 0 if ($opened && $depth <= 0) || (!$opened && /;\s*$/);
  }
  if (eof) { close ARGV; $inside = 0; }
' <"$WORK/files" >"$WORK/lines"

# Keep lines that at least one operator changes and that the table lacks
: >"$WORK/candidates"
while IFS=$'\t' read -r file line class; do
  if cut -f3,4 "$TABLE" | grep -qxF "$file"$'\t'"$line"; then
    continue
  fi
  text=$(sed -n "${line}p" "$file")
  for entry in "${OPERATORS[@]}"; do
    expression=${entry#* }
    expression=${expression#"${expression%%[! ]*}"}
    if [ "$(printf '%s' "$text" | perl -pe "$expression")" != "$text" ]; then
      printf '%s\t%s\t%s\n' "$file" "$line" "$class" >>"$WORK/candidates"
      break
    fi
  done
done <"$WORK/lines"

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

control_rows=$(((rows + 1) / 2))
data_rows=$((rows - control_rows))
{
  grep -P '\tcontrol$' "$WORK/candidates" |
    shuf --random-source=<(random_source "$unit-control") -n "$control_rows" || true
  grep -P '\tdata$' "$WORK/candidates" |
    shuf --random-source=<(random_source "$unit-data") -n "$data_rows" || true
} >"$WORK/drawn"

drawn=$(wc -l <"$WORK/drawn")
if [ "$drawn" -lt "$rows" ]; then
  echo "only $drawn candidate lines left in rtl/$unit" >&2
fi

next_id=$(awk -F'\t' 'NR > 1 { sub(/^M/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 1 }' \
  "$TABLE")

while IFS=$'\t' read -r file line class; do
  text=$(sed -n "${line}p" "$file")
  applicable=()
  for entry in "${OPERATORS[@]}"; do
    expression=${entry#* }
    expression=${expression#"${expression%%[! ]*}"}
    if [ "$(printf '%s' "$text" | perl -pe "$expression")" != "$text" ]; then
      applicable+=("$expression")
    fi
  done
  id=$(printf 'M%03d' "$next_id")
  pick=$(seq 0 $((${#applicable[@]} - 1)) | shuf --random-source=<(random_source "$id") -n 1)
  mutated=$(printf '%s' "$text" | perl -pe "${applicable[$pick]}")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$text" "$mutated" \
    "$test_name" >>"$TABLE"
  printf '%s %s:%s (%s)\n' "$id" "$file" "$line" "$class"
  next_id=$((next_id + 1))
done <"$WORK/drawn"
