// ============================================================================
// scn_vec_recip.sv
// FP32 reciprocal by table and polynomial
// ============================================================================

module scn_vec_recip
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
(
    input  logic             clk,
    input  logic             recip_enable,
    input  logic [Fp32W-1:0] recip_x_s0,
    output logic [Fp32W-1:0] recip_result_s60
);

  // The enable comes a cycle early. This module keeps its own copy and
  // hands the early one on.
  logic enable_q;

  always_ff @(posedge clk) begin
    enable_q <= recip_enable;
  end

  localparam logic [Fp32W-1:0] CanonicalNan = 32'h7FC0_0000;

  typedef struct packed {
    logic nan;
    logic zero;
    logic infinite;
    logic sign;
  } special_t;

  // ----------------------------------------------------------------------------
  // Stage 1: normalize a subnormal input
  // ----------------------------------------------------------------------------

  special_t special_s0;
  logic [4:0] mantissa_lz;

  assign special_s0.nan = recip_x_s0[30:23] == 8'hFF && recip_x_s0[22:0] != '0;
  assign special_s0.zero = recip_x_s0[30:0] == '0;
  assign special_s0.infinite = recip_x_s0[30:0] == 31'h7F80_0000;
  assign special_s0.sign = recip_x_s0[31];

  always_comb begin
    mantissa_lz = 5'd0;
    for (int bit_index = 0; bit_index < 23; bit_index++) begin
      if (recip_x_s0[bit_index]) begin
        mantissa_lz = 5'(22 - bit_index);
      end
    end
  end

  logic        [22:0] fraction_s1;
  logic signed [ 9:0] exponent_s1;
  special_t           special_s1;
  special_t           special_s59;

  // A subnormal input's leading one becomes the hidden bit
  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s1 <= special_s0;
      if (recip_x_s0[30:23] == 8'd0) begin
        fraction_s1 <= 23'(recip_x_s0[22:0] << (mantissa_lz + 5'd1));
        exponent_s1 <= -10'sd127 - 10'(mantissa_lz);
      end else begin
        fraction_s1 <= recip_x_s0[22:0];
        exponent_s1 <= $signed({2'b00, recip_x_s0[30:23]}) - 10'sd127;
      end
    end
  end

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH($bits(special_t)),
      .DEPTH(58)
  ) u_special_delay (
      .clk         (clk),
      .delay_enable(recip_enable),
      .delay_in    (special_s1),
      .delay_out   (special_s59)
  );

  // ----------------------------------------------------------------------------
  // Stage 2: table point and remainder d = M - (1 + i/64)
  // ----------------------------------------------------------------------------

  logic [4:0] remainder_lz;
  logic [Fp32W-1:0] remainder;

  always_comb begin
    remainder_lz = 5'd17;
    for (int bit_index = 0; bit_index < 17; bit_index++) begin
      if (fraction_s1[bit_index]) begin
        remainder_lz = 5'(16 - bit_index);
      end
    end
    // d = fraction[16:0] * 2^-23, exact, with its leading one at 2^(-7 - lz)
    if (fraction_s1[16:0] == '0) begin
      remainder = '0;
    end else begin
      remainder = {
        1'b0,
        8'(8'd120 - {3'd0, remainder_lz}),
        23'({fraction_s1[16:0], 6'd0} << (remainder_lz + 5'd1))
      };
    end
  end

  logic [Fp32W-1:0] table_s2;
  logic [Fp32W-1:0] remainder_s2;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      table_s2     <= RECIP_TABLE[fraction_s1[22:17]];
      remainder_s2 <= remainder;
    end
  end

  // ----------------------------------------------------------------------------
  // h = u(-1 + u(1 + u(-1 + u))), u = d * R
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] u_s9;
  logic [Fp32W-1:0] u_s14;
  logic [Fp32W-1:0] u_s26;
  logic [Fp32W-1:0] u_s38;
  logic [Fp32W-1:0] h1_s14;
  logic [Fp32W-1:0] h2_s21;
  logic [Fp32W-1:0] h3_s26;
  logic [Fp32W-1:0] h4_s33;
  logic [Fp32W-1:0] h5_s38;
  logic [Fp32W-1:0] h_s45;

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_u_mul (
      .clk           (clk),
      .fmul_enable   (recip_enable),
      .fmul_a_s0     (remainder_s2),
      .fmul_b_s0     (table_s2),
      .fmul_result_s7(u_s9)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(5)
  ) u_u_delay_1 (
      .clk         (clk),
      .delay_enable(recip_enable),
      .delay_in    (u_s9),
      .delay_out   (u_s14)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(12)
  ) u_u_delay_2 (
      .clk         (clk),
      .delay_enable(recip_enable),
      .delay_in    (u_s14),
      .delay_out   (u_s26)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(12)
  ) u_u_delay_3 (
      .clk         (clk),
      .delay_enable(recip_enable),
      .delay_in    (u_s26),
      .delay_out   (u_s38)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (MINUS_ONE)
  ) u_h1_add (
      .clk           (clk),
      .fadd_enable   (recip_enable),
      .fadd_a_s0     (u_s9),
      .fadd_b_s0     (MINUS_ONE),
      .fadd_result_s5(h1_s14)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_h2_mul (
      .clk           (clk),
      .fmul_enable   (recip_enable),
      .fmul_a_s0     (h1_s14),
      .fmul_b_s0     (u_s14),
      .fmul_result_s7(h2_s21)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (ONE)
  ) u_h3_add (
      .clk           (clk),
      .fadd_enable   (recip_enable),
      .fadd_a_s0     (h2_s21),
      .fadd_b_s0     (ONE),
      .fadd_result_s5(h3_s26)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_h4_mul (
      .clk           (clk),
      .fmul_enable   (recip_enable),
      .fmul_a_s0     (h3_s26),
      .fmul_b_s0     (u_s26),
      .fmul_result_s7(h4_s33)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1),
      .B_CONSTANT(1'b1),
      .B_VALUE   (MINUS_ONE)
  ) u_h5_add (
      .clk           (clk),
      .fadd_enable   (recip_enable),
      .fadd_a_s0     (h4_s33),
      .fadd_b_s0     (MINUS_ONE),
      .fadd_result_s5(h5_s38)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_h_mul (
      .clk           (clk),
      .fmul_enable   (recip_enable),
      .fmul_a_s0     (h5_s38),
      .fmul_b_s0     (u_s38),
      .fmul_result_s7(h_s45)
  );

  // ----------------------------------------------------------------------------
  // y = R + R * h, then y * 2^-E with the input sign
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] table_s45;
  logic [Fp32W-1:0] table_s52;
  logic [Fp32W-1:0] product_s52;
  // The polynomial result is positive, so its sign bit is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Fp32W-1:0] y_s57;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [9:0] exponent_s57;
  logic [Fp32W-2:0] scaled_s59;

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(43)
  ) u_table_delay_1 (
      .clk         (clk),
      .delay_enable(recip_enable),
      .delay_in    (table_s2),
      .delay_out   (table_s45)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(7)
  ) u_table_delay_2 (
      .clk         (clk),
      .delay_enable(recip_enable),
      .delay_in    (table_s45),
      .delay_out   (table_s52)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(10),
      .DEPTH(56)
  ) u_exponent_delay (
      .clk         (clk),
      .delay_enable(recip_enable),
      .delay_in    (exponent_s1),
      .delay_out   (exponent_s57)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_y_mul (
      .clk           (clk),
      .fmul_enable   (recip_enable),
      .fmul_a_s0     (table_s45),
      .fmul_b_s0     (h_s45),
      .fmul_result_s7(product_s52)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)

  ) u_y_add (
      .clk           (clk),
      .fadd_enable   (recip_enable),
      .fadd_a_s0     (table_s52),
      .fadd_b_s0     (product_s52),
      .fadd_result_s5(y_s57)
  );

  scn_vec_ldexp #(
      .AHEAD(1'b1)

  ) u_ldexp (
      .clk               (clk),
      .ldexp_enable      (recip_enable),
      .ldexp_magnitude_s0(y_s57[30:0]),
      .ldexp_power_s0    (-exponent_s57),
      .ldexp_magnitude_s2(scaled_s59)
  );

  // ----------------------------------------------------------------------------
  // Special cases
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (enable_q) begin
      if (special_s59.nan) begin
        recip_result_s60 <= CanonicalNan;
      end else if (special_s59.zero) begin
        recip_result_s60 <= {special_s59.sign, 8'hFF, 23'd0};
      end else if (special_s59.infinite) begin
        recip_result_s60 <= {special_s59.sign, 31'd0};
      end else begin
        recip_result_s60 <= {special_s59.sign, scaled_s59};
      end
    end
  end

endmodule
