// ============================================================================
// scn_vec_exp_steps.sv
// FP32 exponential of one row, on a shared multiplier
// ============================================================================

module scn_vec_exp_steps
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
#(
    parameter int unsigned START = 0
) (
    input logic       clk,
    input logic       steps_enable,
    input logic [2:0] steps_phase,

    // Input in the cycle of phase START, result from 81 cycles later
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
  localparam logic [Fp32W-1:0] PosInf = 32'h7F80_0000;
  localparam logic [Fp32W-1:0] SignBit = 32'h8000_0000;
  localparam logic [22:0] MagicMantissa = 23'h40_0000;

  function automatic logic [2:0] at(input int unsigned offset);
    return 3'((START + offset) % 8);
  endfunction

  typedef struct packed {
    logic nan;
    logic over;
    logic under;
  } special_t;

  // ----------------------------------------------------------------------------
  // Range check
  // ----------------------------------------------------------------------------

  // Finite FP32 values of one sign order like their magnitude bits
  special_t             special;
  logic     [Fp32W-1:0] x_reduced;

  assign special.nan   = steps_x[30:23] == 8'hFF && steps_x[22:0] != '0;
  assign special.over  = !special.nan && !steps_x[31] && steps_x[30:0] > EXP_X_MAX[30:0];
  assign special.under = !special.nan && steps_x[31] && steps_x[30:0] > EXP_X_MIN[30:0];
  assign x_reduced     = (special.nan || special.over || special.under) ? '0 : steps_x;

  special_t [9:0]            special_q;
  logic     [2:0][Fp32W-1:0] x_q;

  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(0)) begin
      special_q[0] <= special;
      x_q[0]       <= x_reduced;
      for (int row = 1; row < 10; row++) begin
        special_q[row] <= special_q[row-1];
      end
      for (int row = 1; row < 3; row++) begin
        x_q[row] <= x_q[row-1];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Range reduction, k = round(x * 32 / ln 2)
  // ----------------------------------------------------------------------------

  // The sum t + 1.5 * 2^23 lies in [2^23, 2^24), so its mantissa field holds
  // k + 2^22
  logic signed [     13:0]            k;
  logic        [      5:0][      4:0] index_q;
  logic        [      8:0][      9:0] power_q;
  logic        [Fp32W-1:0]            kf_q;
  logic        [Fp32W-1:0]            low_q;
  logic        [      2:0][Fp32W-1:0] r_q;
  logic        [Fp32W-1:0]            square_q;
  logic        [Fp32W-1:0]            p_q;
  logic        [      1:0][Fp32W-1:0] table_q;
  logic        [Fp32W-1:0]            product_q;

  assign k = $signed(14'(fadd_result[22:0] - MagicMantissa));

  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(12)) begin
      index_q[0] <= k[4:0];
      power_q[0] <= 10'(k >>> 5);
      for (int row = 1; row < 6; row++) begin
        index_q[row] <= index_q[row-1];
      end
      for (int row = 1; row < 9; row++) begin
        power_q[row] <= power_q[row-1];
      end
    end
    if (enable_q && steps_phase == at(17)) begin
      kf_q <= fadd_result;
    end
    if (enable_q && steps_phase == at(25)) begin
      low_q <= fmul_result;
    end
    if (enable_q && steps_phase == at(34)) begin
      r_q[0] <= fadd_result;
      for (int row = 1; row < 3; row++) begin
        r_q[row] <= r_q[row-1];
      end
    end
    if (enable_q && steps_phase == at(43)) begin
      square_q <= fmul_result;
    end
    if (enable_q && steps_phase == at(59)) begin
      p_q <= fadd_result;
    end
    if (enable_q && steps_phase == at(60)) begin
      table_q[0] <= EXP_TABLE[index_q[5]];
      table_q[1] <= table_q[0];
    end
    if (enable_q && steps_phase == at(68)) begin
      product_q <= fmul_result;
    end
  end

  // ----------------------------------------------------------------------------
  // Step operands
  // ----------------------------------------------------------------------------

  // Multiplies at 0, 17, 18, 35, 36, 47 and 61, adds at 7, 12, 24, 29, 42, 54
  // and 73
  always_comb begin
    steps_mul_a = x_reduced;
    steps_mul_b = EXP_INV_STEP;
    unique case (steps_phase)
      at(
          17
      ): begin
        steps_mul_a = fadd_result;
        steps_mul_b = EXP_STEP_HI;
      end
      at(
          18
      ): begin
        steps_mul_a = kf_q;
        steps_mul_b = EXP_STEP_LO;
      end
      at(
          35
      ): begin
        steps_mul_a = r_q[0];
        steps_mul_b = EXP_C3;
      end
      at(
          36
      ): begin
        steps_mul_a = r_q[0];
        steps_mul_b = r_q[0];
      end
      at(
          47
      ): begin
        steps_mul_a = fadd_result;
        steps_mul_b = square_q;
      end
      at(
          61
      ): begin
        steps_mul_a = table_q[0];
        steps_mul_b = p_q;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    steps_add_a = fmul_result;
    steps_add_b = EXP_ROUND_MAGIC;
    unique case (steps_phase)
      at(
          12
      ): begin
        steps_add_a = fadd_result;
        steps_add_b = EXP_ROUND_MAGIC ^ SignBit;
      end
      at(
          24
      ): begin
        steps_add_a = x_q[2];
        steps_add_b = fmul_result ^ SignBit;
      end
      at(
          29
      ): begin
        steps_add_a = fadd_result;
        steps_add_b = low_q ^ SignBit;
      end
      at(42): steps_add_b = EXP_C2;
      at(54): steps_add_b = r_q[2];
      at(
          73
      ): begin
        steps_add_a = table_q[1];
        steps_add_b = product_q;
      end
      default: begin
      end
    endcase
  end

  // ----------------------------------------------------------------------------
  // y * 2^n and special cases
  // ----------------------------------------------------------------------------

  logic [Fp32W-2:0] scaled;

  scn_vec_ldexp #(
      .AHEAD(1'b1)

  ) u_ldexp (
      .clk               (clk),
      .ldexp_enable      (steps_enable),
      .ldexp_magnitude_s0(fadd_result[30:0]),
      .ldexp_power_s0    (power_q[8]),
      .ldexp_magnitude_s2(scaled)
  );

  always_ff @(posedge clk) begin
    if (enable_q && steps_phase == at(80)) begin
      if (special_q[9].nan) begin
        steps_result <= CanonicalNan;
      end else if (special_q[9].over) begin
        steps_result <= PosInf;
      end else if (special_q[9].under) begin
        steps_result <= '0;
      end else begin
        steps_result <= {1'b0, scaled};
      end
    end
  end

endmodule
