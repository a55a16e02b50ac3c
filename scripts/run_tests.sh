#!/usr/bin/env bash
# ============================================================================
# run_tests.sh
# Build and run unit and top-level tests
# ============================================================================
#
# Usage: scripts/run_tests.sh [test ...]
# With no names, every dv/unit/*/ test, every reference-model test
# dv/model/tests/test_<name>.py and every case in TOP_TESTS is run.
# Environment: SEED, JOBS, TEST_TIMEOUT, TOP_TESTS, TOP_TB_F, TOP_MODULE.

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

SEED=${SEED:-1}
JOBS=${JOBS:-$(nproc)}
TEST_TIMEOUT=${TEST_TIMEOUT:-900}
TOP_TESTS=${TOP_TESTS:-}
TOP_TB_F=${TOP_TB_F:-dv/tb/tb_top.f}
TOP_MODULE=${TOP_MODULE:-tb_top}
KNOWN_FAILING=dv/known_failing.txt

# Never add -march=native here, gcc miscompiles under it on some hosts
# The generated C++ of the larger units takes many minutes to compile with
# optimization, so it is compiled without
VERILATOR_FLAGS=(--binary --timing --assert -Wno-fatal --timescale 1ns/1ps
  --x-initial unique --x-assign unique -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0")

# ----------------------------------------------------------------------------
# One test
# ----------------------------------------------------------------------------

# classify <dir> <name> <exit code>: writes <dir>/result
classify() {
  local dir=$1 name=$2 rc=$3 log=${4:-$1/run.log} reason
  if [ "$rc" -eq 124 ]; then
    echo "FAIL wall-clock timeout" >"$dir/result"
  elif reason=$(grep -m1 "^TEST $name FAIL" "$log"); then
    echo "FAIL ${reason#TEST $name FAIL: }" >"$dir/result"
  elif [ "$rc" -ne 0 ]; then
    reason=$(grep -m1 -E '%Error|Assertion failed' "$log")
    echo "FAIL exit code $rc ${reason}" >"$dir/result"
  elif grep -qx "TEST $name PASS" "$log"; then
    echo "PASS" >"$dir/result"
  else
    echo "FAIL no PASS line" >"$dir/result"
  fi
}

run_unit() {
  local name=$1 dir=build/unit/$1 rc
  mkdir -p "$dir"
  rm -f "$dir/result" "$dir/run.log"
  if [ ! -f "dv/unit/$name/tb.f" ]; then
    echo "FAIL no dv/unit/$name/tb.f" >"$dir/result"
    return
  fi
  if ! verilator "${VERILATOR_FLAGS[@]}" -j 2 -f "dv/unit/$name/tb.f" --top-module "tb_$name" \
    --Mdir "$dir/obj" -o ../sim >"$dir/build.log" 2>&1; then
    echo "NOBUILD see $dir/build.log" >"$dir/result"
    return
  fi
  # Expected values of a unit test may come from the reference model
  local extra=()
  if [ -f "dv/unit/$name/gen_vectors.py" ]; then
    if ! python3 "dv/unit/$name/gen_vectors.py" --out "$dir/vectors.txt" --seed "$SEED" \
      </dev/null >"$dir/gen.log" 2>&1; then
      echo "FAIL vector generation, see $dir/gen.log" >"$dir/result"
      return
    fi
    extra=("+vectors=$dir/vectors.txt")
  fi
  # A runs.txt holds one set of plusargs per line, each run on its own, and
  # the test passes only when every run passes
  local runs=("")
  if [ -f "dv/unit/$name/runs.txt" ]; then
    mapfile -t runs < <(grep -v '^\s*\(#\|$\)' "dv/unit/$name/runs.txt")
  fi
  local args
  : >"$dir/run.log"
  for args in "${runs[@]}"; do
    # shellcheck disable=SC2086
    timeout "$TEST_TIMEOUT" "$dir/sim" +verilator+rand+reset+2 "+seed=$SEED" "${extra[@]}" $args \
      </dev/null >"$dir/run_one.log" 2>&1
    rc=$?
    cat "$dir/run_one.log" >>"$dir/run.log"
    classify "$dir" "$name" "$rc" "$dir/run_one.log"
    grep -q '^PASS' "$dir/result" || break
  done
}

run_top_case() {
  local name=$1 dir=build/top/$1 rc
  mkdir -p "$dir"
  rm -f "$dir/result" "$dir/run.log"
  if [ ! -x build/top/sim ]; then
    echo "NOBUILD see build/top/build.log" >"$dir/result"
    return
  fi
  timeout "$TEST_TIMEOUT" build/top/sim +verilator+rand+reset+2 "+seed=$SEED" "+case=$name" \
    </dev/null >"$dir/run.log" 2>&1
  rc=$?
  classify "$dir" "$name" "$rc"
}

run_model() {
  local name=$1 dir=build/model/$1 rc
  mkdir -p "$dir"
  rm -f "$dir/result" "$dir/run.log"
  timeout "$TEST_TIMEOUT" python3 "dv/model/tests/test_${name#model_}.py" \
    </dev/null >"$dir/run.log" 2>&1
  rc=$?
  classify "$dir" "$name" "$rc"
}

build_top() {
  mkdir -p build/top
  rm -f build/top/sim
  verilator "${VERILATOR_FLAGS[@]}" -j "$JOBS" -f "$TOP_TB_F" --top-module "$TOP_MODULE" \
    --Mdir build/top/obj -o ../sim >build/top/build.log 2>&1
}

if [ "${1:-}" = "--unit" ]; then
  run_unit "$2"
  exit 0
fi
if [ "${1:-}" = "--model" ]; then
  run_model "$2"
  exit 0
fi
if [ "${1:-}" = "--top" ]; then
  run_top_case "$2"
  exit 0
fi

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------

units=()
models=()
cases=()
if [ $# -gt 0 ]; then
  for name in "$@"; do
    if [ -d "dv/unit/$name" ]; then
      units+=("$name")
    elif [ -f "dv/model/tests/test_${name#model_}.py" ]; then
      models+=("$name")
    else
      cases+=("$name")
    fi
  done
else
  for dir in dv/unit/*/; do
    [ -d "$dir" ] && units+=("$(basename "$dir")")
  done
  for file in dv/model/tests/test_*.py; do
    [ -f "$file" ] && models+=("model_$(basename "$file" .py | sed 's/^test_//')")
  done
  for name in $TOP_TESTS; do cases+=("$name"); done
fi

if [ $((${#units[@]} + ${#models[@]} + ${#cases[@]})) -eq 0 ]; then
  echo "no tests found"
  echo "0 passed, 1 failed"
  exit 1
fi

# ----------------------------------------------------------------------------
# Run in parallel
# ----------------------------------------------------------------------------

if [ ${#units[@]} -gt 0 ]; then
  printf '%s\n' "${units[@]}" | xargs -P "$JOBS" -I{} "$0" --unit {}
fi
if [ ${#models[@]} -gt 0 ]; then
  printf '%s\n' "${models[@]}" | xargs -P "$JOBS" -I{} "$0" --model {}
fi
if [ ${#cases[@]} -gt 0 ]; then
  # A case whose files are missing fails when the testbench opens them
  mkdir -p build/top
  python3 dv/model/gen_cases.py --out build/top/cases "${cases[@]}" >build/top/gen.log 2>&1
  build_top
  printf '%s\n' "${cases[@]}" | xargs -P "$JOBS" -I{} "$0" --top {}
fi

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

passed=0
failed=0
known=0

report() {
  local name=$1 result_file=$2 result known_reason
  result=$(cat "$result_file" 2>/dev/null || echo "FAIL no result")
  known_reason=""
  if [ -f "$KNOWN_FAILING" ]; then
    known_reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' \
      "$KNOWN_FAILING")
  fi
  if [ "$result" = "PASS" ]; then
    passed=$((passed + 1))
    if [ -n "$known_reason" ]; then
      printf 'PASS       %s (listed as known failing, now passes)\n' "$name"
    else
      printf 'PASS       %s\n' "$name"
    fi
  elif [ -n "$known_reason" ]; then
    known=$((known + 1))
    printf 'KNOWN-FAIL %s: %s (%s)\n' "$name" "$known_reason" "${result#FAIL }"
  else
    failed=$((failed + 1))
    printf 'FAIL       %s: %s\n' "$name" "${result#FAIL }"
  fi
}

for name in "${units[@]}"; do report "$name" "build/unit/$name/result"; done
for name in "${models[@]}"; do report "$name" "build/model/$name/result"; done
for name in "${cases[@]}"; do report "$name" "build/top/$name/result"; done

[ "$known" -gt 0 ] && echo "$known known failing"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
