#!/usr/bin/env bash
# ============================================================================
# check.sh
# Run lint, test, elab, formal, mutants and coverage, sum the results
# ============================================================================

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"
mkdir -p build

JOBS=${JOBS:-$(nproc)}

# run_stage <stage> <command ...>: runs one stage into build/<stage>.log and
# records its exit code and wall time
run_stage() {
  local stage=$1 start=$SECONDS
  shift
  "$@" >"build/$stage.log" 2>&1
  echo $? >"build/$stage.status"
  echo $((SECONDS - start)) >"build/$stage.seconds"
  echo "---- $stage done in $((SECONDS - start)) s"
}

# ----------------------------------------------------------------------------
# Stages
# ----------------------------------------------------------------------------

# The top build and the top-level cases are the longest path of the run, so
# every other stage runs beside them at a lower priority. Unit simulations
# are the exception, because their time-out is wall-clock, so only the unit
# builds yield (BUILD_NICE). The unit tests are built with line coverage, so
# that the coverage stage can take over their counts and the mutant stage
# their baselines. The coverage stage also takes over the cover points of the
# top-level cases, so it starts when the last case has ended.
rm -f build/*.status build/*.seconds build/unit/stamp build/top/sim build/top/done

for stage in lint elab formal; do
  run_stage "$stage" nice -n 19 "scripts/$stage.sh" &
done

run_stage test env COVERAGE=unit scripts/run_tests.sh &
test_stage=$!

# after_test <file>: waits until the test stage has written the file or ended
after_test() {
  while [ ! -e "$1" ] && kill -0 "$test_stage" 2>/dev/null; do
    sleep 5
  done
}

(
  after_test build/unit/stamp
  after_test build/top/done
  run_stage coverage env BUILD_NICE=19 scripts/coverage.sh
) &

# The mutants wait for the top binary as well, because each of the eight
# compiles of the top build takes about 1 GB. Half the cores go to them,
# beside the cases.
(
  after_test build/unit/stamp
  after_test build/top/sim
  run_stage mutants env COVERAGE=unit BUILD_NICE=19 JOBS=$(((JOBS + 1) / 2)) scripts/mutants_run.sh
) &

wait

for stage in lint test elab formal mutants coverage; do
  echo "==== $stage ($(cat "build/$stage.seconds" 2>/dev/null || echo '?') s)"
  cat "build/$stage.log" 2>/dev/null
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

# A stage that ends without a count line, or exits non-zero with no failure
# counted, adds one failure
total_passed=0
total_failed=0
for stage in lint test elab formal mutants coverage; do
  status=$(cat "build/$stage.status" 2>/dev/null || echo 1)
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "build/$stage.log" 2>/dev/null | tail -1)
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
