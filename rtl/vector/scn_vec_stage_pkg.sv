// ============================================================================
// scn_vec_stage_pkg.sv
// Pipeline depths of the vector unit blocks
// ============================================================================

package scn_vec_stage_pkg;
  import scn_vec_func_pkg::*;

  localparam int unsigned FmulStages = 7;
  localparam int unsigned FaddStages = 5;

  // GELU steps: x^2, x^3, a x^3, x + a x^3, z, exp, 1 + e, recip, x r, -Inf fix
  localparam int unsigned GeluZStages = 4 * FmulStages + FaddStages;
  localparam int unsigned GeluStages = GeluZStages + VecExpStages + FaddStages + VecRecipStages
                                     + FmulStages + 1;

  // Row pipelines, from chunk 0 of a row to the last stage of the chunk.
  // The tree over eight chunks gives a sum 32 stages after chunk 0 and a
  // maximum 12 stages after it.
  localparam int unsigned SumTreeStages = 32;
  localparam int unsigned MaxTreeStages = 12;
  localparam int unsigned SoftmaxStages = MaxTreeStages + 1 + FaddStages + VecExpStages
                                        + SumTreeStages + VecRecipStages + 1 + FmulStages;
  localparam int unsigned LayernormStages = SumTreeStages + FmulStages + 1 + FaddStages
                                          + FmulStages + SumTreeStages + FmulStages
                                          + FaddStages + VecRsqrtStages + 1 + FmulStages;

endpackage
