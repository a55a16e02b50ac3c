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
# Then it merges the cover points that every case of TOP_TESTS wrote in
# build/top/<case>/coverage.dat, runs the cases whose stamp is stale first,
# prints each point with its count and fails on a point without a hit that
# WAIVERS does not list. With COVERAGE_CASES the points of those cases are
# printed but not judged.
# Environment: SEED, JOBS, TEST_TIMEOUT, TOP_TESTS, COVERAGE_CASES, COVERAGE_OUT.

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

OUT=${COVERAGE_OUT:-build/coverage}
EXCLUSIONS=dv/coverage_exclusions.txt
WAIVERS=dv/cover_waivers.txt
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
[ -f "$WAIVERS" ] || fail "missing $WAIVERS"

# ----------------------------------------------------------------------------
# Tests on coverage builds
# ----------------------------------------------------------------------------

rm -rf "$OUT"
mkdir -p "$OUT"
: >"$OUT/verdicts.txt"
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
  -v missed_file="$OUT/missed.txt" -v known_file=dv/known_failing.txt \
  -v verdict_file="$OUT/verdicts.txt" '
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
      print "pass" > verdict_file
    } else if (reason != "") {
      print "KNOWN-FAIL " name ": " reason
      print "known" > verdict_file
    } else {
      print "FAIL       " name
      print "fail" > verdict_file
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
      print "fail" > verdict_file
      exit 1
    }
    for (key in lines) {
      line_count++
      if (key in lines_hit) line_hit_count++
      else print "line " key > missed_file
    }
    if (line_count == 0 || branches == 0) {
      print "no RTL lines or branches in the coverage data"
      print "fail" > verdict_file
      exit 1
    }
    line_pct = 100 * line_hit_count / line_count
    branch_pct = 100 * branches_hit / branches
    printf "lines    %d of %d, %.1f%% (target %d%%)\n", line_hit_count, line_count, line_pct, line_target
    printf "branches %d of %d, %.1f%% (target %d%%)\n", branches_hit, branches, branch_pct, branch_target
    verdict("coverage_line", line_pct >= line_target)
    verdict("coverage_branch", branch_pct >= branch_target)
  }
' "$EXCLUSIONS" "$OUT/merged.info"

# ----------------------------------------------------------------------------
# Cover points of the top-level cases
# ----------------------------------------------------------------------------

# verdict <name> <met>: one result line, excused when known failing
verdict() {
  local reason
  # A cover point's name holds a space, so the name is matched as a prefix
  reason=$(awk -v n="$1" 'index($0, n " ") == 1 { print substr($0, length(n) + 2); exit }' \
    dv/known_failing.txt 2>/dev/null)
  if [ "$2" -eq 1 ]; then
    echo "PASS       $1${reason:+ (listed as known failing, now passes)}"
    echo pass >>"$OUT/verdicts.txt"
  elif [ -n "$reason" ]; then
    echo "KNOWN-FAIL $1: $reason"
    echo known >>"$OUT/verdicts.txt"
  else
    echo "FAIL       $1"
    echo fail >>"$OUT/verdicts.txt"
  fi
}

if [ -n "$COVERAGE_CASES" ]; then
  judged=0
  cover_cases=$COVERAGE_CASES
  cover_dir=$OUT/top
