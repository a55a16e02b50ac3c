// ============================================================================
// scn_vec_fadd.sv
// Pipelined FP32 add, round to nearest even
// ============================================================================

module scn_vec_fadd
  import scn_pkg::*;
#(
    parameter bit               AHEAD      = 1'b0,
    // A constant operand B is folded into the order and align stages
    parameter bit               B_CONSTANT = 1'b0,
    parameter logic [Fp32W-1:0] B_VALUE    = '0
) (
    input  logic             clk,
    // Only the enable copy of AHEAD is reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             fadd_enable,
    input  logic [Fp32W-1:0] fadd_a_s0,
    input  logic [Fp32W-1:0] fadd_b_s0,
    output logic [Fp32W-1:0] fadd_result_s5
);

  // With AHEAD the enable comes a cycle early, and this module keeps its
  // own copy
  logic stage_enable;

  if (AHEAD) begin : g_ahead
    logic enable_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q <= 1'b1;
      end else begin
        enable_q <= fadd_enable;
      end
    end

    assign stage_enable = enable_q;
  end else begin : g_now
    assign stage_enable = fadd_enable;
  end

  localparam logic [Fp32W-1:0] CanonicalNan = 32'h7FC0_0000;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic sign;
    logic neg_zero;
  } special_t;

  // ----------------------------------------------------------------------------
  // Stage 1: order by magnitude
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] b_operand;
  logic             a_nan;
  logic             b_nan;
  logic             a_inf;
  logic             b_inf;
  logic             swap;
  logic [Fp32W-1:0] greater;
  logic [Fp32W-1:0] lesser;

  assign b_operand = B_CONSTANT ? B_VALUE : fadd_b_s0;
  assign a_nan   = fadd_a_s0[30:23] == 8'hFF && fadd_a_s0[22:0] != '0;
  assign b_nan   = b_operand[30:23] == 8'hFF && b_operand[22:0] != '0;
  assign a_inf   = fadd_a_s0[30:0] == 31'h7F80_0000;
  assign b_inf   = b_operand[30:0] == 31'h7F80_0000;
  assign swap    = b_operand[30:0] > fadd_a_s0[30:0];
  assign greater = swap ? b_operand : fadd_a_s0;
  assign lesser  = swap ? fadd_a_s0 : b_operand;

  special_t             special_s1;
  logic     [Fp32W-1:0] greater_s1;
  logic     [Fp32W-1:0] lesser_s1;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      special_s1.nan <= a_nan || b_nan || (a_inf && b_inf && fadd_a_s0[31] != b_operand[31]);
      special_s1.infinite <= a_inf || b_inf;
      special_s1.sign <= greater[31];
      special_s1.neg_zero <= fadd_a_s0 == 32'h8000_0000 && b_operand == 32'h8000_0000;
      greater_s1 <= greater;
      lesser_s1 <= lesser;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 2: align
  // ----------------------------------------------------------------------------

  logic [ 7:0] greater_exp;
  logic [ 7:0] lesser_exp;
  logic [ 7:0] exp_diff;
  logic [ 4:0] align_shift;
  logic [49:0] lesser_aligned;

  assign greater_exp    = (greater_s1[30:23] == 8'd0) ? 8'd1 : greater_s1[30:23];
  assign lesser_exp     = (lesser_s1[30:23] == 8'd0) ? 8'd1 : lesser_s1[30:23];
  assign exp_diff       = greater_exp - lesser_exp;
  assign align_shift    = (exp_diff > 8'd26) ? 5'd26 : exp_diff[4:0];
  assign lesser_aligned = {lesser_s1[30:23] != 8'd0, lesser_s1[22:0], 26'd0} >> align_shift;

  special_t        special_s2;
  logic     [ 7:0] exp_s2;
  logic            subtract_s2;
  logic     [26:0] greater_sig_s2;
  logic     [26:0] lesser_sig_s2;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      special_s2     <= special_s1;
      exp_s2         <= greater_exp;
      subtract_s2    <= greater_s1[31] != lesser_s1[31];
      greater_sig_s2 <= {greater_s1[30:23] != 8'd0, greater_s1[22:0], 3'd0};
      lesser_sig_s2  <= {lesser_aligned[49:24], |lesser_aligned[23:0]};
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 3: add
  // ----------------------------------------------------------------------------

  special_t        special_s3;
  logic     [ 7:0] exp_s3;
  logic     [27:0] sum_s3;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      special_s3 <= special_s2;
      exp_s3 <= exp_s2;
      sum_s3     <= subtract_s2 ? {1'b0, greater_sig_s2} - {1'b0, lesser_sig_s2}
                                : {1'b0, greater_sig_s2} + {1'b0, lesser_sig_s2};
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 4: normalize
  // ----------------------------------------------------------------------------

  logic [ 4:0] sum_lz;
  logic [ 4:0] left_shift;
  logic [26:0] normalized;
  logic [ 8:0] exp_normalized;

  always_comb begin
    sum_lz = 5'd27;
    for (int bit_index = 0; bit_index < 27; bit_index++) begin
      if (sum_s3[bit_index]) begin
        sum_lz = 5'(26 - bit_index);
      end
    end
  end

  // The left shift stops at the smallest exponent, which leaves a subnormal
  assign left_shift = ({3'd0, sum_lz} > exp_s3 - 8'd1) ? 5'(exp_s3 - 8'd1) : sum_lz;

  always_comb begin
    if (sum_s3[27]) begin
      normalized     = {sum_s3[27:2], sum_s3[1] | sum_s3[0]};
      exp_normalized = {1'b0, exp_s3} + 9'd1;
    end else begin
      normalized     = sum_s3[26:0] << left_shift;
      exp_normalized = {1'b0, exp_s3} - 9'(left_shift);
    end
  end

  special_t        special_s4;
  logic     [26:0] normalized_s4;
  logic     [ 8:0] exp_s4;
  logic            zero_s4;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      special_s4    <= special_s3;
      normalized_s4 <= normalized;
      exp_s4        <= exp_normalized;
      zero_s4       <= sum_s3 == '0;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 5: round
  // ----------------------------------------------------------------------------

  logic [24:0] rounded;
  logic [8:0] exp_rounded;
  logic [Fp32W-1:0] result;
  logic round_up;

  assign round_up = normalized_s4[2] && (normalized_s4[1] || normalized_s4[0] || normalized_s4[3]);
  assign rounded  = {1'b0, normalized_s4[26:3]} + 25'(round_up);

  always_comb begin
    if (rounded[24]) begin
      exp_rounded = exp_s4 + 9'd1;
    end else if (!rounded[23]) begin
      exp_rounded = 9'd0;
    end else begin
      exp_rounded = exp_s4;
    end
    if (special_s4.nan) begin
      result = CanonicalNan;
    end else if (special_s4.infinite) begin
      result = {special_s4.sign, 8'hFF, 23'd0};
    end else if (zero_s4) begin
      // An exact zero sum is +0 unless both operands were -0
      result = {special_s4.neg_zero, 31'd0};
    end else if (exp_rounded >= 9'd255) begin
      result = {special_s4.sign, 8'hFF, 23'd0};
    end else if (rounded[24]) begin
      result = {special_s4.sign, exp_rounded[7:0], rounded[23:1]};
    end else begin
      result = {special_s4.sign, exp_rounded[7:0], rounded[22:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      fadd_result_s5 <= result;
    end
  end

endmodule
