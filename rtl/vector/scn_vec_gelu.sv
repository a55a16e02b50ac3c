// ============================================================================
// scn_vec_gelu.sv
// FP32 GELU, tanh form through exp and recip
// ============================================================================

module scn_vec_gelu
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
  import scn_vec_func_pkg::*;
  import scn_vec_stage_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             gelu_enable,
    input  logic [Fp32W-1:0] gelu_x_s0,
    // GeluStages enabled cycles after the input
    output logic [Fp32W-1:0] gelu_result
);

  // The enable comes a cycle early. This module keeps its own copy and
  // hands the early one on.
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= gelu_enable;
    end
  end

  localparam logic [Fp32W-1:0] NegInf = 32'hFF80_0000;
  localparam logic [Fp32W-1:0] MinusZero = 32'h8000_0000;

  // Stages from the input
  localparam int unsigned TermStage = 3 * FmulStages;
  localparam int unsigned ExpInStage = GeluZStages;
  localparam int unsigned RecipInStage = ExpInStage + VecExpStages + FaddStages;
  localparam int unsigned ProductStage = RecipInStage + VecRecipStages;

  // ----------------------------------------------------------------------------
  // z = (x + x^3 * GELU_A) * GELU_B
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] x_s7;
  logic [Fp32W-1:0] x_s21;
  logic [Fp32W-1:0] x_product;
  logic [Fp32W-1:0] square_s7;
  logic [Fp32W-1:0] cube_s14;
  logic [Fp32W-1:0] t_s21;
  logic [Fp32W-1:0] u_s26;
  logic [Fp32W-1:0] z_s33;

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(FmulStages)
  ) u_x_delay_1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(gelu_enable),
      .delay_in    (gelu_x_s0),
      .delay_out   (x_s7)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(TermStage - FmulStages)
  ) u_x_delay_2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(gelu_enable),
      .delay_in    (x_s7),
      .delay_out   (x_s21)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(ProductStage - TermStage)
  ) u_x_delay_3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(gelu_enable),
      .delay_in    (x_s21),
      .delay_out   (x_product)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)
  ) u_square_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (gelu_enable),
      .fmul_a_s0     (gelu_x_s0),
      .fmul_b_s0     (gelu_x_s0),
      .fmul_result_s7(square_s7)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)
  ) u_cube_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (gelu_enable),
      .fmul_a_s0     (square_s7),
      .fmul_b_s0     (x_s7),
      .fmul_result_s7(cube_s14)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (GELU_A)
  ) u_a_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (gelu_enable),
      .fmul_a_s0     (cube_s14),
      .fmul_b_s0     (GELU_A),
      .fmul_result_s7(t_s21)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)
  ) u_u_add (
      .clk           (clk),
      .rst_n         (rst_n),
      .fadd_enable   (gelu_enable),
      .fadd_a_s0     (x_s21),
      .fadd_b_s0     (t_s21),
      .fadd_result_s5(u_s26)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (GELU_B)
  ) u_b_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (gelu_enable),
      .fmul_a_s0     (u_s26),
      .fmul_b_s0     (GELU_B),
      .fmul_result_s7(z_s33)
  );

  // ----------------------------------------------------------------------------
  // y = x * recip(1 + exp(z))
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] e_value;
  logic [Fp32W-1:0] d_value;
  logic [Fp32W-1:0] r_value;
  logic [Fp32W-1:0] y_value;
  logic             neg_inf;

  scn_vec_exp u_exp (
      .clk           (clk),
      .rst_n         (rst_n),
      .exp_enable    (gelu_enable),
      .exp_x_s0      (z_s33),
      .exp_result_s10(e_value)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)
  ) u_d_add (
      .clk           (clk),
      .rst_n         (rst_n),
      .fadd_enable   (gelu_enable),
      .fadd_a_s0     (ONE),
      .fadd_b_s0     (e_value),
      .fadd_result_s5(d_value)
  );

  scn_vec_recip u_recip (
      .clk            (clk),
      .rst_n          (rst_n),
      .recip_enable   (gelu_enable),
      .recip_x_s0     (d_value),
      .recip_result_s9(r_value)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)
  ) u_y_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (gelu_enable),
      .fmul_a_s0     (x_product),
      .fmul_b_s0     (r_value),
      .fmul_result_s7(y_value)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(1),
      .DEPTH(FmulStages)
  ) u_neg_inf_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(gelu_enable),
      .delay_in    (x_product == NegInf),
      .delay_out   (neg_inf)
  );

  // The steps give NaN for -Inf, which is defined to give -0.0
  always_ff @(posedge clk) begin
    if (enable_q) begin
      gelu_result <= neg_inf ? MinusZero : y_value;
    end
  end

endmodule
