#!/usr/bin/env bash
# ============================================================================
# mutants_run.sh
# Apply each mutant to a tree copy and run its test
# ============================================================================
#
# Usage: scripts/mutants_run.sh [id ...]
# A mutant is killed when its test fails, the testbench watchdog included.
# A build error is "nobuild" and a wall-clock timeout is not a kill.
# A row whose line has moved is found by its old text when exactly one line
# of the file matches it whole, and a row whose old text is gone is "removed".
# A survivor with dv/mutants/eqy/<id>.eqy that eqy proves is "equivalent".
# Survivors may be waived in dv/mutants/waivers.tsv (id, reason), two at most.
# A baseline is taken from build/unit/<test>/ when that result carries the
# stamp of this tree, seed and build options, and is run otherwise.

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

TABLE=dv/mutants/mutants.tsv
WAIVERS=dv/mutants/waivers.tsv
EQY_DIR=dv/mutants/eqy
WORK=build/mutants
JOBS=${JOBS:-$(nproc)}
MAX_WAIVED=2

# Every copy compiles through the cache of this tree (scripts/run_tests.sh)
export CCACHE_DIR=${CCACHE_DIR:-$ROOT/build/ccache}

# ----------------------------------------------------------------------------
# One job
# ----------------------------------------------------------------------------

# copy_tree <dir>: the work tree without build products and history
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$1"
}

# test_result <tree> <test>: the result line of a test run in that tree. The
# exit code of run_tests.sh is not used, because it is 0 for a test listed as
# known failing.
test_result() {
  local result
  result=$(cat "$1/build/unit/$2/result" "$1/build/top/$2/result" 2>/dev/null || true)
  echo "${result:-NOBUILD no result}"
}

# A baseline without a result of the test stage runs in its own unchanged
# copy, beside the mutants
run_base() {
  local test=$1 dir=$WORK/base/$1 tree
  if [ -n "$RUN_STAMP" ] && [ "$(cat "build/unit/$test/stamp" 2>/dev/null)" = "$RUN_STAMP" ]; then
    tree=.
    mkdir -p "$dir"
    echo "result of build/unit/$test taken over" >"$dir/run.log"
  else
    tree=$dir
    copy_tree "$dir"
    (cd "$dir" && scripts/run_tests.sh "$test" >run.log 2>&1)
  fi
  echo "$tree" >"$dir/tree"
  if [ "$(test_result "$tree" "$test")" = "PASS" ]; then
    echo "pass" >"$dir/status"
  else
    echo "fail" >"$dir/status"
  fi
  rm -rf "$dir/build/unit/$test/obj" "$dir/build/top/obj"
}

# find_line <file> <line> <old text>: the line that holds the old text, the
# table's own line first, else the one line of the file that matches whole
find_line() {
  local matches
  if [ -f "$1" ] && [ "$(sed -n "${2}p" "$1")" = "$3" ]; then
    echo "$2"
    return
  fi
  [ -f "$1" ] || return
  matches=$(OLD_TEXT=$3 awk '$0 == ENVIRON["OLD_TEXT"] { print FNR }' "$1")
  [ "$(echo "$matches" | grep -c .)" -eq 1 ] && echo "$matches"
  [ "$(echo "$matches" | grep -c .)" -gt 1 ] && echo "ambiguous"
}

run_one() {
  local id=$1 file line old new test dir result status
  IFS=$'\t' read -r _ _ file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  dir=$WORK/$id
  copy_tree "$dir"

  line=$(find_line "$file" "$line" "$old")
  echo "$line" >"$dir/line"
  if [ -z "$line" ]; then
    status="removed"
  elif [ "$line" = "ambiguous" ]; then
    status="ambiguous"
  else
    OLD_LINE=$line NEW_TEXT=$new awk '
      FNR == ENVIRON["OLD_LINE"] { print ENVIRON["NEW_TEXT"]; next }
      { print }
    ' "$file" >"$dir/$file"
    (cd "$dir" && scripts/run_tests.sh "$test" >run.log 2>&1)
    result=$(test_result "$dir" "$test")
    case "$result" in
      PASS) status="survived" ;;
      NOBUILD*) status="nobuild" ;;
      *"wall-clock timeout"*) status="timeout" ;;
      FAIL*) status="killed" ;;
      *) status="nobuild" ;;
    esac

    # The proof reads the unchanged module from the copy of the tree root
    if [ "$status" = "survived" ] && [ -f "$EQY_DIR/$id.eqy" ]; then
      copy_tree "$dir/gold"
      if (cd "$dir" && eqy -f "$ROOT/$EQY_DIR/$id.eqy" -d eqy -j 2 >eqy.log 2>&1) &&
        grep -q "DONE (PASS" "$dir/eqy.log"; then
        status="equivalent"
      fi
      rm -rf "$dir/gold"
    fi
  fi
  echo "$status" >"$dir/status"
  rm -rf "$dir/build/unit/$test/obj" "$dir/build/top/obj"
}

