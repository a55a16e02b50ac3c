#!/usr/bin/env bash
# ============================================================================
# check.sh
# Run lint, test, elab, formal, mutants and coverage, sum the results
# ============================================================================

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"
mkdir -p build

stage_command() {
  case "$1" in
    lint) echo scripts/lint.sh ;;
    test) echo scripts/run_tests.sh ;;
    elab) echo scripts/elab.sh ;;
    formal) echo scripts/formal.sh ;;
    mutants) echo scripts/mutants_run.sh ;;
    coverage) echo scripts/coverage.sh ;;
  esac
}

# Elaboration and the proofs are single-threaded, so they run beside the
# tests. Their output is shown when they are collected.
for stage in elab formal; do
  ( $(stage_command "$stage") >"build/$stage.log" 2>&1; echo $? >"build/$stage.status" ) &
done

for stage in lint test; do
  echo "==== $stage"
  $(stage_command "$stage") 2>&1 | tee "build/$stage.log"
  echo "${PIPESTATUS[0]}" >"build/$stage.status"
done
wait

for stage in elab formal; do
  echo "==== $stage"
  cat "build/$stage.log"
done

for stage in mutants coverage; do
  echo "==== $stage"
  $(stage_command "$stage") 2>&1 | tee "build/$stage.log"
  echo "${PIPESTATUS[0]}" >"build/$stage.status"
done

# A stage that ends without a count line, or exits non-zero with no failure
# counted, adds one failure
total_passed=0
total_failed=0
for stage in lint test elab formal mutants coverage; do
  status=$(cat "build/$stage.status" 2>/dev/null || echo 1)
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "build/$stage.log" | tail -1)
  if [ -z "$counts" ]; then
    passed=0
    failed=1
  else
    passed=${counts%% passed*}
    failed=${counts#*, }
    failed=${failed%% failed}
    [ "$status" -ne 0 ] && [ "$failed" -eq 0 ] && failed=1
  fi
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
done

echo "===="
echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
