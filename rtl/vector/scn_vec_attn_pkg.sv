// ============================================================================
// scn_vec_attn_pkg.sv
// Attention epilogue stages and chunk tag
// ============================================================================

package scn_vec_attn_pkg;
  import scn_vec_func_pkg::*;
  import scn_vec_stage_pkg::*;

  localparam int unsigned AttnChunkLanes = 4;
  localparam int unsigned AttnChunkW = 3;
  localparam int unsigned AttnSideDepth = 16;
  localparam int unsigned AttnSeqW = $clog2(AttnSideDepth);

  // ----------------------------------------------------------------------------
  // Stages of the S path
  // ----------------------------------------------------------------------------

  // Counted from the chunk entering at stage 0
  localparam int unsigned ScaledStage = FmulStages;
  localparam int unsigned TileMaxStage = ScaledStage + MaxTreeStages;
  localparam int unsigned NewMaxStage = TileMaxStage + 1;
  localparam int unsigned ShiftStage = NewMaxStage + 1;
  localparam int unsigned ExpInStage = ShiftStage + FaddStages;
  localparam int unsigned RescaleStage = NewMaxStage + FaddStages + VecExpStages;
  localparam int unsigned ExpOutStage = ExpInStage + VecExpStages;
  localparam int unsigned SumStage = ExpOutStage + SumTreeStages;
  localparam int unsigned CarryStage = SumStage - FmulStages;
  localparam int unsigned SOutStage = SumStage + FaddStages;

  // ----------------------------------------------------------------------------
  // Stages of the PV path
  // ----------------------------------------------------------------------------

  // The reciprocal of the sum is formed from a delayed copy of the sum, so
  // that it is held from chunk 0 to chunk 7 of its own row at the final
  // multiply
  localparam int unsigned FinalStage = ExpInStage;
  localparam int unsigned InverseStage = FinalStage - 1;
  localparam int unsigned RecipInStage = InverseStage - VecRecipStages;
  localparam int unsigned PvOutStage = FinalStage + FmulStages;

  // The lanes register the result line once before the delay line
  localparam int unsigned LineStage = ExpOutStage + 1;

  // ----------------------------------------------------------------------------
  // Chunk tag
  // ----------------------------------------------------------------------------

  typedef struct packed {
    logic [AttnChunkW-1:0] chunk;
    logic [4:0]            row;
    logic                  last_row;
    logic                  score;
    logic                  last;
    logic [5:0]            count;
    logic [AttnSeqW-1:0]   seq;
  } scn_vec_attn_tag_t;

  localparam logic [31:0] AttnFpOne = 32'h3F80_0000;
  localparam logic [31:0] AttnMinusInf = 32'hFF80_0000;

  function automatic logic [31:0] attn_negate(input logic [31:0] value);
    return {!value[31], value[30:0]};
  endfunction

  // Lanes past the key count of the tile are masked
  function automatic logic attn_lane_in_tile(input logic [AttnChunkW-1:0] chunk,
                                             input logic [5:0] count, input logic [1:0] lane);
    return {1'b0, chunk, lane} < count;
  endfunction

endpackage
