// ============================================================================
// scn_vec_attn_func.sv
// Row-rate functions of the attention epilogues
// ============================================================================

module scn_vec_attn_func
  import scn_pkg::*;
(
    input logic       clk,
    input logic       func_enable,
    input logic [2:0] func_phase,
    input logic       func_score,

    // S rows, exp(m_old - m_new)
    input  logic [Fp32W-1:0] func_rescale_in_s25,
    output logic [Fp32W-1:0] func_rescale_s106,

    // LAST rows, 1 / s
    input  logic [Fp32W-1:0] func_sum_s0,
    output logic [Fp32W-1:0] func_inverse_s63
);

  // The enable arrives one cycle early, and every module below registers a
  // copy of its own

  // Stages are counted from chunk 0 of a row, which enters in phase 0
  localparam int unsigned RescaleStart = 25;
  localparam int unsigned InverseStart = 0;

  // ----------------------------------------------------------------------------
  // Shared multiply and add
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] mul_a;
  logic [Fp32W-1:0] mul_b;
  logic [Fp32W-1:0] add_a;
  logic [Fp32W-1:0] add_b;
  logic [Fp32W-1:0] mul_result;
  logic [Fp32W-1:0] add_result;

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_mul (
      .clk           (clk),
      .fmul_enable   (func_enable),
      .fmul_a_s0     (mul_a),
      .fmul_b_s0     (mul_b),
      .fmul_result_s7(mul_result)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)

  ) u_add (
      .clk           (clk),
      .fadd_enable   (func_enable),
      .fadd_a_s0     (add_a),
      .fadd_b_s0     (add_b),
      .fadd_result_s5(add_result)
  );

  // ----------------------------------------------------------------------------
  // Steps
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] exp_mul_a;
  logic [Fp32W-1:0] exp_mul_b;
  logic [Fp32W-1:0] exp_add_a;
  logic [Fp32W-1:0] exp_add_b;
  logic [Fp32W-1:0] recip_mul_a;
  logic [Fp32W-1:0] recip_mul_b;
  logic [Fp32W-1:0] recip_add_a;
  logic [Fp32W-1:0] recip_add_b;

  scn_vec_exp_steps #(
      .START(RescaleStart % 8)
  ) u_exp (
      .clk         (clk),
      .steps_enable(func_enable),
      .steps_phase (func_phase),
      .steps_x     (func_rescale_in_s25),
      .steps_result(func_rescale_s106),
      .steps_mul_a (exp_mul_a),
      .steps_mul_b (exp_mul_b),
      .steps_add_a (exp_add_a),
      .steps_add_b (exp_add_b),
      .fmul_result (mul_result),
      .fadd_result (add_result)
  );

  scn_vec_recip_steps #(
      .START(InverseStart % 8)
  ) u_recip (
      .clk         (clk),
      .steps_enable(func_enable),
      .steps_phase (func_phase),
      .steps_x     (func_sum_s0),
      .steps_result(func_inverse_s63),
      .steps_mul_a (recip_mul_a),
      .steps_mul_b (recip_mul_b),
      .steps_add_a (recip_add_a),
      .steps_add_b (recip_add_b),
      .fmul_result (mul_result),
      .fadd_result (add_result)
  );

  // ----------------------------------------------------------------------------
  // Operand select
  // ----------------------------------------------------------------------------

  // An S row never shares the pipeline with a LAST row, so the kind of the
  // rows in flight selects the steps
  assign mul_a = func_score ? exp_mul_a : recip_mul_a;
  assign mul_b = func_score ? exp_mul_b : recip_mul_b;
  assign add_a = func_score ? exp_add_a : recip_add_a;
  assign add_b = func_score ? exp_add_b : recip_add_b;

endmodule
