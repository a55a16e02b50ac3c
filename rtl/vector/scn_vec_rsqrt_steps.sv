// ============================================================================
// scn_vec_rsqrt_steps.sv
// FP32 reciprocal square root of one row, on a shared multiplier
// ============================================================================

module scn_vec_rsqrt_steps
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
#(
    parameter int unsigned START = 0
) (
    input logic       clk,
    input logic       steps_enable,
    input logic [2:0] steps_phase,

    // Input in the cycle of phase START, result from 67 cycles later
    input  logic [Fp32W-1:0] steps_x,
    output logic [Fp32W-1:0] steps_result,

    // Operands of the step due in this phase
    output logic [Fp32W-1:0] steps_mul_a,
    output logic [Fp32W-1:0] steps_mul_b,
    output logic [Fp32W-1:0] steps_add_a,
    output logic [Fp32W-1:0] steps_add_b,
    input  logic [Fp32W-1:0] fmul_result,
    input  logic [Fp32W-1:0] fadd_result
);

  // The enable comes a cycle early. This module keeps its own copy and
  // hands the early one on.
  logic enable_q;

  always_ff @(posedge clk) begin
    enable_q <= steps_enable;
  end

  localparam logic [Fp32W-1:0] CanonicalNan = 32'h7FC0_0000;

  function automatic logic [2:0] at(input int unsigned offset);
    return 3'((START + offset) % 8);
  endfunction

  typedef struct packed {
    logic nan;
    logic zero;
    logic infinite;
    logic sign;
  } special_t;

  // ----------------------------------------------------------------------------
  // Input normalization
  // ----------------------------------------------------------------------------

  special_t special;
  logic [4:0] mantissa_lz;

  assign special.nan = steps_x[30:23] == 8'hFF && steps_x[22:0] != '0;
  assign special.zero = steps_x[30:0] == '0;
  assign special.infinite = steps_x[30:0] == 31'h7F80_0000;
  assign special.sign = steps_x[31];

  always_comb begin
    mantissa_lz = 5'd0;
    for (int bit_index = 0; bit_index < 23; bit_index++) begin
      if (steps_x[bit_index]) begin
        mantissa_lz = 5'(22 - bit_index);
      end
    end
  end

  logic     [22:0]      fraction_q;
  logic                 parity_q;
  special_t [ 8:0]      special_q;
  logic     [ 8:0][7:0] half_exponent_q;
  logic     [ 8:0]      exponent;

  always_comb begin
    if (steps_x[30:23] == 8'd0) begin
      exponent = -9'sd127 - 9'(mantissa_lz);
    end else begin
      exponent = $signed({1'b0, steps_x[30:23]}) - 9'sd127;
    end
  end

  // floor(E / 2) of E in [-149, 127] fits eight bits
  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(0)) begin
      special_q[0]       <= special;
      half_exponent_q[0] <= exponent[8:1];
      parity_q           <= exponent[0];
      if (steps_x[30:23] == 8'd0) begin
        fraction_q <= 23'(steps_x[22:0] << (mantissa_lz + 5'd1));
      end else begin
        fraction_q <= steps_x[22:0];
      end
      for (int row = 1; row < 9; row++) begin
        special_q[row]       <= special_q[row-1];
        half_exponent_q[row] <= half_exponent_q[row-1];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Table points and remainder d = M - (1 + i/64)
  // ----------------------------------------------------------------------------

  logic [      4:0]            remainder_lz;
  logic [Fp32W-1:0]            remainder;
  logic [Fp32W-1:0]            remainder_q;
  logic [Fp32W-1:0]            recip_table_q;
  logic [      7:0][Fp32W-1:0] root_table_q;

  always_comb begin
    remainder_lz = 5'd17;
    for (int bit_index = 0; bit_index < 17; bit_index++) begin
      if (fraction_q[bit_index]) begin
        remainder_lz = 5'(16 - bit_index);
      end
    end
    if (fraction_q[16:0] == '0) begin
      remainder = '0;
    end else begin
      remainder = {
        1'b0,
        8'(8'd120 - {3'd0, remainder_lz}),
        23'({fraction_q[16:0], 6'd0} << (remainder_lz + 5'd1))
      };
    end
  end

  // The odd-exponent half of the root table follows the even half
  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(1)) begin
      recip_table_q   <= RECIP_TABLE[fraction_q[22:17]];
      root_table_q[0] <= RSQRT_TABLE[{parity_q, fraction_q[22:17]}];
      remainder_q     <= remainder;
      for (int row = 1; row < 8; row++) begin
        root_table_q[row] <= root_table_q[row-1];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // h = v(C1 + v(C2 + v(C3 + v C4))), v = d * R
  // ----------------------------------------------------------------------------

  logic [      4:0][Fp32W-1:0] v_q;
  logic [Fp32W-1:0]            h4_q;

  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(9)) begin
      v_q[0] <= fmul_result;
      for (int row = 1; row < 5; row++) begin
        v_q[row] <= v_q[row-1];
      end
    end
    if (enable_q && steps_phase == at(33)) begin
      h4_q <= fadd_result;
    end
  end

  // ----------------------------------------------------------------------------
  // Step operands
  // ----------------------------------------------------------------------------

  // Multiplies at 2, 9, 21, 35, 47 and 54, adds at 16, 28, 42 and 61
  always_comb begin
    steps_mul_a = remainder_q;
    steps_mul_b = recip_table_q;
    unique case (steps_phase)
      at(
          9
      ): begin
        steps_mul_a = fmul_result;
        steps_mul_b = RSQRT_C4;
      end
      at(
          21
      ): begin
        steps_mul_a = fadd_result;
        steps_mul_b = v_q[1];
      end
      at(
          35
      ): begin
        steps_mul_a = h4_q;
        steps_mul_b = v_q[3];
      end
      at(
          47
      ): begin
        steps_mul_a = fadd_result;
        steps_mul_b = v_q[4];
      end
      at(
          54
      ): begin
        steps_mul_a = root_table_q[6];
        steps_mul_b = fmul_result;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    steps_add_a = fmul_result;
    steps_add_b = RSQRT_C3;
    unique case (steps_phase)
      at(28): steps_add_b = RSQRT_C2;
      at(42): steps_add_b = RSQRT_C1;
      at(
          61
      ): begin
        steps_add_a = root_table_q[7];
        steps_add_b = fmul_result;
      end
      default: begin
      end
    endcase
  end

  // ----------------------------------------------------------------------------
  // y * 2^-floor(E/2) and special cases
  // ----------------------------------------------------------------------------

  // y lies in (0.5, 1] and the input exponent in [-149, 127], so the result
  // stays normal and the scaling is an exact exponent subtract
  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(66)) begin
      if (special_q[8].nan || (special_q[8].sign && !special_q[8].zero)) begin
        steps_result <= CanonicalNan;
      end else if (special_q[8].zero) begin
        steps_result <= {special_q[8].sign, 8'hFF, 23'd0};
      end else if (special_q[8].infinite) begin
        steps_result <= '0;
      end else begin
        steps_result <= {1'b0, 8'(fadd_result[30:23] - half_exponent_q[8]), fadd_result[22:0]};
      end
    end
  end

endmodule
