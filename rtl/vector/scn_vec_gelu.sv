// ============================================================================
// scn_vec_gelu.sv
// FP32 GELU, tanh form through exp and recip
// ============================================================================

module scn_vec_gelu
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             gelu_enable,
    input  logic [Fp32W-1:0] gelu_x_s0,
    output logic [Fp32W-1:0] gelu_result_s179
);

  // The enable comes a cycle early. This module keeps its own copy and
  // hands the early one on.
  logic enable_q;

  always_ff @(posedge clk) begin
    enable_q <= gelu_enable;
  end

  localparam logic [Fp32W-1:0] NegInf = 32'hFF80_0000;
  localparam logic [Fp32W-1:0] MinusZero = 32'h8000_0000;

  // ----------------------------------------------------------------------------
  // z = (x + x^3 * GELU_A) * GELU_B
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] x_s7;
  logic [Fp32W-1:0] x_s21;
  logic [Fp32W-1:0] x_s171;
  logic [Fp32W-1:0] square_s7;
  logic [Fp32W-1:0] cube_s14;
  logic [Fp32W-1:0] t_s21;
  logic [Fp32W-1:0] u_s26;
  logic [Fp32W-1:0] z_s33;

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(7)
  ) u_x_delay_1 (
      .clk         (clk),
      .delay_enable(gelu_enable),
      .delay_in    (gelu_x_s0),
      .delay_out   (x_s7)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(14)
  ) u_x_delay_2 (
      .clk         (clk),
      .delay_enable(gelu_enable),
      .delay_in    (x_s7),
      .delay_out   (x_s21)
  );

  scn_vec_delay_ram #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(150)
  ) u_x_delay_3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(gelu_enable),
      .delay_in    (x_s21),
      .delay_out   (x_s171)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_square_mul (
      .clk           (clk),
      .fmul_enable   (gelu_enable),
      .fmul_a_s0     (gelu_x_s0),
      .fmul_b_s0     (gelu_x_s0),
      .fmul_result_s7(square_s7)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_cube_mul (
      .clk           (clk),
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
      .fmul_enable   (gelu_enable),
      .fmul_a_s0     (cube_s14),
      .fmul_b_s0     (GELU_A),
      .fmul_result_s7(t_s21)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)

  ) u_u_add (
      .clk           (clk),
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
      .fmul_enable   (gelu_enable),
      .fmul_a_s0     (u_s26),
      .fmul_b_s0     (GELU_B),
      .fmul_result_s7(z_s33)
  );

  // ----------------------------------------------------------------------------
  // y = x * recip(1 + exp(z))
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] e_s106;
  logic [Fp32W-1:0] d_s111;
  logic [Fp32W-1:0] r_s171;
  logic [Fp32W-1:0] y_s178;
  logic             neg_inf_s178;

  scn_vec_exp u_exp (
      .clk           (clk),
      .exp_enable    (gelu_enable),
      .exp_x_s0      (z_s33),
      .exp_result_s73(e_s106)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)

  ) u_d_add (
      .clk           (clk),
      .fadd_enable   (gelu_enable),
      .fadd_a_s0     (ONE),
      .fadd_b_s0     (e_s106),
      .fadd_result_s5(d_s111)
  );

  scn_vec_recip u_recip (
      .clk             (clk),
      .recip_enable    (gelu_enable),
      .recip_x_s0      (d_s111),
      .recip_result_s60(r_s171)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_y_mul (
      .clk           (clk),
      .fmul_enable   (gelu_enable),
      .fmul_a_s0     (x_s171),
      .fmul_b_s0     (r_s171),
      .fmul_result_s7(y_s178)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(1),
      .DEPTH(7)
  ) u_neg_inf_delay (
      .clk         (clk),
      .delay_enable(gelu_enable),
      .delay_in    (x_s171 == NegInf),
      .delay_out   (neg_inf_s178)
  );

  // The steps give NaN for -Inf, which is defined to give -0.0
  always_ff @(posedge clk) begin
    if (enable_q) begin
      gelu_result_s179 <= neg_inf_s178 ? MinusZero : y_s178;
    end
  end

endmodule
