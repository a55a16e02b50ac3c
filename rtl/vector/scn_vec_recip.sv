// ============================================================================
// scn_vec_recip.sv
// FP32 reciprocal in fixed point
// ============================================================================

module scn_vec_recip
  import scn_vec_func_pkg::*;
  import scn_vec_table_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                recip_enable,
    input  logic [VecFuncW-1:0] recip_x_s0,
    output logic [VecFuncW-1:0] recip_result_s9
);

endmodule
