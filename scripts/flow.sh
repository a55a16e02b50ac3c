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
# scripts/flow.sh pins <top>            one unit to floorplan and pin placement
# scripts/flow.sh grid <top>            power grid check of a unit floorplan
# scripts/flow.sh report <top>          checks of a finished layout again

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
# and value pairs, so that each layout stays under 50,000 cells. The figures
# are in the implementation document, sections 4 and 6.1 to 6.4. FULL_SIZE=1
# in the environment builds every unit at its shipped size. The flow does not
# see a changed entry, so the build folder of a unit must be removed after
# its entry changes.
declare -A PARAMS=(
  [scn_cmd_proc]="NUM_CTX 2"
  [scn_cmd_decode]="NUM_CTX 2"
  [scn_cmd_tile_gen]="NUM_CTX 2"
  [scn_dma]="NUM_CTX 2 RD_TAGS 4 WR_TAGS 2 RESP_DEPTH 4"
  [scn_dma_rd]="NUM_CTX 2 RD_TAGS 4"
  [scn_dma_wr]="NUM_CTX 2 WR_TAGS 2 RESP_DEPTH 4"
  [scn_spad]="NUM_BANKS 2 BANK_WORDS 256 STG_LANES 6 WB_LANES 4 VEC_LANES 4 DMA_RD_LANES 2 DMA_WR_LANES 2"
  [scn_operand_stager]="Rows 8 Cols 4 KnDepth 4"
  [scn_stg_wave]="Rows 8 Cols 4 KnDepth 4"
  [scn_stg_walkers]="Rows 8 Cols 4"
  [scn_stg_slots]="Rows 8 Cols 4"
  [scn_stg_conv_rows]="Rows 8"
  [scn_stg_scale_gather]="Rows 8"
  [scn_pe_group]="GROUP 2"
  [scn_mac_array]="ROWS 4 COLS 4 GROUP 2"
  [scn_vector]="LANES 8"
  [scn_vec_job]="LANES 8 RD_LANES 2"
  [scn_vec_dwconv_mac]="LANES 8 RD_LANES 2"
  [scn_vec_dwconv_read]="RD_LANES 2"
  [scn_vec_fadd]="AHEAD 1"
  [scn_vec_out_buffer]="WIDTH 1282"
)

# A unit that no parameter brings under 50,000 cells is laid out as its
# largest sub-modules. Each sub-module named here is a layout of its own, at
# its own entry in PARAMS, and the unit takes its LEF and Liberty abstract in
# place of the logic. The parameters that the unit passes to a sub-module
# must therefore agree with that entry. FULL_SIZE=1 builds every unit whole,
# and WHOLE=1 builds it whole at its PARAMS entry, which gives the cells of
# each sub-module from one synthesis.
declare -A UNIT_ABSTRACTS=(
  [scn_cmd_proc]="scn_cmd_decode scn_cmd_tile_gen"
  [scn_cmd_decode]="scn_cmd_geom"
  [scn_dma]="scn_dma_rd scn_dma_wr"
  [scn_operand_stager]="scn_stg_wave scn_stg_walkers scn_stg_slots"
  [scn_stg_walkers]="scn_stg_conv_rows scn_stg_scale_gather"
  [scn_mac_array]="scn_pe_group"
  [scn_quantizer]="scn_quant_prescale scn_quant_lane scn_quant_wb"
  [scn_quant_prescale]="scn_vec_fmul"
  # The multiplier abstract is cut without AHEAD and the add abstract with
  # it, so a vector build names one only where every instance agrees
  [scn_vector]="scn_vec_job scn_vec_func scn_vec_norm scn_vec_attn scn_vec_convert scn_vec_add"
  # The DWCONV sequencer is built inside the job, which takes the multiply
  # and read builds itself. As a build of its own, scn_vec_dwconv nested the
  # multiplier four deep below scn_vector, and the grid of syn/pdn.tcl has
  # no strap layer past M9 for the fourth level.
  [scn_vec_job]="scn_vec_dwconv_mac scn_vec_dwconv_read"
  [scn_vec_dwconv_mac]="scn_vec_fmul"
  [scn_vec_func]="scn_vec_gelu"
  [scn_vec_gelu]="scn_vec_exp scn_vec_recip"
  [scn_vec_norm]="scn_vec_softmax scn_vec_layernorm scn_vec_out_buffer scn_vec_fadd"
  [scn_vec_softmax]="scn_vec_exp scn_vec_recip"
  [scn_vec_layernorm]="scn_vec_rsqrt scn_vec_reduce"
  [scn_vec_attn]="scn_vec_attn_load scn_vec_attn_lane scn_vec_attn_row"
  [scn_vec_attn_lane]="scn_vec_fmul scn_vec_fadd scn_vec_exp"
  [scn_vec_attn_row]="scn_vec_fmul scn_vec_fadd scn_vec_exp scn_vec_recip"
)

