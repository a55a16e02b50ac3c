#!/usr/bin/env bash
# ============================================================================
# gls.sh
# Gate-level reset checks and top-level case
# ============================================================================
#
# scripts/gls.sh reset       each unit netlist leaves reset with known outputs
# scripts/gls.sh top [case]  one top-level case with the unit netlists
# Environment: GLS_BUILDS, the flow build folders searched for netlists
# (build/syn unless set), GLS_UNITS and GLS_CASE.

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"
FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
OUT=$ROOT/build/gls
GLS_BUILDS=${GLS_BUILDS:-$ROOT/build/syn}
GLS_CASE=${GLS_CASE:-gemm_single_tile_store}
read -r -a UNITS <<<"${GLS_UNITS:-scn_fault_ctr scn_ctx_sched scn_host_if scn_cmd_proc}"
CELLS=("$FLOW_HOME"/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
RAMS=(dv/models/fakeram7_*.v)

# A layout netlist is taken ahead of a synthesized one. A unit with neither
# is synthesized into build/syn. Each netlist is copied, so that a flow run
# in its build folder cannot change it during a simulation build.
netlist() {
  local top=$1 stage build file
  for stage in 6_final 1_2_yosys; do
    for build in $GLS_BUILDS; do
      file=$build/$top/results/asap7/$top/base/$stage.v
      [ -f "$file" ] && echo "$file" && return 0
    done
  done
  return 1
}

find_netlists() {
  local top file
  mkdir -p "$OUT"
  for top in "${UNITS[@]}"; do
    if ! file=$(netlist "$top"); then
      echo "$top: no netlist, synthesizing" >&2
      mkdir -p "$ROOT/build/syn"
      BUILD=$ROOT/build/syn scripts/flow.sh unit "$top" >&2 || return 1
      file=$(GLS_BUILDS=$ROOT/build/syn netlist "$top") || return 1
    fi
    mkdir -p "$OUT/netlists"
    cp "$file" "$OUT/netlists/$top.v"
    echo "$top $OUT/netlists/$top.v $file"
  done >"$OUT/netlists.txt"
  cat "$OUT/netlists.txt"
}

# ----------------------------------------------------------------------------
# Reset from X in Icarus
# ----------------------------------------------------------------------------
# Port width warnings fail the build, because a narrow connection would hide
# unknown bits from the check.
reset_check() {
  local top=$1 file=$2 source=$3 dir=$OUT/$1
  mkdir -p "$dir"
  if ! iverilog -g2012 -I dv/gls -s "tb_gls_$top" -o "$dir/sim.vvp" "${CELLS[@]}" "${RAMS[@]}" \
    dv/gls/open_inputs_pull0.vh "$file" dv/gls/open_inputs_end.vh "dv/gls/tb_gls_$top.sv" \
    >"$dir/build.log" 2>&1; then
    echo "FAIL $top: build, see $dir/build.log"
    return 1
  fi
  if grep -E "error|expects [0-9]+ bits" "$dir/build.log"; then
    echo "FAIL $top: build warnings, see $dir/build.log"
    return 1
  fi
  if ! vvp -n "$dir/sim.vvp" >"$dir/run.log" 2>&1 || ! grep -q "^PASS" "$dir/run.log"; then
    echo "FAIL $top: see $dir/run.log"
    return 1
  fi
  echo "PASS $top ($source)"
}

# ----------------------------------------------------------------------------
# Top-level case in Verilator
# ----------------------------------------------------------------------------
# The file list is the testbench's own, with each netlisted unit's modules
# and checkers replaced by its netlist. Packages stay, because the rest of
# the design and the testbench import them.
netlist_of() {
  local unit
  unit=$(basename "${1#-f }" .f)
  awk -v u="scn_${unit%_chk}" '$1 == u { print $2 }' "$OUT/netlists.txt"
}

top_list() {
  local line file
  {
    while read -r line; do
      if [ "$line" = "-f rtl/scn_npu.f" ]; then
        while read -r file; do
          if [ -n "$(netlist_of "$file")" ]; then
            grep '_pkg\.sv$' "${file#-f }"
            netlist_of "$file"
          else
            echo "$file"
          fi
        done <rtl/scn_npu.f
      elif [ -z "$(netlist_of "$line")" ]; then
        echo "$line"
      fi
    done <dv/tb/tb_top.f
    printf '%s\n' "${CELLS[@]}" "${RAMS[@]}"
  } >"$OUT/tb_top_gls.f"
}

case "${1:-}" in
  reset)
    find_netlists || exit 1
    status=0
    while read -r top file source; do
      reset_check "$top" "$file" "$source" || status=1
    done <"$OUT/netlists.txt"
    exit $status
    ;;
  top)
    find_netlists || exit 1
    top_list
    OUT=$OUT TOP_TB_F=$OUT/tb_top_gls.f scripts/run_tests.sh "${2:-$GLS_CASE}"
    ;;
  *)
    echo "usage: $0 reset | top [case]" >&2
    exit 2
    ;;
esac
