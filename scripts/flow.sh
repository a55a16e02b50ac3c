#!/usr/bin/env bash
# ============================================================================
# flow.sh
# OpenROAD flow runs for synth and pnr
# ============================================================================
#
# scripts/flow.sh synth                 full scn_npu_top, cells and slack
# scripts/flow.sh unit <top>            one unit to synthesis and timing
# scripts/flow.sh macro <top>           LEF and Liberty abstract of a unit
# scripts/flow.sh pnr [<top> ...]       units to routed, DRC and timing
# scripts/flow.sh canon <top>           front-end output of a unit only

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
BUILD=${BUILD:-$ROOT/build/syn}
mkdir -p "$BUILD"
FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export NUM_CORES=${NUM_CORES:-3}

# ----------------------------------------------------------------------------
# Layout builds
# ----------------------------------------------------------------------------
# Units past 40,000 cells are built at reduced parameters, given as Tcl name
# and value pairs. The vector unit and quantizer take their lane count from
# the array width, so only the row count of the array can shrink.
# FULL_SIZE=1 in the environment builds every unit at its shipped size.
declare -A PARAMS=(
  [scn_spad]="NUM_BANKS 4"
  [scn_mac_array]="ROWS 4"
  [scn_operand_stager]="Rows 8 Cols 8"
)

# Make variables of single units. The vector unit skips resource sharing
# (syn/config.mk, SCN_SHARE). The fault unit has 6,837 pins on 2,054 um2 of
# cells, and at 30% utilization its die edge holds only 6,768 pin positions.
declare -A UNIT_VARS=(
  [scn_vector]="SCN_SHARE=0"
  [scn_fault_ctr]="CORE_UTILIZATION=20"
)

PNR_UNITS=(
  scn_fault_ctr scn_ctx_sched scn_host_if scn_cmd_proc scn_dma scn_spad
  scn_operand_stager scn_mac_array scn_vector scn_quantizer
)

# The top takes the PE group as an abstract, so its 128 instances are neither
# mapped nor loaded into the timer one by one.
TOP_ABSTRACTS=${TOP_ABSTRACTS-scn_pe_group}

# A reduced top sets the array size with these defines
TOP_DEFINES=${TOP_DEFINES:-}

unit_params() {
  [ -n "${FULL_SIZE:-}" ] || echo "${PARAMS[$1]:-}"
}

orfs() {
  local top=$1
  shift
  mkdir -p "$BUILD/$top"
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$ROOT/syn/config.mk" \
    WORK_HOME="$BUILD/$top" \
    SCN_TOP="$top" \
    SCN_PARAMS="$(unit_params "$top")" \
    SCN_ABSTRACT_HOME="$BUILD" \
    ${UNIT_VARS[$top]:-} \
    "$@"
}

# An abstract is cut from the netlist after pin placement. Its Liberty
# models carry the setup, hold and clock-to-output arcs of each corner.
abstract() {
  local top=$1
  local base=$BUILD/$top/results/asap7/$top/base
  orfs "$top" synth
  orfs "$top" do-floorplan do-3_1_place_gp_skip_io do-3_2_place_iop
  orfs "$top" do-generate_abstract ABSTRACT_SOURCE=3_2_place_iop
  ls "$base/$top.lef" "$base/${top}_WC.lib" "$base/${top}_BC.lib"
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
synth_report() {
  local top=$1
  shift
  orfs "$top" run RUN_SCRIPT="$ROOT/syn/timing.tcl" RUN_LOG_NAME_STEM=timing "$@" \
    >"$BUILD/$top/timing.log" 2>&1
  grep -E '^(scn_cells|scn_flops|scn_macros|worst slack)' "$BUILD/$top/timing.log"
  grep -E 'Chip area for' "$BUILD/$top/reports/asap7/$top/base/synth_stat.txt" |
    tail -n 1
}

# Corner slack, cells and unrouted nets come from the routed database with
# its extracted parasitics, the rest from the flow's own metrics.
route_report() {
  local top=$1
  orfs "$top" run RUN_SCRIPT="$ROOT/syn/layout_timing.tcl" RUN_LOG_NAME_STEM=layout_timing \
    >"$BUILD/$top.layout_timing.log" 2>&1
  "$ROOT/scripts/pnr_report.py" "$BUILD/$top" "$top"
}

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
case "${1:-}" in
  synth)
    for top in $TOP_ABSTRACTS; do
      abstract "$top" >"$BUILD/$top.macro.log" 2>&1
    done
    orfs scn_npu_top synth SCN_ABSTRACTS="$TOP_ABSTRACTS" SCN_DEFINES="$TOP_DEFINES" \
      >"$BUILD/scn_npu_top.synth.log" 2>&1
    synth_report scn_npu_top SCN_ABSTRACTS="$TOP_ABSTRACTS" SCN_DEFINES="$TOP_DEFINES"
    ;;
  unit)
    orfs "$2" synth >"$BUILD/$2.synth.log" 2>&1
    synth_report "$2"
    ;;
  macro)
    abstract "$2" >"$BUILD/$2.macro.log" 2>&1
    ;;
  canon)
    orfs "$2" do-yosys-canonicalize >"$BUILD/$2.canon.log" 2>&1
    ;;
  pnr)
    shift
    units=("$@")
    [ ${#units[@]} -eq 0 ] && units=("${PNR_UNITS[@]}")
    status=0
    for top in "${units[@]}"; do
      echo "== $top"
      if ! orfs "$top" finish >"$BUILD/$top.pnr.log" 2>&1; then
        echo "$top: flow failed, see $BUILD/$top.pnr.log"
        status=1
        continue
      fi
      route_report "$top" || status=1
    done
    exit $status
    ;;
  *)
    echo "usage: $0 synth | unit <top> | macro <top> | canon <top> | pnr [<top> ...]" >&2
    exit 2
    ;;
esac
