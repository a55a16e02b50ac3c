// ============================================================================
// scn_vec_add.sv
// One lane of FP32 bias add and ReLU
// ============================================================================

module scn_vec_add
  import scn_pkg::*;
(
    input  logic             clk,
    input  logic             vec_add_enable,
    input  logic [Fp32W-1:0] vec_add_value_s13,
    input  logic [Fp32W-1:0] vec_add_bias_s13,
    input  logic             vec_add_relu_s13,
    output logic [Fp32W-1:0] vec_add_result_s18
);

  localparam logic [Fp32W-1:0] CanonicalNan = 32'h7FC0_0000;

  typedef struct packed {
    logic           nan;
    logic infinite;
    logic           sign;
    logic           neg_zero;
    logic           relu;
  } special_t;

  // ----------------------------------------------------------------------------
  // Stage 14: order by magnitude
  // ----------------------------------------------------------------------------

  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic swap;
  logic [Fp32W-1:0] greater;
  logic [Fp32W-1:0] lesser;

  assign a_nan = vec_add_value_s13[30:23] == 8'hFF && vec_add_value_s13[22:0] != '0;
  assign b_nan = vec_add_bias_s13[30:23] == 8'hFF && vec_add_bias_s13[22:0] != '0;
  assign a_inf = vec_add_value_s13[30:0] == 31'h7F80_0000;
  assign b_inf = vec_add_bias_s13[30:0] == 31'h7F80_0000;
  assign swap = vec_add_bias_s13[30:0] > vec_add_value_s13[30:0];
  assign greater = swap ? vec_add_bias_s13 : vec_add_value_s13;
  assign lesser = swap ? vec_add_value_s13 : vec_add_bias_s13;

  special_t             special_s14;
  logic     [Fp32W-1:0] greater_s14;
  logic     [Fp32W-1:0] lesser_s14;

  always_ff @(posedge clk) begin
    if (vec_add_enable) begin
      special_s14.nan  <= a_nan || b_nan
                       || (a_inf && b_inf && vec_add_value_s13[31] != vec_add_bias_s13[31]);
      special_s14.infinite <= a_inf || b_inf;
      special_s14.sign <= greater[31];
      special_s14.neg_zero <= vec_add_value_s13 == 32'h8000_0000
                           && vec_add_bias_s13 == 32'h8000_0000;
      special_s14.relu <= vec_add_relu_s13;
      greater_s14 <= greater;
      lesser_s14 <= lesser;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 15: align
  // ----------------------------------------------------------------------------

  logic [ 7:0] greater_exp;
  logic [ 7:0] lesser_exp;
  logic [ 7:0] exp_diff;
  logic [ 4:0] align_shift;
  logic [49:0] lesser_aligned;

  assign greater_exp    = (greater_s14[30:23] == 8'd0) ? 8'd1 : greater_s14[30:23];
  assign lesser_exp     = (lesser_s14[30:23] == 8'd0) ? 8'd1 : lesser_s14[30:23];
  assign exp_diff       = greater_exp - lesser_exp;
  assign align_shift    = (exp_diff > 8'd26) ? 5'd26 : exp_diff[4:0];
  assign lesser_aligned = {lesser_s14[30:23] != 8'd0, lesser_s14[22:0], 26'd0} >> align_shift;

  special_t        special_s15;
  logic     [ 7:0] exp_s15;
  logic            subtract_s15;
  logic     [26:0] greater_sig_s15;
  logic     [26:0] lesser_sig_s15;

  always_ff @(posedge clk) begin
    if (vec_add_enable) begin
      special_s15     <= special_s14;
      exp_s15         <= greater_exp;
      subtract_s15    <= greater_s14[31] != lesser_s14[31];
      greater_sig_s15 <= {greater_s14[30:23] != 8'd0, greater_s14[22:0], 3'd0};
      lesser_sig_s15  <= {lesser_aligned[49:24], |lesser_aligned[23:0]};
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 16: add
  // ----------------------------------------------------------------------------

  special_t    special_s16;
  logic [7:0]  exp_s16;
  logic [27:0] sum_s16;

  always_ff @(posedge clk) begin
    if (vec_add_enable) begin
      special_s16 <= special_s15;
      exp_s16 <= exp_s15;
      sum_s16     <= subtract_s15 ? {1'b0, greater_sig_s15} - {1'b0, lesser_sig_s15}
                                  : {1'b0, greater_sig_s15} + {1'b0, lesser_sig_s15};
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 17: normalize
  // ----------------------------------------------------------------------------

  logic [ 4:0] sum_lz;
  logic [ 4:0] left_shift;
  logic [26:0] normalized;
  logic [ 8:0] exp_normalized;

  always_comb begin
    sum_lz = 5'd27;
    for (int bit_index = 0; bit_index < 27; bit_index++) begin
      if (sum_s16[bit_index]) begin
        sum_lz = 5'(26 - bit_index);
      end
    end
  end

  // The left shift stops at the smallest exponent, which leaves a subnormal
  assign left_shift = ({3'd0, sum_lz} > exp_s16 - 8'd1) ? 5'(exp_s16 - 8'd1) : sum_lz;

  always_comb begin
    if (sum_s16[27]) begin
      normalized     = {sum_s16[27:2], sum_s16[1] | sum_s16[0]};
      exp_normalized = {1'b0, exp_s16} + 9'd1;
    end else begin
      normalized     = sum_s16[26:0] << left_shift;
      exp_normalized = {1'b0, exp_s16} - 9'(left_shift);
    end
  end

  special_t        special_s17;
  logic     [26:0] normalized_s17;
  logic     [ 8:0] exp_s17;
  logic            zero_s17;

  always_ff @(posedge clk) begin
    if (vec_add_enable) begin
      special_s17    <= special_s16;
      normalized_s17 <= normalized;
      exp_s17        <= exp_normalized;
      zero_s17       <= sum_s16 == '0;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 18: round, ReLU
  // ----------------------------------------------------------------------------

  logic [     24:0] rounded;
  logic [      8:0] exp_rounded;
  logic [Fp32W-1:0] sum_value;
  logic [Fp32W-1:0] result;
  logic             round_up;

  assign round_up = normalized_s17[2] && (normalized_s17[1] || normalized_s17[0]
                                          || normalized_s17[3]);
  assign rounded = {1'b0, normalized_s17[26:3]} + 25'(round_up);

  always_comb begin
    if (rounded[24]) begin
      exp_rounded = exp_s17 + 9'd1;
    end else if (!rounded[23]) begin
      exp_rounded = 9'd0;
    end else begin
      exp_rounded = exp_s17;
    end
    if (special_s17.nan) begin
      sum_value = CanonicalNan;
    end else if (special_s17.infinite) begin
      sum_value = {special_s17.sign, 8'hFF, 23'd0};
    end else if (zero_s17) begin
      // An exact zero sum is +0 unless both operands were -0
      sum_value = {special_s17.neg_zero, 31'd0};
    end else if (exp_rounded >= 9'd255) begin
      sum_value = {special_s17.sign, 8'hFF, 23'd0};
    end else if (rounded[24]) begin
      sum_value = {special_s17.sign, exp_rounded[7:0], rounded[23:1]};
    end else begin
      sum_value = {special_s17.sign, exp_rounded[7:0], rounded[22:0]};
    end
    result = sum_value;
    if (special_s17.relu && !special_s17.nan && (sum_value[31] || sum_value[30:0] == '0)) begin
      result = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (vec_add_enable) begin
      vec_add_result_s18 <= result;
    end
  end

endmodule