# Make variables of single units. The vector unit skips resource sharing
# (syn/config.mk, SCN_SHARE). The fault unit keeps the 20% utilization of its
# earlier layouts, when 6,837 pins sized its die, because its clean layout
# with the 823 pins of the read port was made at 20%. The host interface
# repairs hold to 10 ps, because at 25 ps the repair after clock tree
# synthesis reached its buffer limit with every path already positive, and
# so do the sum tree, the output buffer and the DWCONV reader of the vector
# unit, the slot build of the stager, the write-back of the quantizer, the
# row entries of the attention epilogue and the store path of the DMA engine,
# whose first layouts stopped the same way at 8.0, 18.2, -4.9, 0.0, 2.8, -9.5
# and 4.5 ps. The
# slot build of the stager has 8,472 pins, and at 30% its die edge held
# 6,412 positions (PPL-0024), so it is laid out at 15%. The scheduler places
# its clock pin alone with syn/clock_pin.tcl, because both of its layouts
# kept two M5 spacing violations between clk and the signal pins on the
# tracks beside it, and the slot build does the same after its second layout
# ended that way. The drain buffer takes the clocks of its eight RAM macros
# from the register tree with syn/macro_clock.tcl after clock tree synthesis,
# which then runs the timing repair in place of the flow, and repairs hold to
# 10 ps (implementation document, section 6.2).
declare -A UNIT_VARS=(
  [scn_vector]="SCN_SHARE=0"
  [scn_ctx_sched]="PRE_IO_PLACEMENT_TCL=$ROOT/syn/clock_pin.tcl"
  [scn_fault_ctr]="CORE_UTILIZATION=20"
  [scn_host_if]="HOLD_SLACK_MARGIN=10"
  [scn_vec_reduce]="HOLD_SLACK_MARGIN=10"
  [scn_vec_out_buffer]="HOLD_SLACK_MARGIN=10"
  [scn_vec_dwconv_read]="HOLD_SLACK_MARGIN=10"
  [scn_stg_slots]="CORE_UTILIZATION=15 HOLD_SLACK_MARGIN=10 PRE_IO_PLACEMENT_TCL=$ROOT/syn/clock_pin.tcl"
  [scn_quant_wb]="HOLD_SLACK_MARGIN=10"
  [scn_vec_attn_load]="HOLD_SLACK_MARGIN=10"
  [scn_dma_wr]="HOLD_SLACK_MARGIN=10"
  [scn_mac_drain]="SKIP_CTS_REPAIR_TIMING=1 POST_CTS_TCL=$ROOT/syn/macro_clock.tcl HOLD_SLACK_MARGIN=10"
)

# The unit tops, with the sub-modules laid out on their own ahead of the
# unit that takes them as abstracts. The block accumulator is laid out
# inside the PE group, because its top is no physical boundary: alone it
# has a combinational path from the PE accumulator back to the PE that
# misses the port budgets of the constraint file.
PNR_UNITS=(
  scn_fault_ctr scn_ctx_sched scn_host_if scn_cmd_geom scn_cmd_decode
  scn_cmd_tile_gen scn_cmd_proc scn_dma_rd scn_dma_wr scn_dma scn_spad
  scn_stg_wave scn_stg_conv_rows scn_stg_scale_gather scn_stg_walkers
  scn_stg_slots scn_operand_stager scn_pe_group scn_mac_drain scn_mac_array
  scn_vec_fmul scn_vec_dwconv_mac scn_vec_dwconv_read scn_vec_job
  scn_vec_exp scn_vec_recip scn_vec_rsqrt scn_vec_gelu scn_vec_func
  scn_vec_reduce scn_vec_softmax scn_vec_layernorm
  scn_vec_out_buffer scn_vec_fadd scn_vec_norm scn_vec_attn_load
  scn_vec_attn_lane scn_vec_attn_row scn_vec_attn scn_vec_convert scn_vec_add
  scn_vector scn_quant_prescale scn_quant_lane scn_quant_wb
  scn_quantizer
)

