#!/usr/bin/env bash
# ============================================================================
# formal.sh
# Run every SymbiYosys proof and count the results
# ============================================================================

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
OUT_DIR="$ROOT/build/formal"
mkdir -p "$OUT_DIR"

passed=0
failed=0
proofs=0

# A missing tool fails every proof rather than skipping it
tools_ok=1
for tool in sby yosys yosys-abc yosys-smtbmc; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    tools_ok=0
  fi
done

# sby resolves [files] against the working directory, so it runs from
# dv/formal
cd "$ROOT/dv/formal" || exit 1

# Proofs run FORMAL_JOBS at a time, longest first, because the scheduler
# bound alone takes as long as all the others together
FORMAL_JOBS=${FORMAL_JOBS:-3}
ORDER=(scn_ctx_sched_bound.sby)

run_proof() {
  local sby_file=$1 name=${1%.sby} log start status seconds
  log="$OUT_DIR/$name.log"
  start=$(date +%s)
  status=FAIL
  if [ "$tools_ok" -eq 1 ]; then
    sby -f -d "$OUT_DIR/$name" "$sby_file" >"$log" 2>&1
    # Only a final PASS counts. UNKNOWN, ERROR, TIMEOUT and FAIL do not.
    if grep -qE '\] DONE \(PASS, rc=0\)$' "$log"; then
      status=PASS
    fi
  else
    echo "tools missing" >"$log"
  fi
  seconds=$(($(date +%s) - start))
  echo "$status" >"$OUT_DIR/$name.status"
  if [ "$status" != PASS ]; then
    grep -E 'failed assertion|DONE \(' "$log" | sed 's/^/    /' | tail -5
  fi
  printf '%s formal %s (%ds)\n' "$status" "$name" "$seconds"
}

files=()
for sby_file in "${ORDER[@]}" *.sby; do
  [ -e "$sby_file" ] || continue
  case " ${files[*]} " in *" $sby_file "*) continue ;; esac
  files+=("$sby_file")
done

for sby_file in "${files[@]}"; do
  proofs=$((proofs + 1))
  rm -f "$OUT_DIR/${sby_file%.sby}.status"
  while [ "$(jobs -rp | wc -l)" -ge "$FORMAL_JOBS" ]; do
    wait -n
  done
  run_proof "$sby_file" &
done
wait

for sby_file in "${files[@]}"; do
  if [ "$(cat "$OUT_DIR/${sby_file%.sby}.status" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

if [ "$proofs" -eq 0 ]; then
  echo "no proofs in dv/formal"
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