case "${1:-}" in
  --base)
    run_base "$2"
    exit 0
    ;;
  --one)
    run_one "$2"
    exit 0
    ;;
esac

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

# Every test named in the table must also pass on the unchanged tree,
# otherwise its mutants would count as killed. Baselines and mutants share
# one pool, so the slow builds overlap.
mapfile -t tests < <(for id in "${ids[@]}"; do
  awk -F'\t' -v id="$id" '$1 == id { print $7 }' "$TABLE"
done | sort -u)
rm -rf "$WORK/base"
for id in "${ids[@]}"; do rm -f "$WORK/$id/status"; done
export RUN_STAMP
RUN_STAMP=$(scripts/run_tests.sh --stamp)
{
  for test in "${tests[@]}"; do echo "--base $test"; done
  for id in "${ids[@]}"; do echo "--one $id"; done
} | xargs -P "$JOBS" -L 1 "$0"

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

failed=0
for test in "${tests[@]}"; do
  if [ "$(cat "$WORK/base/$test/status" 2>/dev/null)" != "pass" ]; then
    echo "baseline of $test failed, see $WORK/base/$test/run.log"
  elif [ "$(cat "$WORK/base/$test/tree")" = "." ]; then
    echo "baseline of $test passed in build/unit/$test"
  else
    echo "baseline of $test passed in its own copy"
  fi
done

killed=0
equivalent=0
survived=0
nobuild=0
removed=0
waived=0
printf '%-6s %-10s %-38s %6s  %-16s %s\n' id status file line test note
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ _ file line _ _ test < <(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  status=$(cat "$WORK/$id/status" 2>/dev/null || echo "not-run")
  if [ "$(cat "$WORK/base/$test/status" 2>/dev/null)" != "pass" ]; then
    status="baseline"
  fi
  note=""
  found=$(cat "$WORK/$id/line" 2>/dev/null)
  if [[ $found =~ ^[0-9]+$ ]] && [ "$found" != "$line" ]; then
    note="moved from line $line"
    line=$found
  fi
  case "$status" in
    killed) killed=$((killed + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    survived | timeout)
      survived=$((survived + 1))
      waiver=$(awk -F'\t' -v id="$id" '$1 == id { print "waived: " $2 }' "$WAIVERS" 2>/dev/null)
      [ -n "$waiver" ] && waived=$((waived + 1)) && note="$note${note:+, }$waiver"
      ;;
    removed)
      removed=$((removed + 1))
      note="old text gone, the row leaves the table"
      ;;
    ambiguous)
      nobuild=$((nobuild + 1))
      note="old text on several lines and not on line $line"
      ;;
    *) nobuild=$((nobuild + 1)) ;;
  esac
  printf '%-6s %-10s %-38s %6s  %-16s %s\n' "$id" "$status" "$file" "$line" "$test" "$note"
done

echo "$killed killed, $equivalent equivalent, $survived survived, $removed removed, $nobuild nobuild or not run"
if [ "$waived" -gt "$MAX_WAIVED" ]; then
  echo "more than $MAX_WAIVED survivors waived"
fi

# Waived survivors count as passed. Other survivors, nobuild, removed rows
# (until they leave the table) and rows whose baseline failed count as failed.
passed=$((killed + equivalent + waived))
failed=$((survived - waived + nobuild + removed))
[ "$waived" -gt "$MAX_WAIVED" ] && failed=$((failed + waived - MAX_WAIVED)) &&
  passed=$((passed - waived + MAX_WAIVED))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ ${#ids[@]} -gt 0 ]
