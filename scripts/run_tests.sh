#!/usr/bin/env bash
# ============================================================================
# run_tests.sh
# Build and run unit and top-level tests
# ============================================================================
#
# Usage: scripts/run_tests.sh [test ...]
# With no names, every dv/unit/*/ test, every reference-model test
# dv/model/tests/test_<name>.py and every case in TOP_TESTS is run.
# Environment: SEED, JOBS, TEST_TIMEOUT, TOP_TESTS, TOP_TB_F, TOP_MODULE,
# TOP_OPT, TOP_THREADS, OUT, COVERAGE (1 for every build, unit for the
# unit tests only) and BUILD_NICE (niceness of the unit builds).
# scripts/run_tests.sh --stamp prints the stamp that a unit result of this
# tree, seed and build options carries in build/unit/<test>/stamp,
# --top-stamp the stamp of the top build, and --case-stamp <case> [top stamp]
# the stamp of a top-level case in build/top/<case>/stamp.
# The top is always built with --coverage-user, so every case writes the
# counts of the cover points to build/top/<case>/coverage.dat.

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

SEED=${SEED:-1}
OUT=${OUT:-build}
COVERAGE=${COVERAGE:-}
JOBS=${JOBS:-$(nproc)}
TEST_TIMEOUT=${TEST_TIMEOUT:-3600}
TOP_TESTS=${TOP_TESTS:-}
TOP_TB_F=${TOP_TB_F:-dv/tb/tb_top.f}
TOP_MODULE=${TOP_MODULE:-tb_top}
TOP_OPT=${TOP_OPT:-OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1}
TOP_THREADS=${TOP_THREADS:-1}
TOP_JOBS=$((JOBS / TOP_THREADS > 0 ? JOBS / TOP_THREADS : 1))
BUILD_NICE=${BUILD_NICE:-0}
KNOWN_FAILING=dv/known_failing.txt
CASE_SECONDS=dv/tests/case_seconds.txt

# Unit builds go through ccache when it is installed. The mutant copies set
# CCACHE_DIR to the cache of the tree they were copied from, so that only
# the mutated files are compiled again.
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$ROOT/build/ccache}
fi

# Verilator draws a fresh seed from the system for +verilator+seed+0, so a
# run would not repeat
if ! [[ $SEED =~ ^[1-9][0-9]*$ ]]; then
  echo "SEED must be a positive integer, not '$SEED'"
  echo "0 passed, 1 failed"
  exit 1
fi

# Never add -march=native here, gcc miscompiles under it on some hosts
# The generated C++ of the larger units takes many minutes to compile with
# optimization, so it is compiled without
VERILATOR_FLAGS=(--binary --timing --assert -Wno-fatal --timescale 1ns/1ps
  --x-initial unique --x-assign unique -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0")
UNIT_FLAGS=("${VERILATOR_FLAGS[@]}")
[ -n "$COVERAGE" ] && UNIT_FLAGS+=(--coverage-line)
[ "$COVERAGE" = 1 ] && VERILATOR_FLAGS+=(--coverage-line)
TOP_FLAGS=(--coverage-user)

# run_stamp: a hash of the sources, the seed and the unit build options.
# Python byte code is left out, because the model writes it during a run.
run_stamp() {
  {
    find rtl dv scripts -type f -not -name '*.pyc' -print0 | sort -z | xargs -0 sha1sum
    echo "SEED=$SEED TEST_TIMEOUT=$TEST_TIMEOUT ${UNIT_FLAGS[*]}"
    verilator --version
  } | sha1sum | cut -d' ' -f1
}

# top_stamp: a hash of everything the top binary is built from and its options
top_stamp() {
  {
    find rtl dv/tb -type f -print0 | sort -z | xargs -0 sha1sum
    sha1sum scripts/run_tests.sh
    echo "$TOP_TB_F $TOP_MODULE $TOP_OPT $TOP_THREADS ${VERILATOR_FLAGS[*]} ${TOP_FLAGS[*]}"
    verilator --version
  } | sha1sum | cut -d' ' -f1
}

# case_stamp <case> [top stamp]: the top stamp, the case spec, the model and
# the run options
case_stamp() {
  {
    echo "${2:-$(top_stamp)}"
    sha1sum "dv/tests/cases/$1.json" 2>/dev/null
    find dv/model -type f -name '*.py' -print0 | sort -z | xargs -0 sha1sum
    echo "SEED=$SEED TEST_TIMEOUT=$TEST_TIMEOUT"
  } | sha1sum | cut -d' ' -f1
}

# ----------------------------------------------------------------------------
# One test
# ----------------------------------------------------------------------------

# run_seed <seed> <plusargs>: the stimulus seed, from +seed=<n> in a runs.txt
# line or else the default
run_seed() {
  if [[ $2 =~ \+seed=([0-9]+) ]]; then echo "${BASH_REMATCH[1]}"; else echo "$1"; fi
}

# state_seed <seed> <plusargs>: the seed of the random initial state, from
# +verilator+seed+<n> in a runs.txt line or else the stimulus seed
state_seed() {
  if [[ $2 =~ \+verilator\+seed\+([0-9]+) ]]; then echo "${BASH_REMATCH[1]}"; else echo "$1"; fi
}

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
  local name=$1 dir=$OUT/unit/$1 rc
  mkdir -p "$dir"
  rm -f "$dir/result" "$dir/run.log" "$dir/stamp" "$dir"/coverage_*.dat
  run_unit_body "$name" "$dir"
  echo "${RUN_STAMP:-$(run_stamp)}" >"$dir/stamp"
}

