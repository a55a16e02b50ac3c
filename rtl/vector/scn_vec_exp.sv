// ============================================================================
// scn_vec_exp.sv
// FP32 exponential in fixed point
// ============================================================================

module scn_vec_exp
  import scn_vec_func_pkg::*;
  import scn_vec_table_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                exp_enable,
    input  logic [VecFuncW-1:0] exp_x_s0,
    output logic [VecFuncW-1:0] exp_result_s10
);

endmodule
