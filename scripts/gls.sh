#!/usr/bin/env bash
# ============================================================================
# gls.sh
# Gate-level reset checks and top-level case
# ============================================================================
#
# scripts/gls.sh netlists    picks the netlists of the present RTL
# scripts/gls.sh reset       each unit netlist leaves reset with known outputs
# scripts/gls.sh top [case]  one top-level case with the unit netlists
# Environment: GLS_BUILDS, the flow build folders searched for netlists
# (build/syn and build/syn_full unless set), GLS_RESET_UNITS, GLS_TOP_UNITS
# and GLS_CASE.

set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"
FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
OUT=$ROOT/build/gls
GLS_BUILDS=${GLS_BUILDS:-$ROOT/build/syn $ROOT/build/syn_full}
GLS_CASE=${GLS_CASE:-gemm_single_tile_store}
read -r -a RESET_UNITS <<<"${GLS_RESET_UNITS:-scn_fault_ctr scn_ctx_sched scn_host_if scn_cmd_proc \
  scn_dma scn_spad scn_operand_stager scn_mac_array scn_vector scn_quantizer}"
read -r -a TOP_UNITS <<<"${GLS_TOP_UNITS:-scn_host_if scn_cmd_proc scn_ctx_sched scn_dma scn_spad \
  scn_fault_ctr}"
STDCELL=$FLOW_HOME/platforms/asap7/verilog/stdcell
RAMS=(dv/models/fakeram7_*.v)

# ----------------------------------------------------------------------------
# Netlists
# ----------------------------------------------------------------------------
# A netlist is taken only when the front-end output of its synthesis
# (1_1_yosys_canonicalize.rtlil, beside it) equals that of the present RTL at
# the wanted size. The flow writes that file without paths, so a netlist made
# in another clone of the same sources passes, and one made from other
# sources or parameters is refused. The reset check wants each unit at its
# layout size (the reduced parameters of scripts/flow.sh), the top-level case
# every unit at full size.
#
# A layout build that takes the abstracts of its sub-modules holds black
# boxes, which cannot leave reset from X. The reset check therefore takes
# the synthesis of the whole unit at its layout parameters (WHOLE=1 in
# scripts/flow.sh), and its reference is made the same way.

# reference <size> <top>: the present front-end output, made again when a
# source, flow setting or this script is newer than it
reference() {
  local size=$1 top=$2 dir=$OUT/canon/$1 file full= whole=
  file=$dir/$top/results/asap7/$top/base/1_1_yosys_canonicalize.rtlil
  if [ -f "$file" ] && [ -z "$(find rtl syn scripts/flow.sh scripts/flist.sh scripts/gls.sh -newer "$file" | head -n 1)" ]; then
    echo "$file"
    return 0
  fi
  rm -rf "${dir:?}/$top"
  mkdir -p "$dir"
  if [ "$size" = full ]; then
    full=1
  else
    whole=1
  fi
  BUILD=$dir FULL_SIZE=$full WHOLE=$whole scripts/flow.sh canon "$top" || return 1
  [ -f "$file" ] && echo "$file"
}

# netlist <size> <top>: a layout netlist (6_final.v) ahead of a synthesized
# one (1_2_yosys.v), in the order of GLS_BUILDS. A layout netlist older than
# the front-end output beside it belongs to an earlier synthesis.
netlist() {
  local size=$1 top=$2 wanted build base stage
  if ! wanted=$(reference "$size" "$top"); then
    echo "$top: the front end failed on the present RTL, see $OUT/canon/$size/$top.canon.log" >&2
    return 1
  fi
  for build in $GLS_BUILDS; do
    base=$build/$top/results/asap7/$top/base
    for stage in 6_final 1_2_yosys; do
      [ -f "$base/$stage.v" ] || continue
      if ! cmp -s "$base/1_1_yosys_canonicalize.rtlil" "$wanted"; then
        echo "$top: $base/$stage.v refused, not made from the present RTL at $size size" >&2
      elif [ "$base/1_1_yosys_canonicalize.rtlil" -nt "$base/$stage.v" ]; then
        echo "$top: $base/$stage.v refused, older than its synthesis" >&2
      else
        echo "$base/$stage.v"
        return 0
      fi
    done
  done
  return 1
}