else
  judged=1
  cover_cases=${TOP_TESTS:-$(for file in dv/tests/cases/*.json; do basename "$file" .json; done)}
  cover_dir=build/top

  # Runs of the test stage count when their stamp is that of this tree
  stale=()
  top=$(scripts/run_tests.sh --top-stamp)
  for name in $cover_cases; do
    expected=$(scripts/run_tests.sh --case-stamp "$name" "$top")
    if [ "$(cat "build/top/$name/stamp" 2>/dev/null)" != "$expected" ]; then
      stale+=("$name")
    fi
  done
  if [ ${#stale[@]} -gt 0 ]; then
    echo "running ${#stale[@]} top-level cases without a current run"
    TOP_TESTS="" scripts/run_tests.sh "${stale[@]}" >"$OUT/top_tests.log" 2>&1
  else
    echo "top-level runs taken over from build/top"
  fi
fi

cover_data=()
for name in $cover_cases; do
  if [ -s "$cover_dir/$name/coverage.dat" ]; then
    cover_data+=("$cover_dir/$name/coverage.dat")
  else
    echo "no cover data from $name ($(cat "$cover_dir/$name/result" 2>/dev/null || echo 'no result'))"
  fi
done
if [ ${#cover_data[@]} -eq 0 ]; then
  echo "no cover data from the top-level cases"
  echo fail >>"$OUT/verdicts.txt"
else
  verilator_coverage --write "$OUT/cover.dat" "${cover_data[@]}" >"$OUT/cover_merge.log" 2>&1 ||
    fail "verilator_coverage merge of the cover points failed, see $OUT/cover_merge.log"
  echo "merged cover points of ${#cover_data[@]} top-level cases"

  # A point of the testbench is one cover property of tb_cover. A cover
  # property of an RTL checker is summed over the instances of its line.
  awk -v root="$ROOT/" -v waiver_file="$WAIVERS" -v unhit_file="$OUT/cover_unhit.txt" '
    BEGIN {
      while ((getline entry < waiver_file) > 0) {
        if (entry ~ /^[[:space:]]*(#|$)/) continue
        split(entry, part, " ")
        reason = entry
        sub(/^[^ ]+ +/, "", reason)
        if (reason == entry || reason == "") { bad = bad " " part[1]; continue }
        waived[part[1]] = reason
      }
      printf "" > unhit_file
    }
    /^C / {
      count = $NF + 0
      key = substr($0, 4, length($0) - length($NF) - 5)
      delete field
      fields = split(key, pair, "\001")
      for (i = 1; i <= fields; i++) {
        split(pair[i], kv, "\002")
        field[kv[1]] = kv[2]
      }
      if (field["page"] !~ /^v_user/) next
      file = field["f"]
      sub("^" root, "", file)
      if (field["h"] ~ /\.u_cover\./) {
        name = field["h"]
        sub(/^.*\.u_cover\./, "", name)
      } else {
        name = file ":" field["l"]
      }
      if (!(name in hits)) { order[++points] = name; hits[name] = 0; instances[name] = 0 }
      hits[name] += count
      instances[name]++
      if (count > 0) instances_hit[name]++
      next
    }
    END {
      for (i = 1; i <= points; i++) {
        name = order[i]
        note = ""
        if (instances[name] > 1) note = sprintf(" (%d of %d instances)", instances_hit[name] + 0, instances[name])
        if (hits[name] == 0 && (name in waived)) note = note " waived: " waived[name]
        printf "POINT %10d  %s%s\n", hits[name], name, note
        if (hits[name] > 0) covered++
        else if (!(name in waived)) print name > unhit_file
        if (hits[name] > 0 && (name in waived)) print "waived point is hit: " name
      }
      printf "cover points %d of %d hit, %d waived\n", covered, points, points - covered - unlisted()
      if (bad != "") print "waivers without a reason:" bad
      if (points == 0 || bad != "") exit 1
    }
    function unlisted(    n, line) {
      n = 0
      close(unhit_file)
      while ((getline line < unhit_file) > 0) n++
      close(unhit_file)
      return n
    }
  ' "$OUT/cover.dat" || echo fail >>"$OUT/verdicts.txt"

  if [ "$judged" -eq 1 ]; then
    unhit=0
    while read -r name; do
      verdict "cover $name" 0
      unhit=$((unhit + 1))
    done <"$OUT/cover_unhit.txt"
    [ "$unhit" -eq 0 ] && verdict "cover_points" 1
  else
    echo "cover points of COVERAGE_CASES only, not judged"
  fi
fi

passed=$(grep -cx pass "$OUT/verdicts.txt")
failed=$(grep -cx fail "$OUT/verdicts.txt")
known=$(grep -cx known "$OUT/verdicts.txt")
[ "$known" -gt 0 ] && echo "$known known failing"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
