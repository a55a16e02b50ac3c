// ============================================================================
// scn_vec_func_pkg.sv
// Function unit latencies and widths
// ============================================================================

package scn_vec_func_pkg;

  // Pipeline depth of each unit, from operand to registered result
  localparam int unsigned VecExpStages = 10;
  localparam int unsigned VecRecipStages = 9;
  localparam int unsigned VecRsqrtStages = 10;

  // Operand and result width
  localparam int unsigned VecFuncW = 32;

endpackage
