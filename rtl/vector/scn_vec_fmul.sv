// ============================================================================
// scn_vec_fmul.sv
// Pipelined FP32 multiply, round to nearest even
// ============================================================================

module scn_vec_fmul
  import scn_pkg::*;
#(
    parameter bit               AHEAD      = 1'b0,
    // A constant operand B is folded into the partial products
    parameter bit               B_CONSTANT = 1'b0,
    parameter logic [Fp32W-1:0] B_VALUE    = '0
) (
    input  logic             clk,
    // Only the enable copy of AHEAD is reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             fmul_enable,
    input  logic [Fp32W-1:0] fmul_a_s0,
    input  logic [Fp32W-1:0] fmul_b_s0,
    output logic [Fp32W-1:0] fmul_result_s7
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
        enable_q <= fmul_enable;
      end
    end

    assign stage_enable = enable_q;
  end else begin : g_now
    assign stage_enable = fmul_enable;
  end

  localparam int unsigned ProdW = 48;
  localparam int unsigned ProdLzW = 6;
  localparam logic [Fp32W-1:0] CanonicalNan = 32'h7FC0_0000;

  typedef struct packed {
    logic               sign;
    logic               nan;
    logic infinite;
    logic               zero;
    logic signed [10:0] exp;
  } flags_t;

  // ----------------------------------------------------------------------------
  // Stage 1: partial products
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] b_operand;
  logic [      7:0] a_biased;
  logic [      7:0] b_biased;
  logic [     23:0] a_sig;
  logic [     23:0] b_sig;
  logic             a_nan;
  logic             b_nan;
  logic             a_inf;
  logic             b_inf;
  logic             a_zero;
  logic             b_zero;

  assign b_operand = B_CONSTANT ? B_VALUE : fmul_b_s0;
  assign a_biased = fmul_a_s0[30:23];
  assign b_biased = b_operand[30:23];
  assign a_sig    = {a_biased != 8'd0, fmul_a_s0[22:0]};
  assign b_sig    = {b_biased != 8'd0, b_operand[22:0]};
  assign a_nan    = a_biased == 8'hFF && fmul_a_s0[22:0] != '0;
  assign b_nan    = b_biased == 8'hFF && b_operand[22:0] != '0;
  assign a_inf    = a_biased == 8'hFF && fmul_a_s0[22:0] == '0;
  assign b_inf    = b_biased == 8'hFF && b_operand[22:0] == '0;
  assign a_zero   = fmul_a_s0[30:0] == '0;
  assign b_zero   = b_operand[30:0] == '0;

  flags_t        flags_s1;
  logic   [31:0] pp_low_low_s1;
  logic   [23:0] pp_high_low_s1;
  logic   [23:0] pp_low_high_s1;
  logic   [15:0] pp_high_high_s1;

  // The exponent is that of product bit 0
  always_ff @(posedge clk) begin
    if (stage_enable) begin
      flags_s1.sign <= fmul_a_s0[31] ^ b_operand[31];
      flags_s1.nan <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
      flags_s1.infinite <= a_inf || b_inf;
      flags_s1.zero <= a_zero || b_zero;
      flags_s1.exp <= ((a_biased == 8'd0) ? 11'sd1 : $signed(
          {3'd0, a_biased}
      )) + ((b_biased == 8'd0) ? 11'sd1 : $signed(
          {3'd0, b_biased}
      )) - 11'sd300;
      pp_low_low_s1 <= a_sig[15:0] * b_sig[15:0];
      pp_high_low_s1 <= a_sig[23:16] * b_sig[15:0];
      pp_low_high_s1 <= a_sig[15:0] * b_sig[23:16];
      pp_high_high_s1 <= a_sig[23:16] * b_sig[23:16];
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 2 to 4: product sum
  // ----------------------------------------------------------------------------

  flags_t        flags_s2;
  logic   [24:0] pp_middle_s2;
  logic   [31:0] pp_low_low_s2;
  logic   [15:0] pp_high_high_s2;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      flags_s2        <= flags_s1;
      pp_middle_s2    <= {1'b0, pp_high_low_s1} + {1'b0, pp_low_high_s1};
      pp_low_low_s2   <= pp_low_low_s1;
      pp_high_high_s2 <= pp_high_high_s1;
    end
  end

  flags_t        flags_s3;
  logic   [32:0] low_s3;
  logic   [15:0] high_partial_s3;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      flags_s3        <= flags_s2;
      low_s3          <= {1'b0, pp_low_low_s2} + {1'b0, pp_middle_s2[15:0], 16'd0};
      high_partial_s3 <= pp_high_high_s2 + {7'd0, pp_middle_s2[24:16]};
    end
  end

  flags_t             flags_s4;
  logic   [ProdW-1:0] product_s4;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      flags_s4   <= flags_s3;
      product_s4 <= {high_partial_s3 + 16'(low_s3[32]), low_s3[31:0]};
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 5: normalize
  // ----------------------------------------------------------------------------

  logic [ProdLzW-1:0] product_lz;

  always_comb begin
    product_lz = ProdLzW'(ProdW - 1);
    for (int bit_index = 0; bit_index < ProdW; bit_index++) begin
      if (product_s4[bit_index]) begin
        product_lz = ProdLzW'(ProdW - 1 - bit_index);
      end
    end
  end

  flags_t             flags_s5;
  logic   [ProdW-1:0] product_s5;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      flags_s5      <= flags_s4;
      // The exponent becomes that of the leading one
      flags_s5.exp  <= flags_s4.exp + 11'sd47 - $signed({5'd0, product_lz});
      flags_s5.zero <= flags_s4.zero || product_s4 == '0;
      product_s5    <= product_s4 << product_lz;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 6: subnormal alignment
  // ----------------------------------------------------------------------------

  logic signed [      10:0] denorm_full;
  logic        [       4:0] denorm_shift;
  logic        [ProdW+25:0] denorm;

  assign denorm_full = -11'sd126 - flags_s5.exp;
  assign denorm_shift = (denorm_full <= 11'sd0) ? 5'd0
                      : (denorm_full > 11'sd26) ? 5'd26 : denorm_full[4:0];
  assign denorm = {product_s5, 26'd0} >> denorm_shift;

  flags_t        flags_s6;
  logic   [23:0] mant_s6;
  logic          guard_s6;
  logic          sticky_s6;
  logic          subnormal_s6;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      flags_s6     <= flags_s5;
      mant_s6      <= denorm[ProdW+25-:24];
      guard_s6     <= denorm[ProdW+1];
      sticky_s6    <= |denorm[ProdW:0];
      subnormal_s6 <= denorm_full > 11'sd0;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 7: round and pack
  // ----------------------------------------------------------------------------

  logic        [     24:0] rounded;
  logic signed [     10:0] biased_exp;
  logic        [Fp32W-1:0] result;

  assign rounded = {1'b0, mant_s6} + 25'(guard_s6 && (sticky_s6 || mant_s6[0]));

  always_comb begin
    if (subnormal_s6) begin
      biased_exp = rounded[23] ? 11'sd1 : 11'sd0;
    end else begin
      biased_exp = flags_s6.exp + 11'sd127 + (rounded[24] ? 11'sd1 : 11'sd0);
    end
    if (flags_s6.nan) begin
      result = CanonicalNan;
    end else if (flags_s6.infinite || biased_exp >= 11'sd255) begin
      result = {flags_s6.sign, 8'hFF, 23'd0};
    end else if (flags_s6.zero) begin
      result = {flags_s6.sign, 31'd0};
    end else if (rounded[24]) begin
      result = {flags_s6.sign, biased_exp[7:0], rounded[23:1]};
    end else begin
      result = {flags_s6.sign, biased_exp[7:0], rounded[22:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      fmul_result_s7 <= result;
    end
  end

endmodule