run_unit_body() {
  local name=$1 dir=$2 rc
  if [ ! -f "dv/unit/$name/tb.f" ]; then
    echo "FAIL no dv/unit/$name/tb.f" >"$dir/result"
    return
  fi
  if ! nice -n "$BUILD_NICE" verilator "${UNIT_FLAGS[@]}" -j 2 -f "dv/unit/$name/tb.f" --top-module "tb_$name" \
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
  local args seed state index=0
  : >"$dir/run.log"
  for args in "${runs[@]}"; do
    index=$((index + 1))
    seed=$(run_seed "$SEED" "$args")
    state=$(state_seed "$seed" "$args")
    echo "RUN $name $args seed $seed initial state $state" >"$dir/run_one.log"
    # shellcheck disable=SC2086
    timeout "$TEST_TIMEOUT" "$dir/sim" +verilator+rand+reset+2 "+verilator+seed+$state" \
      "+seed=$seed" "${extra[@]}" ${COVERAGE:+"+verilator+coverage+file+$dir/coverage_$index.dat"} \
      $args </dev/null >>"$dir/run_one.log" 2>&1
    rc=$?
    cat "$dir/run_one.log" >>"$dir/run.log"
    classify "$dir" "$name" "$rc" "$dir/run_one.log"
    grep -q '^PASS' "$dir/result" || break
  done
}

run_top_case() {
  local name=$1 dir=$OUT/top/$1 rc start
  mkdir -p "$dir"
  rm -f "$dir/result" "$dir/run.log" "$dir/coverage.dat" "$dir/stamp"
  if [ ! -x "$OUT/top/sim" ]; then
    echo "NOBUILD see $OUT/top/build.log" >"$dir/result"
    return
  fi
  echo "RUN $name seed $SEED initial state $SEED" >"$dir/run.log"
  start=$SECONDS
  timeout "$TEST_TIMEOUT" "$OUT/top/sim" +verilator+rand+reset+2 "+verilator+seed+$SEED" \
    "+seed=$SEED" "+case=$name" "+case_dir=$OUT/top/cases/$name" \
    "+verilator+coverage+file+$dir/coverage.dat" </dev/null >>"$dir/run.log" 2>&1
  rc=$?
  echo $((SECONDS - start)) >"$OUT/top/seconds/$name"
  classify "$dir" "$name" "$rc"
  case_stamp "$name" "$(cat "$OUT/top/stamp" 2>/dev/null)" >"$dir/stamp"
}

run_model() {
  local name=$1 dir=$OUT/model/$1 rc
  mkdir -p "$dir"
  rm -f "$dir/result" "$dir/run.log"
  timeout "$TEST_TIMEOUT" python3 "dv/model/tests/test_${name#model_}.py" \
    </dev/null >"$dir/run.log" 2>&1
  rc=$?
  classify "$dir" "$name" "$rc"
}

