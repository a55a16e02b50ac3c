#!/usr/bin/env bash
# ============================================================================
# coverage.sh
# Line and branch coverage of the RTL
# ============================================================================
#
# Usage: scripts/coverage.sh
# Runs every unit test, and the top-level cases in COVERAGE_CASES if any, on
# builds with --coverage-line, merges the counts with verilator_coverage and reports
# the lines and branches of rtl/ that are not excluded in EXCLUSIONS.
# The unit runs of a test stage started with COVERAGE=unit are taken over
# when every one of them carries the stamp of this tree and seed.
# Environment: SEED, JOBS, TEST_TIMEOUT, COVERAGE_CASES.

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

OUT=build/coverage
EXCLUSIONS=dv/coverage_exclusions.txt
LINE_TARGET=90
BRANCH_TARGET=90
# Top-level cases need a second build of the full-size top, about 18
# minutes, so none run unless named
COVERAGE_CASES=${COVERAGE_CASES-}

fail() {
  echo "$1"
  echo "0 passed, 1 failed"
  exit 1
}

for tool in verilator verilator_coverage; do
  command -v "$tool" >/dev/null || fail "missing tool $tool"
done
[ -f "$EXCLUSIONS" ] || fail "missing $EXCLUSIONS"

# ----------------------------------------------------------------------------
# Tests on coverage builds
# ----------------------------------------------------------------------------

rm -rf "$OUT"
mkdir -p "$OUT"
mapfile -t units < <(for dir in dv/unit/*/; do basename "$dir"; done)

stamp=$(COVERAGE=unit scripts/run_tests.sh --stamp)
runs=build
for unit in "${units[@]}"; do
  [ "$(cat "build/unit/$unit/stamp" 2>/dev/null)" = "$stamp" ] || runs=$OUT
done
[ -n "$COVERAGE_CASES" ] && runs=$OUT

if [ "$runs" = build ]; then
  echo "unit runs of the test stage taken over from build/unit"
  for unit in "${units[@]}"; do
    echo "unit $unit: $(cat "build/unit/$unit/result")"
  done
else
  # shellcheck disable=SC2086
  OUT=$OUT COVERAGE=1 TOP_TESTS="" scripts/run_tests.sh "${units[@]}" $COVERAGE_CASES \
    >"$OUT/tests.log" 2>&1
  grep -E '^(PASS|FAIL|KNOWN-FAIL) ' "$OUT/tests.log"
fi

dirs=("$runs/unit")
[ "$runs" = "$OUT" ] && dirs+=("$OUT/top")
mapfile -t data < <(find "${dirs[@]}" -name 'coverage*.dat' 2>/dev/null | sort)
[ ${#data[@]} -gt 0 ] || fail "no coverage data, see $OUT/tests.log"
verilator_coverage --write "$OUT/merged.dat" "${data[@]}" >"$OUT/merge.log" 2>&1 ||
  fail "verilator_coverage merge failed, see $OUT/merge.log"
verilator_coverage --write-info "$OUT/merged.info" "$OUT/merged.dat" >>"$OUT/merge.log" 2>&1 ||
  fail "verilator_coverage --write-info failed, see $OUT/merge.log"
echo "merged ${#data[@]} coverage files"

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

# An exclusion line is a path pattern, an optional line range and a reason.
# Every covered or missed point of a file under rtl/ is counted unless an
# exclusion matches it. Unhit points are listed in $OUT/missed.txt.
awk -v line_target="$LINE_TARGET" -v branch_target="$BRANCH_TARGET" \
  -v missed_file="$OUT/missed.txt" -v known_file=dv/known_failing.txt '
  FNR == NR {
    if ($0 ~ /^[[:space:]]*(#|$)/) next
    if (NF < 2) { bad = bad " " FNR; next }
    count++
    pattern[count] = $1
    first[count] = 0
    last[count] = 1e9
    if ($2 ~ /^[0-9]+(-[0-9]+)?$/) {
      split($2, range, "-")
      first[count] = range[1]
      last[count] = (2 in range) ? range[2] : range[1]
      if (NF < 3) bad = bad " " FNR
    }
    next
  }
  # A miss listed in the known-failing file is reported but not counted
  function verdict(name, met,    reason, entry) {
    reason = ""
    while ((getline entry < known_file) > 0) {
      if (split(entry, part, " ") > 0 && part[1] == name) reason = substr(entry, length(name) + 2)
    }
    close(known_file)
    if (met) {
      print "PASS       " name (reason != "" ? " (listed as known failing, now passes)" : "")
      passed++
    } else if (reason != "") {
      print "KNOWN-FAIL " name ": " reason
      known++
    } else {
      print "FAIL       " name
      failed++
    }
  }
  function excluded(file, line,    i, regex) {
    for (i = 1; i <= count; i++) {
      regex = "^" pattern[i] "$"
      gsub(/\./, "\\.", regex)
      gsub(/\*/, "[^/]*", regex)
      if (file ~ regex && line >= first[i] && line <= last[i]) return 1
    }
    return 0
  }
  /^SF:/ {
    file = substr($0, 4)
    sub("^" ENVIRON["PWD"] "/", "", file)
    keep = (file ~ /^rtl\//)
    next
  }
  /^DA:/ && keep {
    split(substr($0, 4), field, ",")
    if (excluded(file, field[1])) next
    key = file ":" field[1]
    lines[key] = 1
    if (field[2] > 0) lines_hit[key] = 1
    next
  }
  /^BRDA:/ && keep {
    split(substr($0, 6), field, ",")
    if (excluded(file, field[1])) next
    branches++
    if (field[4] != "-" && field[4] > 0) branches_hit++
    else print "branch " file ":" field[1] > missed_file
    next
  }
  END {
    if (bad != "") {
      print "exclusion lines without a reason:" bad
      print "0 passed, 1 failed"
      exit 1
    }
    for (key in lines) {
      line_count++
      if (key in lines_hit) line_hit_count++
      else print "line " key > missed_file
    }
    if (line_count == 0 || branches == 0) {
      print "no RTL lines or branches in the coverage data"
      print "0 passed, 1 failed"
      exit 1
    }
    line_pct = 100 * line_hit_count / line_count
    branch_pct = 100 * branches_hit / branches
    printf "lines    %d of %d, %.1f%% (target %d%%)\n", line_hit_count, line_count, line_pct, line_target
    printf "branches %d of %d, %.1f%% (target %d%%)\n", branches_hit, branches, branch_pct, branch_target
    passed = 0
    failed = 0
    known = 0
    verdict("coverage_line", line_pct >= line_target)
    verdict("coverage_branch", branch_pct >= branch_target)
    if (known > 0) print known " known failing"
    print passed " passed, " failed " failed"
    exit (failed > 0)
  }
' "$EXCLUSIONS" "$OUT/merged.info"
