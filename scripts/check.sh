#!/usr/bin/env bash
# ============================================================================
# check.sh
# Run lint, test, elab and mutants and sum the results
# ============================================================================

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"
mkdir -p build

total_passed=0
total_failed=0

# A stage that ends without a count line, or exits non-zero with no failure
# counted, adds one failure
for stage in lint test elab mutants; do
  case "$stage" in
    lint) command=(scripts/lint.sh) ;;
    test) command=(scripts/run_tests.sh) ;;
    elab) command=(scripts/elab.sh) ;;
    mutants) command=(scripts/mutants_run.sh) ;;
  esac
  echo "==== $stage"
  "${command[@]}" 2>&1 | tee "build/$stage.log"
  status=${PIPESTATUS[0]}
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