# The top is built once and shared by every case, so its C++ is optimized
build_top() {
  local flags=("${VERILATOR_FLAGS[@]}") make_flags
  # Verilator emits the code of each of the 1,024 PEs on its own, and the
  # linker folds the identical copies into one, so the array's code fits in
  # the cache. The data-flow graph pass would name its temporaries per
  # instance and keep the copies apart.
  flags+=(-fno-dfg -CFLAGS -ffunction-sections -LDFLAGS "-fuse-ld=gold -Wl,--icf=all")
  flags+=("${TOP_FLAGS[@]}")
  [ "$TOP_THREADS" -gt 1 ] && flags+=(--threads "$TOP_THREADS")
  mkdir -p "$OUT/top"
  rm -f "$OUT/top/sim" "$OUT/top/stamp"

  # Verilator and make run one after the other instead of as --binary, so
  # that the 2.5 GB of the Verilator pass are freed before the C++ compiles.
  # The C++ goes into as many files as make has jobs, as with --binary.
  local convert=() skip=0 flag
  for flag in "${flags[@]/--binary/--main}"; do
    if [ "$flag" = -MAKEFLAGS ]; then
      skip=1
    elif [ "$skip" -eq 1 ]; then
      skip=0
    else
      convert+=("$flag")
    fi
  done
  read -r -a make_flags <<<"$TOP_OPT"
  verilator "${convert[@]}" --exe --output-groups "$JOBS" -f "$TOP_TB_F" \
    --top-module "$TOP_MODULE" --Mdir "$OUT/top/obj" -o ../sim >"$OUT/top/build.log" 2>&1 || return 1
  # No compiler cache here, because a fresh top build would only fill it
  make -C "$OUT/top/obj" -f "V$TOP_MODULE.mk" -j "$JOBS" OBJCACHE= "${make_flags[@]}" \
    >>"$OUT/top/build.log" 2>&1 || return 1
  top_stamp >"$OUT/top/stamp"
}

if [ "${1:-}" = "--stamp" ]; then
  run_stamp
  exit 0
fi
if [ "${1:-}" = "--top-stamp" ]; then
  top_stamp
  exit 0
fi
if [ "${1:-}" = "--case-stamp" ]; then
  case_stamp "$2" "${3:-}"
  exit 0
fi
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

export RUN_STAMP
RUN_STAMP=$(run_stamp)
rm -f "$OUT/unit/stamp"

# The top builds beside the unit tests, because its Verilator pass runs on
# one thread for minutes. The top build and its cases are the longest path,
# so the unit builds yield to them. Simulations keep their priority, because
# their time-out is wall-clock.
if [ ${#cases[@]} -gt 0 ]; then
  mkdir -p "$OUT/top"
  rm -f "$OUT/top/done"
  build_top &
  top_build=$!
  # A case whose files are missing fails when the testbench opens them
  python3 dv/model/gen_cases.py --out "$OUT/top/cases" "${cases[@]}" >"$OUT/top/gen.log" 2>&1 &
  case_gen=$!
  export BUILD_NICE=19
fi
# The cases start when the top is built, even while unit tests still run
(
  if [ ${#units[@]} -gt 0 ]; then
    printf '%s\n' "${units[@]}" | xargs -P "$JOBS" -I{} "$0" --unit {}
  fi
  # Tells scripts/check.sh that the unit results are in
  mkdir -p "$OUT/unit"
  echo "$RUN_STAMP" >"$OUT/unit/stamp"
  if [ ${#models[@]} -gt 0 ]; then
    printf '%s\n' "${models[@]}" | xargs -P "$JOBS" -I{} "$0" --model {}
  fi
) &
unit_pool=$!
if [ ${#cases[@]} -gt 0 ]; then
  wait "$top_build" "$case_gen"
  # Long cases start first. A case's length is its wall time in the last run,
  # else its length in CASE_SECONDS, and cases known to neither go ahead of
  # the others, largest input first.
  mkdir -p "$OUT/top/seconds"
  for name in "${cases[@]}"; do
    seconds=$(cat "$OUT/top/seconds/$name" 2>/dev/null ||
      awk -v n="$name" '$1 == n { print $2; exit }' "$CASE_SECONDS" 2>/dev/null)
    if [[ $seconds =~ ^[0-9]+$ ]]; then
      echo "$seconds $name"
    else
      size=$(du -sk "$OUT/top/cases/$name" 2>/dev/null | cut -f1)
      echo "$((1000000000 + ${size:-0})) $name"
    fi
  done | sort -rn | cut -d' ' -f2 | xargs -P "$TOP_JOBS" -I{} "$0" --top {}
  # Tells scripts/check.sh that the cover points of the cases are in
  echo "$RUN_STAMP" >"$OUT/top/done"
fi
wait "$unit_pool"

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

for name in "${units[@]}"; do report "$name" "$OUT/unit/$name/result"; done
for name in "${models[@]}"; do report "$name" "$OUT/model/$name/result"; done
for name in "${cases[@]}"; do report "$name" "$OUT/top/$name/result"; done

[ "$known" -gt 0 ] && echo "$known known failing"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
