// ============================================================================
// scn_vec_recip_steps.sv
// FP32 reciprocal of one row, on a shared multiplier
// ============================================================================

module scn_vec_recip_steps
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
#(
    parameter int unsigned START = 0
) (
    input logic       clk,
    input logic       steps_enable,
    input logic [2:0] steps_phase,

    // Input in the cycle of phase START, result from 63 cycles later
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

  // Phase of a step that falls Offset cycles after the input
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

  // Row values wait in lines that shift once per row, so each holds one
  // entry per row in flight
  logic     [22:0]      fraction_q;
  special_t [ 7:0]      special_q;
  logic     [ 7:0][9:0] exponent_q;

  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(0)) begin
      special_q[0] <= special;
      if (steps_x[30:23] == 8'd0) begin
        fraction_q    <= 23'(steps_x[22:0] << (mantissa_lz + 5'd1));
        exponent_q[0] <= -10'sd127 - 10'(mantissa_lz);
      end else begin
        fraction_q    <= steps_x[22:0];
        exponent_q[0] <= $signed({2'b00, steps_x[30:23]}) - 10'sd127;
      end
      for (int row = 1; row < 8; row++) begin
        special_q[row]  <= special_q[row-1];
        exponent_q[row] <= exponent_q[row-1];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Table point and remainder d = M - (1 + i/64)
  // ----------------------------------------------------------------------------

  logic [      4:0]            remainder_lz;
  logic [Fp32W-1:0]            remainder;
  logic [Fp32W-1:0]            remainder_q;
  logic [      6:0][Fp32W-1:0] table_q;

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

  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(1)) begin
      table_q[0]  <= RECIP_TABLE[fraction_q[22:17]];
      remainder_q <= remainder;
      for (int row = 1; row < 7; row++) begin
        table_q[row] <= table_q[row-1];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // h = u(-1 + u(1 + u(-1 + u))), u = d * R
  // ----------------------------------------------------------------------------

  logic [      3:0][Fp32W-1:0] u_q;
  logic [Fp32W-1:0]            h3_q;
  logic [Fp32W-1:0]            h_q;

  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(9)) begin
      u_q[0] <= fmul_result;
      for (int row = 1; row < 4; row++) begin
        u_q[row] <= u_q[row-1];
      end
    end
    if (enable_q && steps_phase == at(26)) begin
      h3_q <= fadd_result;
    end
    if (enable_q && steps_phase == at(46)) begin
      h_q <= fmul_result;
    end
  end

  // ----------------------------------------------------------------------------
  // Step operands
  // ----------------------------------------------------------------------------

  // Multiplies at 2, 14, 27, 39 and 48, adds at 9, 21, 34 and 55, all in
  // distinct phases so that rows eight cycles apart never collide
  always_comb begin
    steps_mul_a = remainder_q;
    steps_mul_b = table_q[0];
    unique case (steps_phase)
      at(
          14
      ): begin
        steps_mul_a = fadd_result;
        steps_mul_b = u_q[0];
      end
      at(
          27
      ): begin
        steps_mul_a = h3_q;
        steps_mul_b = u_q[2];
      end
      at(
          39
      ): begin
        steps_mul_a = fadd_result;
        steps_mul_b = u_q[3];
      end
      at(
          48
      ): begin
        steps_mul_a = table_q[5];
        steps_mul_b = h_q;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    steps_add_a = fmul_result;
    steps_add_b = MINUS_ONE;
    unique case (steps_phase)
      at(21): steps_add_b = ONE;
      at(
          55
      ): begin
        steps_add_a = table_q[6];
        steps_add_b = fmul_result;
      end
      default: begin
      end
    endcase
  end

  // ----------------------------------------------------------------------------
  // y * 2^-E with the input sign, and special cases
  // ----------------------------------------------------------------------------

  logic [Fp32W-2:0] scaled;

  scn_vec_ldexp #(
      .AHEAD(1'b1)

  ) u_ldexp (
      .clk               (clk),
      .ldexp_enable      (steps_enable),
      .ldexp_magnitude_s0(fadd_result[30:0]),
      .ldexp_power_s0    (-exponent_q[7]),
      .ldexp_magnitude_s2(scaled)
  );

  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(62)) begin
      if (special_q[7].nan) begin
        steps_result <= CanonicalNan;
      end else if (special_q[7].zero) begin
        steps_result <= {special_q[7].sign, 8'hFF, 23'd0};
      end else if (special_q[7].infinite) begin
        steps_result <= {special_q[7].sign, 31'd0};
      end else begin
        steps_result <= {special_q[7].sign, scaled};
      end
    end
  end

endmodule