# The top takes the PE group as an abstract, so its 128 instances are neither
# mapped nor loaded into the timer one by one. The top and its abstracts are
# built at the shipped size, the abstracts under $BUILD/full, so that they
# never meet the reduced layout builds of the same modules.
TOP_ABSTRACTS=${TOP_ABSTRACTS-scn_pe_group}

# A reduced top sets the array size with these defines
TOP_DEFINES=${TOP_DEFINES:-}

unit_params() {
  [ -n "${FULL_SIZE:-}" ] || echo "${PARAMS[$1]:-}"
}

unit_subs() {
  [ -n "${FULL_SIZE:-}${WHOLE:-}" ] || echo "${UNIT_ABSTRACTS[$1]:-}"
}

# WORK_BASE moves a build and its abstracts out of $BUILD
orfs() {
  local top=$1 home=${WORK_BASE:-$BUILD}
  shift
  mkdir -p "$home/$top"
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$ROOT/syn/config.mk" \
    WORK_HOME="$home/$top" \
    SCN_TOP="$top" \
    SCN_PARAMS="$(unit_params "$top")" \
    SCN_ABSTRACT_HOME="$home" \
    SCN_ABSTRACTS="$(unit_subs "$top")" \
    ${UNIT_VARS[$top]:-} \
    "$@"
}

# An abstract is cut after global placement, the design repair that
# follows it and a clock tree without timing repair. Its Liberty models
# carry the setup, hold and clock-to-output arcs of each corner. A model cut
# right after pin placement timed every high-fanout net unbuffered with
# placement wire loads: the pipeline advance into scn_quant_prescale took
# 10,785.7 ps of setup there. A model cut before its clock tree gave its
# clock pin the whole clock net as load (3,271.4 fF on scn_dma_rd), and the
# clock tree of scn_dma reached that pin 12.7 ns after the clock port. The
# cut places without the timing- and routability-driven passes, which on
# scn_quant_prescale and its 34 macros had not converged after 9 minutes,
# and it removes its placements and clock tree afterwards, so that a layout
# run places the build again with the flow's own settings. A build with a
# finished layout of its present netlist is cut from that layout instead, so
# that its models carry the routed clock tree and wires. The flow's do-
# steps always run, so an abstract newer than its netlist and than the
# abstracts that it takes is kept as it is. An abstract that takes abstracts
# must also be newer than syn/pdn.tcl, because its supply pins come from
# that grid.
abstract() {
  local top=$1 home=${WORK_BASE:-$BUILD} base sub file fresh=1 final=0
  base=$home/$1/results/asap7/$1/base
  orfs "$top" synth || return 1
  [ "$base/6_final.odb" -nt "$base/1_synth.odb" ] && final=1
  for file in "$base/$top.lef" "$base/${top}_WC.lib" "$base/${top}_BC.lib"; do
    [ "$file" -nt "$base/1_synth.odb" ] || fresh=0
    [ $final = 0 ] || [ "$file" -nt "$base/6_final.odb" ] || fresh=0
    for sub in $(unit_subs "$top"); do
      [ "$file" -nt "$home/$sub/results/asap7/$sub/base/$sub.lef" ] || fresh=0
      [ "$file" -nt "$ROOT/syn/pdn.tcl" ] || fresh=0
    done
  done
  if [ $fresh = 1 ]; then
    echo "$top: abstract is newer than its netlist, kept"
    return
  fi
  if [ $final = 1 ]; then
    orfs "$top" do-generate_abstract ABSTRACT_SOURCE=6_final || return 1
    ls "$base/$top.lef" "$base/${top}_WC.lib" "$base/${top}_BC.lib"
    return
  fi
  orfs "$top" do-floorplan do-3_1_place_gp_skip_io do-3_2_place_iop || return 1
  orfs "$top" do-3_3_place_gp do-3_4_place_resized \
    GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0 || return 1
  orfs "$top" do-3_5_place_dp do-3_place do-3_place.sdc do-4_1_cts \
    SKIP_CTS_REPAIR_TIMING=1 || return 1
  orfs "$top" do-generate_abstract ABSTRACT_SOURCE=4_1_cts || return 1
  rm -f "$base"/3_[3-5]_*.odb "$base"/3_place.{odb,sdc} "$base"/4_1_cts.odb "$base"/4_cts.sdc
  ls "$base/$top.lef" "$base/${top}_WC.lib" "$base/${top}_BC.lib"
}

