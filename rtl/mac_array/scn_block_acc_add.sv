// ============================================================================
// scn_block_acc_add.sv
// Scaled span add into FP32 with one rounding
// ============================================================================

module scn_block_acc_add #(
    parameter  int unsigned SUM_W = 14,
    parameter  int unsigned WIN_W = 24,
    parameter  int unsigned TAG_W = 3,
    localparam int unsigned ExpW  = 12,
    localparam int unsigned MagW  = SUM_W - 1
) (
    input logic clk,
    input logic rst_n,

    // Span token from the span stage
    input logic                    bacc_add_valid_s1,
    input logic signed [SUM_W-1:0] bacc_add_sum_s1,
    input logic        [      8:0] bacc_add_scale_s1,
    input logic signed [ ExpW-1:0] bacc_add_offset_s1,
    input logic                    bacc_add_nan_s1,
    input logic                    bacc_add_tag_valid_s1,
    input logic        [TAG_W-1:0] bacc_add_tag_s1,

    // Active accumulator, read in the compare stage
    input logic [31:0] pe_add_acc,

    // Result and tag of stage 11
    output logic             add_pe_acc_valid_s11,
    output logic [     31:0] add_pe_acc_s11,
    output logic             add_pe_tag_valid_s11,
    output logic [TAG_W-1:0] add_pe_tag_s11
);

  // ----------------------------------------------------------------------------
  // Widths and constants
  // ----------------------------------------------------------------------------

  localparam int unsigned ExtW = WIN_W + 3;
  localparam int unsigned ResW = ExtW + 1;
  localparam int unsigned LzW = $clog2(ResW + 1);
  localparam int unsigned MlzW = $clog2(MagW + 1);
  localparam int unsigned FpSig = 24;
  localparam int signed Emin = -126;
  localparam int signed Emax = 127;
  localparam int signed Bias = 127;

  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  typedef logic signed [ExpW-1:0] exp_t;

  // ----------------------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------------------

  function automatic logic [MlzW-1:0] mag_lzc(input logic [MagW-1:0] value);
    logic [MlzW-1:0] count;
    logic            found;
    count = MlzW'(MagW);
    found = 1'b0;
    for (int i = MagW - 1; i >= 0; i--) begin
      if (value[i] && !found) begin
        count = MlzW'(MagW - 1 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  function automatic logic [LzW-1:0] res_lzc(input logic [ResW-1:0] value);
    logic [LzW-1:0] count;
    logic           found;
    count = LzW'(ResW);
    found = 1'b0;
    for (int i = ResW - 1; i >= 0; i--) begin
      if (value[i] && !found) begin
        count = LzW'(ResW - 1 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // Right shift that folds every bit shifted out into bit 0
  function automatic logic [ExtW-1:0] shift_sticky(input logic [ExtW-1:0] value,
                                                   input logic [LzW-1:0] amount);
    logic [ExtW-1:0] shifted;
    logic [ExtW-1:0] lost_mask;
    logic            lost;
    if (amount >= LzW'(ExtW)) begin
      shifted = '0;
      lost    = |value;
    end else begin
      shifted   = value >> amount;
      lost_mask = ~({ExtW{1'b1}} << amount);
      lost      = |(value & lost_mask);
    end
    return {shifted[ExtW-1:1], shifted[0] | lost};
  endfunction

  // Clamp a non-negative shift count to the window
  function automatic logic [LzW-1:0] clamp_shift(input exp_t amount);
    if (amount <= 0) begin
      return '0;
    end else if (amount >= exp_t'(ExtW)) begin
      return LzW'(ExtW);
    end else begin
      return LzW'(amount);
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Stage valid and tag pipeline
  // ----------------------------------------------------------------------------

  logic [     11:2] span_valid_q;
  logic [     11:2] tag_valid_q;
  logic [TAG_W-1:0] tag_q        [2:11];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_valid_q <= '0;
      tag_valid_q  <= '0;
    end else begin
      span_valid_q <= {span_valid_q[10:2], bacc_add_valid_s1};
      tag_valid_q  <= {tag_valid_q[10:2], bacc_add_tag_valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (bacc_add_tag_valid_s1) begin
      tag_q[2] <= bacc_add_tag_s1;
    end
    for (int stage = 3; stage <= 11; stage++) begin
      if (tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 2: magnitude and span exponent
  // ----------------------------------------------------------------------------

  logic            sign_s2;
  logic [MagW-1:0] mag_s2;
  exp_t            exp_s2;
  logic            nan_s2;
  logic [MagW-1:0] negated_s1;

  assign negated_s1 = -bacc_add_sum_s1[MagW-1:0];

  always_ff @(posedge clk) begin
    if (bacc_add_valid_s1) begin
      sign_s2 <= bacc_add_sum_s1[SUM_W-1];
      mag_s2  <= bacc_add_sum_s1[SUM_W-1] ? negated_s1 : bacc_add_sum_s1[MagW-1:0];
      exp_s2  <= exp_t'($signed({1'b0, bacc_add_scale_s1})) + bacc_add_offset_s1;
      nan_s2  <= bacc_add_nan_s1;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 3: leading zeros of the span magnitude
  // ----------------------------------------------------------------------------

  logic            sign_s3;
  logic [MagW-1:0] mag_s3;
  logic [MlzW-1:0] lz_s3;
  exp_t            exp_s3;
  logic            nan_s3;

  always_ff @(posedge clk) begin
    if (span_valid_q[2]) begin
      sign_s3 <= sign_s2;
      mag_s3  <= mag_s2;
      lz_s3   <= mag_lzc(mag_s2);
      exp_s3  <= exp_s2;
      nan_s3  <= nan_s2;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 4: normalize into the window
  // ----------------------------------------------------------------------------

  logic             sign_s4;
  logic [WIN_W-1:0] win_s4;
  exp_t             exp_s4;
  exp_t             under_s4;
  logic             nan_s4;
  logic [WIN_W-1:0] placed_s3;

  assign placed_s3 = {mag_s3, {(WIN_W - MagW) {1'b0}}};

  always_ff @(posedge clk) begin
    if (span_valid_q[3]) begin
      sign_s4  <= sign_s3;
      win_s4   <= placed_s3 << lz_s3;
      exp_s4   <= exp_s3 - exp_t'(lz_s3);
      under_s4 <= exp_t'(Emin) - exp_s3 + exp_t'(lz_s3);
      nan_s4   <= nan_s3;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 5: denormalize below the FP32 range
  // ----------------------------------------------------------------------------

  // A span far below the FP32 range is moved onto the subnormal grid here, so
  // every later stage sees exponents of at least -126 and the final shift
  // never has to go right. A zero span is placed at Emin for the same reason,
  // since its normalized exponent is meaningless.
  logic            sign_s5;
  logic [ExtW-1:0] ext_s5;
  exp_t            exp_s5;
  logic            nan_s5;

  always_ff @(posedge clk) begin
    if (span_valid_q[4]) begin
      sign_s5 <= sign_s4;
      nan_s5  <= nan_s4;
      if (!win_s4[WIN_W-1]) begin
        ext_s5 <= '0;
        exp_s5 <= exp_t'(Emin);
      end else if (under_s4 > 0) begin
        ext_s5 <= shift_sticky({win_s4, 3'b000}, clamp_shift(under_s4));
        exp_s5 <= exp_t'(Emin);
      end else begin
        ext_s5 <= {win_s4, 3'b000};
        exp_s5 <= exp_s4;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 6: read the accumulator, order the operands
  // ----------------------------------------------------------------------------

  logic            acc_sign_s5;
  logic [     7:0] acc_biased_s5;
  logic [    22:0] acc_frac_s5;
  logic            acc_nan_s5;
  logic            acc_inf_s5;
  logic [ExtW-1:0] acc_ext_s5;
  exp_t            acc_exp_s5;
  logic            span_larger_s5;
  exp_t            span_lead_s5;
  exp_t            acc_lead_s5;

  assign acc_sign_s5 = pe_add_acc[31];
  assign acc_biased_s5 = pe_add_acc[30:23];
  assign acc_frac_s5 = pe_add_acc[22:0];
  assign acc_nan_s5 = (acc_biased_s5 == 8'hFF) && (acc_frac_s5 != '0);
  assign acc_inf_s5 = (acc_biased_s5 == 8'hFF) && (acc_frac_s5 == '0);
  assign acc_ext_s5 = {(acc_biased_s5 != 8'h00), acc_frac_s5, {(ExtW - FpSig) {1'b0}}};
  assign acc_exp_s5 = (acc_biased_s5 == 8'h00) ? exp_t'(Emin) :
      exp_t'({1'b0, acc_biased_s5}) - exp_t'(Bias);
  assign span_lead_s5 = exp_s5 - acc_exp_s5;
  assign acc_lead_s5 = acc_exp_s5 - exp_s5;
  assign span_larger_s5 = (exp_s5 > acc_exp_s5) ||
      ((exp_s5 == acc_exp_s5) && (ext_s5 > acc_ext_s5));

  logic [ExtW-1:0] big_s6;
  logic [ExtW-1:0] small_s6;
  logic [ LzW-1:0] shift_s6;
  exp_t            exp_s6;
  logic            sign_s6;
  logic            subtract_s6;
  logic            nan_s6;
  logic            inf_s6;
  logic            inf_sign_s6;

  always_ff @(posedge clk) begin
    if (span_valid_q[5]) begin
      big_s6      <= span_larger_s5 ? ext_s5 : acc_ext_s5;
      small_s6    <= span_larger_s5 ? acc_ext_s5 : ext_s5;
      shift_s6    <= clamp_shift(span_larger_s5 ? span_lead_s5 : acc_lead_s5);
      exp_s6      <= span_larger_s5 ? exp_s5 : acc_exp_s5;
      sign_s6     <= span_larger_s5 ? sign_s5 : acc_sign_s5;
      subtract_s6 <= sign_s5 ^ acc_sign_s5;
      nan_s6      <= nan_s5 || acc_nan_s5;
      inf_s6      <= acc_inf_s5;
      inf_sign_s6 <= acc_sign_s5;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 7: align the smaller operand
  // ----------------------------------------------------------------------------

  logic [ExtW-1:0] big_s7;
  logic [ExtW-1:0] small_s7;
  exp_t            exp_s7;
  logic            sign_s7;
  logic            subtract_s7;
  logic            nan_s7;
  logic            inf_s7;
  logic            inf_sign_s7;

  always_ff @(posedge clk) begin
    if (span_valid_q[6]) begin
      big_s7      <= big_s6;
      small_s7    <= shift_sticky(small_s6, shift_s6);
      exp_s7      <= exp_s6;
      sign_s7     <= sign_s6;
      subtract_s7 <= subtract_s6;
      nan_s7      <= nan_s6;
      inf_s7      <= inf_s6;
      inf_sign_s7 <= inf_sign_s6;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 8: add or subtract magnitudes
  // ----------------------------------------------------------------------------

  logic [ResW-1:0] res_s8;
  exp_t            exp_s8;
  logic            sign_s8;
  logic            nan_s8;
  logic            inf_s8;
  logic            inf_sign_s8;

  always_ff @(posedge clk) begin
    if (span_valid_q[7]) begin
      res_s8      <= subtract_s7 ? ({1'b0, big_s7} - {1'b0, small_s7}) :
                                   ({1'b0, big_s7} + {1'b0, small_s7});
      exp_s8 <= exp_s7;
      sign_s8 <= sign_s7;
      nan_s8 <= nan_s7;
      inf_s8 <= inf_s7;
      inf_sign_s8 <= inf_sign_s7;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 9: normalization distance, held above the subnormal grid
  // ----------------------------------------------------------------------------

  logic [LzW-1:0] lz_s8;
  exp_t           limit_s8;
  logic [LzW-1:0] norm_shift_s8;

  assign lz_s8         = res_lzc(res_s8);
  assign limit_s8      = exp_s8 + exp_t'(1 - Emin);
  assign norm_shift_s8 = (exp_t'(lz_s8) > limit_s8) ? LzW'(limit_s8) : lz_s8;

  logic [ResW-1:0] res_s9;
  logic [ LzW-1:0] shift_s9;
  exp_t            exp_s9;
  logic            sign_s9;
  logic            zero_s9;
  logic            nan_s9;
  logic            inf_s9;
  logic            inf_sign_s9;

  always_ff @(posedge clk) begin
    if (span_valid_q[8]) begin
      res_s9      <= res_s8;
      shift_s9    <= norm_shift_s8;
      exp_s9      <= exp_s8;
      sign_s9     <= sign_s8;
      zero_s9     <= (res_s8 == '0);
      nan_s9      <= nan_s8;
      inf_s9      <= inf_s8;
      inf_sign_s9 <= inf_sign_s8;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 10: shift, round and sticky bits
  // ----------------------------------------------------------------------------

  logic [ResW-1:0] norm_s9;

  assign norm_s9 = res_s9 << shift_s9;

  logic [FpSig-1:0] sig_s10;
  logic             round_s10;
  logic             sticky_s10;
  exp_t             exp_s10;
  logic             sign_s10;
  logic             zero_s10;
  logic             nan_s10;
  logic             inf_s10;
  logic             inf_sign_s10;

  always_ff @(posedge clk) begin
    if (span_valid_q[9]) begin
      sig_s10      <= norm_s9[ResW-1-:FpSig];
      round_s10    <= norm_s9[ResW-1-FpSig];
      sticky_s10   <= |norm_s9[ResW-2-FpSig:0];
      exp_s10      <= exp_s9 + exp_t'(1) - exp_t'(shift_s9);
      sign_s10     <= sign_s9 && !zero_s9;
      zero_s10     <= zero_s9;
      nan_s10      <= nan_s9;
      inf_s10      <= inf_s9;
      inf_sign_s10 <= inf_sign_s9;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 11: round to nearest even and pack
  // ----------------------------------------------------------------------------

  logic           increment_s10;
  logic [FpSig:0] rounded_s10;
  logic           carry_s10;
  logic           normal_s10;
  logic [    7:0] biased_s10;
  logic [    7:0] biased_carry_s10;
  logic [    7:0] biased_field_s10;
  logic [   22:0] frac_field_s10;
  logic           overflow_s10;
  logic [   31:0] result_s10;

  assign increment_s10    = round_s10 && (sticky_s10 || sig_s10[0]);
  assign rounded_s10      = {1'b0, sig_s10} + (FpSig + 1)'(increment_s10);
  assign carry_s10        = rounded_s10[FpSig];
  assign normal_s10       = rounded_s10[FpSig] || rounded_s10[FpSig-1];
  assign biased_s10       = 8'(exp_s10 + exp_t'(Bias));
  assign biased_carry_s10 = 8'(exp_s10 + exp_t'(Bias + 1));
  assign overflow_s10     = carry_s10 ? (exp_s10 >= exp_t'(Emax)) : (exp_s10 > exp_t'(Emax));
  assign biased_field_s10 = !normal_s10 ? 8'h00 : carry_s10 ? biased_carry_s10 : biased_s10;
  assign frac_field_s10   = carry_s10 ? 23'h0 : rounded_s10[22:0];

  always_comb begin
    if (nan_s10) begin
      result_s10 = CanonicalNan;
    end else if (inf_s10) begin
      result_s10 = {inf_sign_s10, 8'hFF, 23'h0};
    end else if (zero_s10) begin
      result_s10 = {sign_s10, 31'h0};
    end else if (overflow_s10) begin
      result_s10 = {sign_s10, 8'hFF, 23'h0};
    end else begin
      result_s10 = {sign_s10, biased_field_s10, frac_field_s10};
    end
  end

  logic [31:0] result_s11;

  always_ff @(posedge clk) begin
    if (span_valid_q[10]) begin
      result_s11 <= result_s10;
    end
  end

  assign add_pe_acc_valid_s11 = span_valid_q[11];
  assign add_pe_acc_s11       = result_s11;
  assign add_pe_tag_valid_s11 = tag_valid_q[11];
  assign add_pe_tag_s11       = tag_q[11];

endmodule
