#!/usr/bin/env bash
# ============================================================================
# lint.sh
# Format check, Verilator and slang lint of the builds
# ============================================================================

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

BUILDS=rtl/builds.txt
WAIVERS=rtl/lint_waivers.vlt
LOG_DIR=build/lint
mkdir -p "$LOG_DIR"

passed=0
failed=0

record() {
  if [ "$1" -eq 0 ]; then
    passed=$((passed + 1))
    printf 'PASS %s\n' "$2"
  else
    failed=$((failed + 1))
    printf 'FAIL %s (see %s)\n' "$2" "$3"
  fi
}

# lint_top <label> <log stem> <top> <verilator and slang arguments>: slang
# warnings count as failures
lint_top() {
  local label=$1 stem=$2 top=$3 log
  shift 3
  log="$LOG_DIR/$stem.verilator.log"
  verilator --lint-only -Wall "$WAIVERS" "$@" --top-module "$top" >"$log" 2>&1
  record $? "verilator $label" "$log"

  log="$LOG_DIR/$stem.slang.log"
  if slang "$@" --top "$top" >"$log" 2>&1 &&
    grep -q 'Build succeeded: 0 errors, 0 warnings' "$log"; then
    record 0 "slang $label" "$log"
  else
    record 1 "slang $label" "$log"
  fi
}

# ----------------------------------------------------------------------------
# Verible format
# ----------------------------------------------------------------------------

mapfile -t sources < <(find rtl -name '*.sv' -o -name '*.svh' | sort)
if [ ${#sources[@]} -eq 0 ]; then
  echo "no RTL sources" >"$LOG_DIR/format.log"
  record 1 "format" "$LOG_DIR/format.log"
else
  : >"$LOG_DIR/format.log"
  status=0
  for file in "${sources[@]}"; do
    if ! verible-verilog-format --verify "$file" >>"$LOG_DIR/format.log" 2>&1; then
      echo "needs formatting: $file" >>"$LOG_DIR/format.log"
      status=1
    fi
  done
  record "$status" "format (${#sources[@]} files)" "$LOG_DIR/format.log"
  grep '^needs formatting' "$LOG_DIR/format.log"
fi

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

if [ ! -f "$BUILDS" ] || ! grep -qv '^\s*\(#\|$\)' "$BUILDS"; then
  echo "no builds listed in $BUILDS" >"$LOG_DIR/builds.log"
  record 1 "build list" "$LOG_DIR/builds.log"
fi

while read -r top filelist _; do
  case "$top" in '' | '#'*) continue ;; esac
  if [ -f "$filelist" ]; then
    lint_top "$top" "$top" "$top" -f "$filelist"
  else
    for tool in verilator slang; do
      echo "missing file list $filelist" >"$LOG_DIR/$top.$tool.log"
      record 1 "$tool $top" "$LOG_DIR/$top.$tool.log"
    done
  fi
done <"$BUILDS"

# ----------------------------------------------------------------------------
# Layout builds
# ----------------------------------------------------------------------------

# The DMA engine is also linted at its entry in the PARAMS table of
# scripts/flow.sh, because its index widths follow the context and tag
# counts. Each line gives a top and its file lists.
LAYOUT_BUILDS=(
  "scn_dma rtl/common/common.f rtl/dma/dma.f"
)

for build in "${LAYOUT_BUILDS[@]}"; do
  read -r top lists <<<"$build"
  pairs=$(sed -n "/^declare -A PARAMS=(/,/^)/s/^ *\[$top\]=\"\(.*\)\"$/\1/p" scripts/flow.sh)
  file_args=()
  for list in $lists; do file_args+=(-f "$list"); done
  param_args=()
  read -ra words <<<"$pairs"
  for ((i = 0; i + 1 < ${#words[@]}; i += 2)); do
    param_args+=("-G${words[i]}=${words[i + 1]}")
  done
  if [ ${#param_args[@]} -eq 0 ] || [ $((${#words[@]} % 2)) -ne 0 ]; then
    log="$LOG_DIR/$top.layout.verilator.log"
    echo "no name and value pairs of $top in the PARAMS table of scripts/flow.sh" >"$log"
    record 1 "verilator $top at ${pairs:-no parameters}" "$log"
    continue
  fi

  lint_top "$top at $pairs" "$top.layout" "$top" "${file_args[@]}" "${param_args[@]}"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
