// ============================================================================
// scn_vec_rsqrt.sv
// FP32 reciprocal square root by table and polynomial
// ============================================================================

module scn_vec_rsqrt
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
(
    input  logic             clk,
    input  logic             rsqrt_enable,
    input  logic [Fp32W-1:0] rsqrt_x_s0,
    output logic [Fp32W-1:0] rsqrt_result_s65
);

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

  assign special_s0.nan = rsqrt_x_s0[30:23] == 8'hFF && rsqrt_x_s0[22:0] != '0;
  assign special_s0.zero = rsqrt_x_s0[30:0] == '0;
  assign special_s0.infinite = rsqrt_x_s0[30:0] == 31'h7F80_0000;
  assign special_s0.sign = rsqrt_x_s0[31];

  always_comb begin
    mantissa_lz = 5'd0;
    for (int bit_index = 0; bit_index < 23; bit_index++) begin
      if (rsqrt_x_s0[bit_index]) begin
        mantissa_lz = 5'(22 - bit_index);
      end
    end
  end

  logic        [22:0] fraction_s1;
  logic signed [ 8:0] exponent_s1;
  special_t           special_s1;
  special_t           special_s64;

  always_ff @(posedge clk) begin
    if (rsqrt_enable) begin
      special_s1 <= special_s0;
      if (rsqrt_x_s0[30:23] == 8'd0) begin
        fraction_s1 <= 23'(rsqrt_x_s0[22:0] << (mantissa_lz + 5'd1));
        exponent_s1 <= -9'sd127 - 9'(mantissa_lz);
      end else begin
        fraction_s1 <= rsqrt_x_s0[22:0];
        exponent_s1 <= $signed({1'b0, rsqrt_x_s0[30:23]}) - 9'sd127;
      end
    end
  end

  scn_vec_delay #(
      .WIDTH($bits(special_t)),
      .DEPTH(63)
  ) u_special_delay (
      .clk         (clk),
      .delay_enable(rsqrt_enable),
      .delay_in    (special_s1),
      .delay_out   (special_s64)
  );

  // ----------------------------------------------------------------------------
  // Stage 2: table points and remainder d = M - (1 + i/64)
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

  logic [Fp32W-1:0] recip_table_s2;
  logic [Fp32W-1:0] root_table_s2;
  logic [Fp32W-1:0] remainder_s2;

  // The odd-exponent half of the root table follows the even half
  always_ff @(posedge clk) begin
    if (rsqrt_enable) begin
      recip_table_s2 <= RECIP_TABLE[fraction_s1[22:17]];
      root_table_s2  <= RSQRT_TABLE[{exponent_s1[0], fraction_s1[22:17]}];
      remainder_s2   <= remainder;
    end
  end

  // ----------------------------------------------------------------------------
  // h = v(C1 + v(C2 + v(C3 + v C4))), v = d * R
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] v_s9;
  logic [Fp32W-1:0] v_s21;
  logic [Fp32W-1:0] v_s33;
  logic [Fp32W-1:0] v_s45;
  logic [Fp32W-1:0] h1_s16;
  logic [Fp32W-1:0] h2_s21;
  logic [Fp32W-1:0] h3_s28;
  logic [Fp32W-1:0] h4_s33;
  logic [Fp32W-1:0] h5_s40;
  logic [Fp32W-1:0] h6_s45;
  logic [Fp32W-1:0] h_s52;

  scn_vec_fmul u_v_mul (
      .clk           (clk),
      .fmul_enable   (rsqrt_enable),
      .fmul_a_s0     (remainder_s2),
      .fmul_b_s0     (recip_table_s2),
      .fmul_result_s7(v_s9)
  );

  scn_vec_delay #(
      .WIDTH(Fp32W),
      .DEPTH(12)
  ) u_v_delay_1 (
      .clk         (clk),
      .delay_enable(rsqrt_enable),
      .delay_in    (v_s9),
      .delay_out   (v_s21)
  );

  scn_vec_delay #(
      .WIDTH(Fp32W),
      .DEPTH(12)
  ) u_v_delay_2 (
      .clk         (clk),
      .delay_enable(rsqrt_enable),
      .delay_in    (v_s21),
      .delay_out   (v_s33)
  );

  scn_vec_delay #(
      .WIDTH(Fp32W),
      .DEPTH(12)
  ) u_v_delay_3 (
      .clk         (clk),
      .delay_enable(rsqrt_enable),
      .delay_in    (v_s33),
      .delay_out   (v_s45)
  );

  scn_vec_fmul u_h1_mul (
      .clk           (clk),
      .fmul_enable   (rsqrt_enable),
      .fmul_a_s0     (v_s9),
      .fmul_b_s0     (RSQRT_C4),
      .fmul_result_s7(h1_s16)
  );

  scn_vec_fadd u_h2_add (
      .clk           (clk),
      .fadd_enable   (rsqrt_enable),
      .fadd_a_s0     (h1_s16),
      .fadd_b_s0     (RSQRT_C3),
      .fadd_result_s5(h2_s21)
  );

  scn_vec_fmul u_h3_mul (
      .clk           (clk),
      .fmul_enable   (rsqrt_enable),
      .fmul_a_s0     (h2_s21),
      .fmul_b_s0     (v_s21),
      .fmul_result_s7(h3_s28)
  );

  scn_vec_fadd u_h4_add (
      .clk           (clk),
      .fadd_enable   (rsqrt_enable),
      .fadd_a_s0     (h3_s28),
      .fadd_b_s0     (RSQRT_C2),
      .fadd_result_s5(h4_s33)
  );

  scn_vec_fmul u_h5_mul (
      .clk           (clk),
      .fmul_enable   (rsqrt_enable),
      .fmul_a_s0     (h4_s33),
      .fmul_b_s0     (v_s33),
      .fmul_result_s7(h5_s40)
  );

  scn_vec_fadd u_h6_add (
      .clk           (clk),
      .fadd_enable   (rsqrt_enable),
      .fadd_a_s0     (h5_s40),
      .fadd_b_s0     (RSQRT_C1),
      .fadd_result_s5(h6_s45)
  );

  scn_vec_fmul u_h_mul (
      .clk           (clk),
      .fmul_enable   (rsqrt_enable),
      .fmul_a_s0     (h6_s45),
      .fmul_b_s0     (v_s45),
      .fmul_result_s7(h_s52)
  );

  // ----------------------------------------------------------------------------
  // y = S + S * h, then y * 2^-floor(E/2)
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] root_table_s52;
  logic [Fp32W-1:0] root_table_s59;
  logic [Fp32W-1:0] product_s59;
  // The polynomial result is positive, so its sign bit is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Fp32W-1:0] y_s64;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      7:0] half_exponent_s64;

  scn_vec_delay #(
      .WIDTH(Fp32W),
      .DEPTH(50)
  ) u_root_delay_1 (
      .clk         (clk),
      .delay_enable(rsqrt_enable),
      .delay_in    (root_table_s2),
      .delay_out   (root_table_s52)
  );

  scn_vec_delay #(
      .WIDTH(Fp32W),
      .DEPTH(7)
  ) u_root_delay_2 (
      .clk         (clk),
      .delay_enable(rsqrt_enable),
      .delay_in    (root_table_s52),
      .delay_out   (root_table_s59)
  );

  // floor(E / 2) of E in [-149, 127] fits eight bits
  scn_vec_delay #(
      .WIDTH(8),
      .DEPTH(63)
  ) u_exponent_delay (
      .clk         (clk),
      .delay_enable(rsqrt_enable),
      .delay_in    (exponent_s1[8:1]),
      .delay_out   (half_exponent_s64)
  );

  scn_vec_fmul u_y_mul (
      .clk           (clk),
      .fmul_enable   (rsqrt_enable),
      .fmul_a_s0     (root_table_s52),
      .fmul_b_s0     (h_s52),
      .fmul_result_s7(product_s59)
  );

  scn_vec_fadd u_y_add (
      .clk           (clk),
      .fadd_enable   (rsqrt_enable),
      .fadd_a_s0     (root_table_s59),
      .fadd_b_s0     (product_s59),
      .fadd_result_s5(y_s64)
  );

  // y lies in (0.5, 1] and the input exponent in [-149, 127], so the result
  // stays normal and the scaling is an exact exponent subtract

  // ----------------------------------------------------------------------------
  // Special cases
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rsqrt_enable) begin
      if (special_s64.nan || (special_s64.sign && !special_s64.zero)) begin
        rsqrt_result_s65 <= CanonicalNan;
      end else if (special_s64.zero) begin
        rsqrt_result_s65 <= {special_s64.sign, 8'hFF, 23'd0};
      end else if (special_s64.infinite) begin
        rsqrt_result_s65 <= '0;
      end else begin
        rsqrt_result_s65 <= {1'b0, 8'(y_s64[30:23] - half_exponent_s64), y_s64[22:0]};
      end
    end
  end

endmodule
