#!/usr/bin/env bash
# ============================================================================
# arrays.sh
# Memories and flop arrays over 4,096 bits
# ============================================================================

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

LIMIT=${LIMIT:-4096}
OUT=build/arrays
mkdir -p "$OUT"

# The PE group holds no array and is read as a black box, as in elab.sh.
# Memories are collected but not mapped, so an inferred memory stays one
# $mem_v2 cell and a register array stays a set of flops.
yosys -q -l "$OUT/yosys.log" -p "
  read_slang --blackboxed-module scn_pe_group -f rtl/scn_npu.f --top scn_npu_top
  hierarchy -top scn_npu_top
  proc
  opt_clean
  memory -nomap
  tee -q -o $OUT/stat.txt stat -width
  tee -q -o $OUT/storage.il dump t:\$mem_v2 t:*ff* t:*dlatch*
" >/dev/null

# read_slang flattens the design, so names are hierarchical. Memories are
# listed by cell and flops by the wire that they drive, with the element
# index of an unpacked array dropped, so the elements of one array are summed.
awk -v limit="$LIMIT" '
  $1 == "cell"                         { type = $2; width = 0; size = 1 }
  $1 == "parameter" && $2 == "\\WIDTH" { width = $3 }
  $1 == "parameter" && $2 == "\\SIZE"  { size = $3 }
  $1 == "parameter" && $2 == "\\MEMID" { memid = $3 }
  $1 == "connect" && $2 == "\\Q" {
    base = $3
    sub(/^\\/, "", base)
    while (base ~ /\[[0-9]+\]$/) sub(/\[[0-9]+\]$/, "", base)
    bits[base] += width
  }
  $1 == "end" && type == "$mem_v2" {
    gsub(/^"\\\\|"$/, "", memid)
    mems[memid] = size * width
    type = ""
  }
  END {
    for (k in mems) if (mems[k] > limit) print "memory", k, mems[k]
    for (k in bits) if (bits[k] > limit) print "flops", k, bits[k]
  }
' "$OUT/storage.il" | sort -k1,1 -k2,2 | column -t
