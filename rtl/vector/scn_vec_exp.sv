// ============================================================================
// scn_vec_exp.sv
// FP32 exponential in fixed point
// ============================================================================

module scn_vec_exp
  import scn_vec_func_pkg::*;
  import scn_vec_table_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                exp_enable,
    input  logic [VecFuncW-1:0] exp_x_s0,
    output logic [VecFuncW-1:0] exp_result_s10
);

  localparam logic [VecFuncW-1:0] CanonicalNan = 32'h7FC0_0000;
  localparam logic [VecFuncW-1:0] PosInf = 32'h7F80_0000;

  localparam int unsigned SigW = 24;
  localparam int unsigned TopW = 40;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned FixedW = TopW + 1;
  localparam int unsigned PowerW = 9;
  localparam int unsigned IndexW = 6;
  localparam int unsigned OffsetW = 26;
  localparam int unsigned HalfW = 16;
  localparam int unsigned TW = EXP_T_TABLE_W;
  localparam int unsigned UW = EXP_U_TABLE_W;
  localparam int unsigned SumW = TW + 28;
  localparam int unsigned YW = 33;
  localparam int unsigned FieldW = 31;
  localparam int unsigned BiasedW = 10;

  // Operands at least this large overflow or underflow on every path
  localparam logic [7:0] LargeBiased = 8'd134;
  localparam logic [7:0] ShiftBase = 8'd133;
  localparam logic [ShiftW-1:0] ShiftMax = ShiftW'(TopW);
  localparam logic [4:0] SubnormalShiftMax = 5'd25;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
  } special_t;

  // The enable comes a cycle ahead of the data it moves
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= exp_enable;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 1: unpack
  // ----------------------------------------------------------------------------

  logic            sign_s0;
  logic     [ 7:0] biased_s0;
  logic     [22:0] fraction_s0;
  logic            large_s0;
  logic     [ 7:0] shift_full_s0;
  special_t        special_s0;

  assign sign_s0 = exp_x_s0[31];
  assign biased_s0 = exp_x_s0[30:23];
  assign fraction_s0 = exp_x_s0[22:0];
  assign large_s0 = biased_s0 >= LargeBiased;
  assign shift_full_s0 = ShiftBase - ((biased_s0 == 8'd0) ? 8'd1 : biased_s0);

  assign special_s0.nan = biased_s0 == 8'hFF && fraction_s0 != '0;
  assign special_s0.infinite = !special_s0.nan && large_s0 && !sign_s0;
  assign special_s0.zero = !special_s0.nan && large_s0 && sign_s0;

  special_t              special_s1;
  logic                  sign_s1;
  logic     [ShiftW-1:0] shift_s1;
  logic     [  SigW-1:0] m_s1;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s1 <= special_s0;
      sign_s1    <= sign_s0;
      shift_s1   <= (shift_full_s0 > 8'(ShiftMax)) ? ShiftMax : shift_full_s0[ShiftW-1:0];
      m_s1       <= {biased_s0 != 8'd0, fraction_s0};
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 2 and 3: bits 24 and up of m * EXP_LOG2E
  // ----------------------------------------------------------------------------

  special_t              special_s2;
  logic                  sign_s2;
  logic     [ShiftW-1:0] shift_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [      47:0] pp_low_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [  TopW-1:0] pp_high_s2;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s2 <= special_s1;
      sign_s2    <= sign_s1;
      shift_s2   <= shift_s1;
      pp_low_s2  <= m_s1 * EXP_LOG2E[23:0];
      pp_high_s2 <= m_s1 * EXP_LOG2E[EXP_LOG2E_W-1:24];
    end
  end

  special_t              special_s3;
  logic                  sign_s3;
  logic     [ShiftW-1:0] shift_s3;
  logic     [  TopW-1:0] top_s3;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s3 <= special_s2;
      sign_s3    <= sign_s2;
      shift_s3   <= shift_s2;
      top_s3     <= pp_high_s2 + TopW'(pp_low_s2[47:24]);
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 4: t = x * log2(e) with 32 fraction bits
  // ----------------------------------------------------------------------------

  logic [  TopW-1:0] magnitude_s3;
  logic [FixedW-1:0] fixed_s3;

  assign magnitude_s3 = top_s3 >> shift_s3;
  assign fixed_s3 = sign_s3 ? ~{1'b0, magnitude_s3} : {1'b0, magnitude_s3};

  special_t                  special_s4;
  logic signed [ PowerW-1:0] power_s4;
  logic        [ IndexW-1:0] index_s4;
  logic signed [OffsetW-1:0] offset_s4;

  // The offset from the segment centre is the low 26 bits less 2^25
  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s4 <= special_s3;
      power_s4   <= fixed_s3[FixedW-1:32];
      index_s4   <= fixed_s3[31:26];
      offset_s4  <= {~fixed_s3[25], fixed_s3[24:0]};
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 5: table entries, square and cube coefficient
  // ----------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  logic        [OffsetW-2:0] folded_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [2*HalfW-1:0] square_full_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [       25:0] cube_s4;

  assign folded_s4 = offset_s4[OffsetW-2:0] ^ {(OffsetW - 1) {offset_s4[OffsetW-1]}};
  assign square_full_s4 = folded_s4[24:9] * folded_s4[24:9];
  assign cube_s4 = $signed({1'b0, EXP_CUBE_COEF}) * (offset_s4 >>> 12);

  special_t                  special_s5;
  logic signed [ PowerW-1:0] power_s5;
  logic        [     TW-1:0] table_t_s5;
  logic        [     UW-1:0] table_u_s5;
  logic signed [OffsetW-1:0] offset_s5;
  logic        [  HalfW-1:0] square_s5;
  logic        [  HalfW-1:0] coef_s5;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s5 <= special_s4;
      power_s5   <= power_s4;
      table_t_s5 <= EXP_T_TABLE[index_s4];
      table_u_s5 <= EXP_U_TABLE[index_s4];
      offset_s5  <= offset_s4;
      square_s5  <= square_full_s4[2*HalfW-1:HalfW];
      coef_s5    <= EXP_SQUARE_COEF + HalfW'(cube_s4 >>> 18);
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 6: partial products of U * g, square term weight
  // ----------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*HalfW-1:0] weight_full_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [9:0] offset_high_s5;

  assign weight_full_s5 = square_s5 * coef_s5;
  assign offset_high_s5 = offset_s5[OffsetW-1:16];

  special_t                 special_s6;
  logic signed [PowerW-1:0] power_s6;
  logic        [    TW-1:0] table_t_s6;
  logic        [ HalfW-1:0] weight_s6;
  logic        [   UW+15:0] pp_low_s6;
  logic signed [    UW+9:0] pp_high_s6;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s6 <= special_s5;
      power_s6   <= power_s5;
      table_t_s6 <= table_t_s5;
      weight_s6  <= weight_full_s5[2*HalfW-1:HalfW];
      pp_low_s6  <= table_u_s5 * offset_s5[15:0];
      pp_high_s6 <= $signed({1'b0, table_u_s5}) * offset_high_s5;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 7: T + L = (T * 2^28 + U * g) >> 28, square term
  // ----------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  logic [SumW-1:0] sum_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_s6 = {table_t_s6, 28'd0} + SumW'(pp_low_s6) + (SumW'(pp_high_s6) << 16);

  special_t                  special_s7;
  logic signed [ PowerW-1:0] power_s7;
  logic        [     YW-1:0] linear_s7;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [2*HalfW-1:0] square_term_s7;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s7     <= special_s6;
      power_s7       <= power_s6;
      linear_s7      <= sum_s6[SumW-1:28];
      square_term_s7 <= table_t_s6[TW-1:17] * weight_s6;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 8: Y = T + L + Q
  // ----------------------------------------------------------------------------

  special_t                 special_s8;
  logic signed [PowerW-1:0] power_s8;
  logic        [    YW-1:0] y_s8;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s8 <= special_s7;
      power_s8   <= power_s7;
      y_s8       <= linear_s7 + YW'(square_term_s7[2*HalfW-1:15]);
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 9: alignment and sticky bit of the rounding
  // ----------------------------------------------------------------------------

  // Y can fall a few units below 2^32, where it rounds to 2^32 at every
  // exponent, so it is clamped there and the leading one stays at bit 32
  logic        [     YW-1:0] clamped_s8;
  logic signed [BiasedW-1:0] biased_s8;
  logic                      subnormal_s8;
  logic signed [BiasedW-1:0] deficit_s8;
  logic        [        4:0] subnormal_shift_s8;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     YW-1:0] aligned_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     YW-1:0] lost_mask_s8;

  assign clamped_s8 = y_s8[YW-1] ? y_s8 : {1'b1, {(YW - 1) {1'b0}}};
  assign biased_s8 = BiasedW'(power_s8) + BiasedW'(127);
  assign subnormal_s8 = biased_s8 < BiasedW'(1);
  assign deficit_s8 = BiasedW'(1) - biased_s8;
  assign subnormal_shift_s8 = !subnormal_s8 ? 5'd0 :
      (deficit_s8 > BiasedW'(SubnormalShiftMax)) ? SubnormalShiftMax : deficit_s8[4:0];
  assign aligned_s8 = clamped_s8 >> subnormal_shift_s8;
  assign lost_mask_s8 = ~({YW{1'b1}} << subnormal_shift_s8);

  special_t              special_s9;
  logic                  overflow_s9;
  logic     [FieldW-1:0] field_s9;
  logic                  round_s9;
  logic                  sticky_s9;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s9  <= special_s8;
      overflow_s9 <= biased_s8 >= BiasedW'(255);
      field_s9    <= {subnormal_s8 ? 8'd0 : biased_s8[7:0], aligned_s8[31:9]};
      round_s9    <= aligned_s8[8];
      sticky_s9   <= aligned_s8[7:0] != '0 || (clamped_s8 & lost_mask_s8) != '0;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 10: round to nearest even, special results
  // ----------------------------------------------------------------------------

  // A carry out of the fraction moves into the exponent, and out of
  // exponent 254 it gives the infinity pattern
  logic [FieldW-1:0] rounded_s9;

  assign rounded_s9 = field_s9 + FieldW'(round_s9 && (sticky_s9 || field_s9[0]));

  always_ff @(posedge clk) begin
    if (enable_q) begin
      if (special_s9.nan) begin
        exp_result_s10 <= CanonicalNan;
      end else if (special_s9.infinite || overflow_s9) begin
        exp_result_s10 <= PosInf;
      end else if (special_s9.zero) begin
        exp_result_s10 <= '0;
      end else begin
        exp_result_s10 <= {1'b0, rounded_s9};
      end
    end
  end

endmodule
