#!/usr/bin/env bash
# ============================================================================
# flist.sh
# Flatten a .f file list into absolute source paths
# ============================================================================

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)

expand() {
  local line
  while read -r line; do
    line=${line%%#*}
    line=${line%%//*}
    [ -z "${line// /}" ] && continue
    case "$line" in
      -f\ *) expand <"$ROOT/${line#-f }" ;;
      *) echo "$ROOT/$line" ;;
    esac
  done
}

for list in "$@"; do expand <"$list"; done | tr '\n' ' '