# The abstracts that a unit build takes, cut first, with the abstracts that
# they take in turn
unit_abstracts() {
  local sub
  for sub in $(unit_subs "$1"); do
    unit_abstracts "$sub" || return 1
    if ! abstract "$sub" >"${WORK_BASE:-$BUILD}/$sub.macro.log" 2>&1; then
      echo "$sub: abstract failed, see ${WORK_BASE:-$BUILD}/$sub.macro.log"
      return 1
    fi
  done
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
synth_report() {
  local top=$1 home=${WORK_BASE:-$BUILD}
  shift
  orfs "$top" run RUN_SCRIPT="$ROOT/syn/timing.tcl" RUN_LOG_NAME_STEM=timing "$@" \
    >"$home/$top/timing.log" 2>&1
  grep -E '^(scn_cells|scn_flops|scn_macros|worst slack)' "$home/$top/timing.log"
  grep -E 'Chip area for' "$home/$top/reports/asap7/$top/base/synth_stat.txt" |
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
    export FULL_SIZE=1
    mkdir -p "$BUILD/full"
    for top in $TOP_ABSTRACTS; do
      WORK_BASE=$BUILD/full abstract "$top" >"$BUILD/full/$top.macro.log" 2>&1
    done
    orfs scn_npu_top synth SCN_ABSTRACTS="$TOP_ABSTRACTS" SCN_ABSTRACT_HOME="$BUILD/full" \
      SCN_DEFINES="$TOP_DEFINES" >"$BUILD/scn_npu_top.synth.log" 2>&1
    synth_report scn_npu_top SCN_ABSTRACTS="$TOP_ABSTRACTS" SCN_ABSTRACT_HOME="$BUILD/full" \
      SCN_DEFINES="$TOP_DEFINES"
    ;;
  unit)
    unit_abstracts "$2"
    orfs "$2" synth >"$BUILD/$2.synth.log" 2>&1
    synth_report "$2"
    ;;
  macro)
    unit_abstracts "$2"
    abstract "$2" >"$BUILD/$2.macro.log" 2>&1
    ;;
  report)
    route_report "$2"
    ;;
  canon)
    unit_abstracts "$2"
    orfs "$2" do-yosys-canonicalize >"$BUILD/$2.canon.log" 2>&1
    ;;
  pins)
    unit_abstracts "$2"
    orfs "$2" synth do-floorplan do-3_1_place_gp_skip_io do-3_2_place_iop \
      >"$BUILD/$2.pins.log" 2>&1
    ;;
  grid)
    if ! SCN_STAGE=2_floorplan orfs "$2" run RUN_SCRIPT="$ROOT/syn/layout_timing.tcl" \
      RUN_LOG_NAME_STEM=floorplan_grid >"$BUILD/$2.grid.log" 2>&1; then
      echo "$2: grid check failed, see $BUILD/$2.grid.log"
      exit 1
    fi
    grep -E '^scn_power' "$BUILD/$2.grid.log"
    [ "$(grep -cE '^scn_power_(grid|shapes) +V(DD|SS) 0$' "$BUILD/$2.grid.log")" = 4 ]
    ;;
  pnr)
    shift
    units=("$@")
    [ ${#units[@]} -eq 0 ] && units=("${PNR_UNITS[@]}")
    status=0
    for top in "${units[@]}"; do
      echo "== $top"
      if ! unit_abstracts "$top"; then
        status=1
        continue
      fi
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
    echo "usage: $0 synth | unit <top> | macro <top> | canon <top> | pins <top> | grid <top> | report <top> | pnr [<top> ...]" >&2
    exit 2
    ;;
esac
