// ============================================================================
// scn_vec_normalize.sv
// FP32 significand and exponent with subnormals normalized
// ============================================================================

module scn_vec_normalize #(
    parameter int unsigned SIG_W = 24,
    parameter int unsigned EXP_W = 9
) (
    input  logic [      7:0] normalize_biased,
    input  logic [     22:0] normalize_fraction,
    output logic [SIG_W-1:0] normalize_significand,
    output logic [EXP_W-1:0] normalize_exponent
);

  localparam int unsigned LzW = 5;

  logic [LzW-1:0] lz;

  always_comb begin
    lz = LzW'(22);
    for (int bit_index = 0; bit_index < 23; bit_index++) begin
      if (normalize_fraction[bit_index]) begin
        lz = LzW'(22 - bit_index);
      end
    end
  end

  // A subnormal input's leading one becomes the hidden bit
  assign normalize_significand = (normalize_biased == 8'd0) ?
      SIG_W'({normalize_fraction, 1'b0} << lz) : {1'b1, normalize_fraction};
  assign normalize_exponent = (normalize_biased == 8'd0) ? -EXP_W'(127) - EXP_W'(lz) :
      EXP_W'(normalize_biased) - EXP_W'(127);

endmodule