# find_netlists <size> <top ...>: writes $OUT/<size>/netlists.txt with the
# unit, the copy and the source of each netlist found. Each netlist is
# copied, so that a flow run in its build folder cannot change it during a
# simulation build.
find_netlists() {
  local size=$1 top file dir=$OUT/$1
  shift
  mkdir -p "$dir/netlists"
  : >"$dir/netlists.txt"
  for top in "$@"; do
    if file=$(netlist "$size" "$top"); then
      cp "$file" "$dir/netlists/$top.v"
      echo "$top $dir/netlists/$top.v $file" >>"$dir/netlists.txt"
    else
      echo "$top: no netlist of the present RTL at $size size" >&2
    fi
  done
  cat "$dir/netlists.txt"
}

# ----------------------------------------------------------------------------
# Reset from X in Icarus
# ----------------------------------------------------------------------------
# Port width warnings fail the build, because a narrow connection would hide
# unknown bits from the check.
reset_check() {
  local top=$1 file=$2 source=$3 dir=$OUT/$1
  mkdir -p "$dir"
  if ! iverilog -g2012 -I dv/gls -s "tb_gls_$top" -o "$dir/sim.vvp" \
    "$STDCELL"/asap7sc7p5t_*_RVT_TT_*.v "$STDCELL/empty.v" "${RAMS[@]}" \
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
# Verilator reads each netlist with its combinational cells and flops
# rewritten as assignments and processes (scripts/gls_netlist.py), because
# its front end spends about 3.5 times as long on a netlist of cell
# instances. The functions come from the platform's cell models, with the
# specify blocks cut off. Other sequential cells stay instances of
# dv/gls/asap7_seq_cells.v.
flatten_netlists() {
  local top copy source
  rm -rf "$OUT/full/flat"
  mkdir -p "$OUT/full/flat"
  while read -r top copy source; do
    python3 scripts/gls_netlist.py --cells "$STDCELL"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_*.v \
      --out "$OUT/full/flat/$top.v" "$copy" >&2 || return 1
  done <"$OUT/full/netlists.txt"
}

# The file list is the testbench's own, with each netlisted unit's modules
# and checkers replaced by its netlist. Packages stay, because the rest of
# the design and the testbench import them.
netlist_of() {
  local unit
  unit=$(basename "${1#-f }" .f)
  awk -v u="scn_${unit%_chk}" -v d="$OUT/full/flat" '$1 == u { print d "/" u ".v" }' "$OUT/full/netlists.txt"
}

top_list() {
  local line file
  flatten_netlists || return 1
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
    printf '%s\n' dv/gls/asap7_seq_cells.v "$STDCELL/empty.v" "${RAMS[@]}"
  } >"$OUT/tb_top_gls.f"
}

case "${1:-}" in
  netlists)
    find_netlists layout "${RESET_UNITS[@]}" >/dev/null
    find_netlists full "${TOP_UNITS[@]}" >/dev/null
    echo "layout size:"
    cat "$OUT/layout/netlists.txt"
    echo "full size:"
    cat "$OUT/full/netlists.txt"
    ;;
  reset)
    find_netlists layout "${RESET_UNITS[@]}" >/dev/null
    status=0
    for top in "${RESET_UNITS[@]}"; do
      read -r _ file source < <(awk -v u="$top" '$1 == u' "$OUT/layout/netlists.txt")
      if [ -z "${file:-}" ]; then
        echo "FAIL $top: no netlist of the present RTL at layout size"
        status=1
      else
        reset_check "$top" "$file" "$source" || status=1
      fi
      file=
    done
    exit $status
    ;;
  top)
    find_netlists full "${TOP_UNITS[@]}" >/dev/null
    top_list || exit 1
    status=0
    for top in "${TOP_UNITS[@]}"; do
      if ! awk -v u="$top" '$1 == u { found = 1 } END { exit !found }' "$OUT/full/netlists.txt"; then
        echo "FAIL $top: no full-size netlist of the present RTL, the case ran with its RTL"
        status=1
      fi
    done
    # The top stamp of scripts/run_tests.sh covers rtl/ and dv/tb/ but not
    # the netlists, so the top is built again when the netlists change.
    stamp=$(cat "$OUT/tb_top_gls.f" "$OUT"/full/flat/*.v | sha1sum | cut -d' ' -f1)
    if [ "$stamp" != "$(cat "$OUT/netlists.stamp" 2>/dev/null)" ]; then
      rm -f "$OUT/top/stamp"
      echo "$stamp" >"$OUT/netlists.stamp"
    fi
    OUT=$OUT TOP_TB_F=$OUT/tb_top_gls.f scripts/run_tests.sh "${2:-$GLS_CASE}" || status=1
    exit $status
    ;;
  *)
    echo "usage: $0 netlists | reset | top [case]" >&2
    exit 2
    ;;
esac
