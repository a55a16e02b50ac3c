// ============================================================================
// scn_vec_exp.sv
// FP32 exponential by table and polynomial
// ============================================================================

module scn_vec_exp
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
(
    input  logic             clk,
    input  logic             exp_enable,
    input  logic [Fp32W-1:0] exp_x_s0,
    output logic [Fp32W-1:0] exp_result_s73
);

  // The enable comes a cycle early. This module keeps its own copy and
  // hands the early one on.
  logic enable_q;

  always_ff @(posedge clk) begin
    enable_q <= exp_enable;
  end

  localparam logic [Fp32W-1:0] CanonicalNan = 32'h7FC0_0000;
  localparam logic [Fp32W-1:0] PosInf = 32'h7F80_0000;
  localparam logic [22:0] MagicMantissa = 23'h40_0000;

  typedef struct packed {
    logic nan;
    logic over;
    logic under;
  } special_t;

  // ----------------------------------------------------------------------------
  // Range check
  // ----------------------------------------------------------------------------

  // Finite FP32 values of one sign order like their magnitude bits
  special_t             special_s0;
  logic     [Fp32W-1:0] x_reduced_s0;
  special_t             special_s72;

  assign special_s0.nan   = exp_x_s0[30:23] == 8'hFF && exp_x_s0[22:0] != '0;
  assign special_s0.over  = !special_s0.nan && !exp_x_s0[31] && exp_x_s0[30:0] > EXP_X_MAX[30:0];
  assign special_s0.under = !special_s0.nan && exp_x_s0[31] && exp_x_s0[30:0] > EXP_X_MIN[30:0];
  assign x_reduced_s0     = (special_s0.nan || special_s0.over || special_s0.under) ? '0 : exp_x_s0;

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH($bits(special_t)),
      .DEPTH(72)
  ) u_special_delay (
      .clk         (clk),
      .delay_enable(exp_enable),
      .delay_in    (special_s0),
      .delay_out   (special_s72)
  );

  // ----------------------------------------------------------------------------
  // Range reduction, k = round(x * 32 / ln 2)
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] t_s7;
  logic [Fp32W-1:0] biased_k_s12;
  logic [Fp32W-1:0] kf_s17;

  scn_vec_fmul #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (EXP_INV_STEP)
  ) u_t_mul (
      .clk           (clk),
      .fmul_enable   (exp_enable),
      .fmul_a_s0     (x_reduced_s0),
      .fmul_b_s0     (EXP_INV_STEP),
      .fmul_result_s7(t_s7)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (EXP_ROUND_MAGIC)
  ) u_round_add (
      .clk           (clk),
      .fadd_enable   (exp_enable),
      .fadd_a_s0     (t_s7),
      .fadd_b_s0     (EXP_ROUND_MAGIC),
      .fadd_result_s5(biased_k_s12)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (EXP_ROUND_MAGIC ^ 32'h8000_0000)
  ) u_round_sub (
      .clk           (clk),
      .fadd_enable   (exp_enable),
      .fadd_a_s0     (biased_k_s12),
      .fadd_b_s0     (EXP_ROUND_MAGIC ^ 32'h8000_0000),
      .fadd_result_s5(kf_s17)
  );

  // The sum t + 1.5 * 2^23 lies in [2^23, 2^24), so its mantissa field holds
  // k + 2^22
  logic signed [13:0] k_s12;
  logic        [ 4:0] index_s57;
  logic signed [ 9:0] power_s70;

  assign k_s12 = $signed(14'(biased_k_s12[22:0] - MagicMantissa));

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(5),
      .DEPTH(45)
  ) u_index_delay (
      .clk         (clk),
      .delay_enable(exp_enable),
      .delay_in    (k_s12[4:0]),
      .delay_out   (index_s57)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(10),
      .DEPTH(58)
  ) u_power_delay (
      .clk         (clk),
      .delay_enable(exp_enable),
      .delay_in    (10'(k_s12 >>> 5)),
      .delay_out   (power_s70)
  );

  // ----------------------------------------------------------------------------
  // r = x - kf * STEP_HI - kf * STEP_LO
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] high_part_s24;
  logic [Fp32W-1:0] low_part_s24;
  logic [Fp32W-1:0] low_part_s29;
  logic [Fp32W-1:0] x_reduced_s24;
  logic [Fp32W-1:0] r_high_s29;
  logic [Fp32W-1:0] r_s34;

  scn_vec_fmul #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (EXP_STEP_HI)
  ) u_high_mul (
      .clk           (clk),
      .fmul_enable   (exp_enable),
      .fmul_a_s0     (kf_s17),
      .fmul_b_s0     (EXP_STEP_HI),
      .fmul_result_s7(high_part_s24)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (EXP_STEP_LO)
  ) u_low_mul (
      .clk           (clk),
      .fmul_enable   (exp_enable),
      .fmul_a_s0     (kf_s17),
      .fmul_b_s0     (EXP_STEP_LO),
      .fmul_result_s7(low_part_s24)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(24)
  ) u_x_delay (
      .clk         (clk),
      .delay_enable(exp_enable),
      .delay_in    (x_reduced_s0),
      .delay_out   (x_reduced_s24)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(5)
  ) u_low_delay (
      .clk         (clk),
      .delay_enable(exp_enable),
      .delay_in    (low_part_s24),
      .delay_out   (low_part_s29)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)

  ) u_high_sub (
      .clk           (clk),
      .fadd_enable   (exp_enable),
      .fadd_a_s0     (x_reduced_s24),
      .fadd_b_s0     (high_part_s24 ^ 32'h8000_0000),
      .fadd_result_s5(r_high_s29)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)

  ) u_low_sub (
      .clk           (clk),
      .fadd_enable   (exp_enable),
      .fadd_a_s0     (r_high_s29),
      .fadd_b_s0     (low_part_s29 ^ 32'h8000_0000),
      .fadd_result_s5(r_s34)
  );

  // ----------------------------------------------------------------------------
  // p = r + r^2 * (C2 + r * C3)
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] cubic_s41;
  logic [Fp32W-1:0] square_s41;
  logic [Fp32W-1:0] square_s46;
  logic [Fp32W-1:0] quadratic_s46;
  logic [Fp32W-1:0] upper_s53;
  logic [Fp32W-1:0] r_s53;
  logic [Fp32W-1:0] p_s58;

  scn_vec_fmul #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (EXP_C3)
  ) u_c3_mul (
      .clk           (clk),
      .fmul_enable   (exp_enable),
      .fmul_a_s0     (r_s34),
      .fmul_b_s0     (EXP_C3),
      .fmul_result_s7(cubic_s41)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_square_mul (
      .clk           (clk),
      .fmul_enable   (exp_enable),
      .fmul_a_s0     (r_s34),
      .fmul_b_s0     (r_s34),
      .fmul_result_s7(square_s41)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (EXP_C2)
  ) u_c2_add (
      .clk           (clk),
      .fadd_enable   (exp_enable),
      .fadd_a_s0     (cubic_s41),
      .fadd_b_s0     (EXP_C2),
      .fadd_result_s5(quadratic_s46)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(5)
  ) u_square_delay (
      .clk         (clk),
      .delay_enable(exp_enable),
      .delay_in    (square_s41),
      .delay_out   (square_s46)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_upper_mul (
      .clk           (clk),
      .fmul_enable   (exp_enable),
      .fmul_a_s0     (quadratic_s46),
      .fmul_b_s0     (square_s46),
      .fmul_result_s7(upper_s53)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(19)
  ) u_r_delay (
      .clk         (clk),
      .delay_enable(exp_enable),
      .delay_in    (r_s34),
      .delay_out   (r_s53)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)

  ) u_p_add (
      .clk           (clk),
      .fadd_enable   (exp_enable),
      .fadd_a_s0     (upper_s53),
      .fadd_b_s0     (r_s53),
      .fadd_result_s5(p_s58)
  );

  // ----------------------------------------------------------------------------
  // y = T[j] + T[j] * p, then y * 2^n
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] table_s58;
  logic [Fp32W-1:0] table_s65;
  logic [Fp32W-1:0] product_s65;
  // The polynomial result is positive, so its sign bit is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Fp32W-1:0] y_s70;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Fp32W-2:0] scaled_s72;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      table_s58 <= EXP_TABLE[index_s57];
    end
  end

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_table_mul (
      .clk           (clk),
      .fmul_enable   (exp_enable),
      .fmul_a_s0     (table_s58),
      .fmul_b_s0     (p_s58),
      .fmul_result_s7(product_s65)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(7)
  ) u_table_delay (
      .clk         (clk),
      .delay_enable(exp_enable),
      .delay_in    (table_s58),
      .delay_out   (table_s65)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)

  ) u_table_add (
      .clk           (clk),
      .fadd_enable   (exp_enable),
      .fadd_a_s0     (table_s65),
      .fadd_b_s0     (product_s65),
      .fadd_result_s5(y_s70)
  );

  scn_vec_ldexp #(
      .AHEAD(1'b1)

  ) u_ldexp (
      .clk               (clk),
      .ldexp_enable      (exp_enable),
      .ldexp_magnitude_s0(y_s70[30:0]),
      .ldexp_power_s0    (power_s70),
      .ldexp_magnitude_s2(scaled_s72)
  );

  // ----------------------------------------------------------------------------
  // Special cases
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (enable_q) begin
      if (special_s72.nan) begin
        exp_result_s73 <= CanonicalNan;
      end else if (special_s72.over) begin
        exp_result_s73 <= PosInf;
      end else if (special_s72.under) begin
        exp_result_s73 <= '0;
      end else begin
        exp_result_s73 <= {1'b0, scaled_s72};
      end
    end
  end

endmodule
