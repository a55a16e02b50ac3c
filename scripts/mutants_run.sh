#!/usr/bin/env bash
# ============================================================================
# mutants_run.sh
# Apply each mutant to a tree copy and run its test
# ============================================================================
#
# Usage: scripts/mutants_run.sh [id ...]
# A mutant is killed when its test fails, the testbench watchdog included.
# A build error is "nobuild" and a wall-clock timeout is not a kill.
# Survivors may be waived in dv/mutants/waivers.tsv (id, reason), two at most.

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

TABLE=dv/mutants/mutants.tsv
WAIVERS=dv/mutants/waivers.tsv
WORK=build/mutants
JOBS=${JOBS:-$(nproc)}
MAX_WAIVED=2

# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------

# copy_tree <dir>: the work tree without build products and history
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$1"
}

run_one() {
  local id=$1 file line old new test dir result status
  IFS=$'\t' read -r _ _ file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  dir=$WORK/$id
  copy_tree "$dir"

  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    status="gone"
  else
    OLD_LINE=$line NEW_TEXT=$new awk '
      FNR == ENVIRON["OLD_LINE"] { print ENVIRON["NEW_TEXT"]; next }
      { print }
    ' "$file" >"$dir/$file"
    (cd "$dir" && scripts/run_tests.sh "$test" >run.log 2>&1)
    result=$(cat "$dir/build/unit/$test/result" "$dir/build/top/$test/result" 2>/dev/null ||
      true)
    result=${result:-NOBUILD no result}
    case "$result" in
      PASS) status="survived" ;;
      NOBUILD*) status="nobuild" ;;
      *"wall-clock timeout"*) status="timeout" ;;
      FAIL*) status="killed" ;;
      *) status="nobuild" ;;
    esac
  fi
  echo "$status" >"$dir/status"
  rm -rf "$dir/build/unit/$test/obj" "$dir/build/top/obj"
}

if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  exit 0
fi

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------

if [ ! -f "$TABLE" ] || [ "$(head -1 "$TABLE" | cut -f1)" != "id" ]; then
  echo "missing or malformed $TABLE"
  echo "0 passed, 1 failed"
  exit 1
fi

if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(awk -F'\t' 'NR > 1 && $1 != "" { print $1 }' "$TABLE")
fi

failed=0

# Every test named in the table must pass on the unchanged tree first,
# otherwise every mutant would count as killed
mapfile -t tests < <(for id in "${ids[@]}"; do
  awk -F'\t' -v id="$id" '$1 == id { print $7 }' "$TABLE"
done | sort -u)
if [ ${#tests[@]} -gt 0 ]; then
  copy_tree "$WORK/base"
  if ! (cd "$WORK/base" && scripts/run_tests.sh "${tests[@]}" >run.log 2>&1); then
    echo "baseline failed, see $WORK/base/run.log"
    failed=1
  fi
fi

if [ "$failed" -eq 0 ] && [ ${#ids[@]} -gt 0 ]; then
  printf '%s\n' "${ids[@]}" | xargs -P "$JOBS" -I{} "$0" --one {}
fi

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

killed=0
survived=0
nobuild=0
waived=0
printf '%-6s %-10s %-32s %6s  %-16s %s\n' id status file line test note
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ _ file line _ _ test < <(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  status=$(cat "$WORK/$id/status" 2>/dev/null || echo "not-run")
  note=""
  case "$status" in
    killed) killed=$((killed + 1)) ;;
    survived | timeout)
      survived=$((survived + 1))
      note=$(awk -F'\t' -v id="$id" '$1 == id { print "waived: " $2 }' "$WAIVERS" 2>/dev/null)
      [ -n "$note" ] && waived=$((waived + 1))
      ;;
    *) nobuild=$((nobuild + 1)) ;;
  esac
  printf '%-6s %-10s %-32s %6s  %-16s %s\n' "$id" "$status" "$file" "$line" "$test" "$note"
done

echo "$killed killed, $survived survived, $nobuild nobuild"
if [ "$waived" -gt "$MAX_WAIVED" ]; then
  echo "more than $MAX_WAIVED survivors waived"
fi

# Waived survivors count as passed; others, nobuild and gone rows fail
passed=$((killed + waived))
failed=$((failed + survived - waived + nobuild))
[ "$waived" -gt "$MAX_WAIVED" ] && failed=$((failed + waived - MAX_WAIVED)) &&
  passed=$((passed - waived + MAX_WAIVED))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
