// ============================================================================
// scn_vec_ldexp.sv
// FP32 times a power of two, one rounding
// ============================================================================

module scn_vec_ldexp
  import scn_pkg::*;
#(
    parameter bit AHEAD = 1'b0
) (
    input  logic                    clk,
    input  logic                    ldexp_enable,
    input  logic        [Fp32W-2:0] ldexp_magnitude_s0,
    input  logic signed [      9:0] ldexp_power_s0,
    output logic        [Fp32W-2:0] ldexp_magnitude_s2
);

  // With AHEAD the enable comes a cycle early, and this module keeps its
  // own copy
  logic stage_enable;

  if (AHEAD) begin : g_ahead
    logic enable_q;

    always_ff @(posedge clk) begin
      enable_q <= ldexp_enable;
    end

    assign stage_enable = enable_q;
  end else begin : g_now
    assign stage_enable = ldexp_enable;
  end

  // The magnitude is normal or zero

  // ----------------------------------------------------------------------------
  // Stage 1: new exponent
  // ----------------------------------------------------------------------------

  logic signed [10:0] exp_s1;
  logic        [23:0] sig_s1;
  logic               zero_s1;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      exp_s1  <= $signed({3'd0, ldexp_magnitude_s0[30:23]}) + 11'(ldexp_power_s0);
      sig_s1  <= {1'b1, ldexp_magnitude_s0[22:0]};
      zero_s1 <= ldexp_magnitude_s0[30:23] == 8'd0;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 2: subnormal rounding and pack
  // ----------------------------------------------------------------------------

  logic signed [     10:0] shift_full;
  logic        [      4:0] shift;
  logic        [     47:0] shifted;
  logic        [     23:0] rounded;
  logic                    round_bit;
  logic                    sticky_bit;
  logic        [Fp32W-2:0] result;

  assign shift_full = 11'sd1 - exp_s1;
  assign shift      = (shift_full > 11'sd25) ? 5'd25 : shift_full[4:0];
  assign shifted    = {sig_s1, 24'd0} >> shift;
  assign round_bit  = shifted[23];
  assign sticky_bit = |shifted[22:0];
  assign rounded    = shifted[47:24] + 24'(round_bit && (sticky_bit || shifted[24]));

  always_comb begin
    if (zero_s1) begin
      result = '0;
    end else if (exp_s1 >= 11'sd255) begin
      result = {8'hFF, 23'd0};
    end else if (exp_s1 >= 11'sd1) begin
      result = {exp_s1[7:0], sig_s1[22:0]};
    end else begin
      // Rounding up to 2^-126 sets bit 23, which is the exponent field of one
      result = {7'd0, rounded};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      ldexp_magnitude_s2 <= result;
    end
  end

endmodule
