// ============================================================================
// scn_vec_rsqrt.sv
// FP32 reciprocal square root in fixed point
// ============================================================================

module scn_vec_rsqrt
  import scn_vec_func_pkg::*;
  import scn_vec_table_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                rsqrt_enable,
    input  logic [VecFuncW-1:0] rsqrt_x_s0,
    output logic [VecFuncW-1:0] rsqrt_result_s10
);

endmodule
