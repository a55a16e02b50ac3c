#!/usr/bin/env bash
# ============================================================================
# elab.sh
# Yosys elaboration checks of shipped builds
# ============================================================================

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

BUILDS=rtl/builds.txt
LOG_DIR=build/elab
mkdir -p "$LOG_DIR"

# read_slang turns an incomplete always_comb into a mux that feeds itself, so
# such a latch shows up as a logic loop in check and scc. The select catches
# always_latch.

# Every one of these lines must appear in the log, so a pass that did not run
# is a failure
REQUIRED=(
  'Executing PROC_DLATCH pass'
  'ELAB no latch'
  'Executing CHECK pass'
  'Found and reported 0 problems.'
  'Executing SCC pass'
  'Found 0 SCCs.'
)

if [ ! -f "$BUILDS" ]; then
  echo "no build list $BUILDS"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
builds=0

# read_slang flattens the whole design, and 1,024 PE copies need more memory
# than the machine has, so the full build reads the PE group as a black box
# and the group is checked as a build of its own. Every group output comes
# from a flop, so no loop can pass through a group instance.
BLACKBOX_PE="--blackboxed-module scn_pe_group"

while read -r top filelist extra; do
  case "$top" in '' | '#'*) continue ;; esac
  builds=$((builds + 1))
  log="$LOG_DIR/$top.log"
  status=0
  slang_args=""
  [ "$extra" = "blackbox-pe" ] && slang_args=$BLACKBOX_PE

  if [ ! -f "$filelist" ]; then
    echo "missing file list $filelist" >"$log"
    status=1
  else
    yosys -q -l "$log" -p "
      read_slang $slang_args -f $filelist --top $top
      hierarchy -check -top $top
      proc
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
      log ELAB no latch
      flatten
      check -assert
      scc
    " >/dev/null 2>&1 || status=1
    for line in "${REQUIRED[@]}"; do
      if ! grep -qF "$line" "$log"; then
        echo "missing from log: $line" >>"$log.missing"
        status=1
      fi
    done
  fi

  if [ "$status" -eq 0 ]; then
    passed=$((passed + 1))
    printf 'PASS elab %s\n' "$top"
  else
    failed=$((failed + 1))
    printf 'FAIL elab %s (see %s)\n' "$top" "$log"
  fi
done < <(
  awk '$1 !~ /^#/ && NF >= 2 { print $1, $2, ($1 == "scn_npu_top" ? "blackbox-pe" : "") }' \
    "$BUILDS" 2>/dev/null
  echo "scn_pe_group rtl/scn_npu.f"
)

if [ "$builds" -eq 0 ]; then
  echo "no builds listed in $BUILDS"
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
