// ============================================================================
// scn_vec_convert.sv
// One lane of INT32 or FP32 times column scale
// ============================================================================

module scn_vec_convert
  import scn_pkg::*;
(
    input  logic             clk,
    input  logic             vec_conv_enable,
    input  logic [Fp32W-1:0] vec_conv_value_s1,
    input  logic             vec_conv_int_s1,
    input  logic [Fp32W-1:0] vec_conv_scale_s6,
    output logic [Fp32W-1:0] vec_conv_result_s13
);

  localparam int unsigned ProdW = 57;
  localparam int unsigned ProdLzW = 6;
  localparam int unsigned DelayStages = 3;

  typedef struct packed {
    logic               sign;
    logic               nan;
    logic infinite;
    logic               zero;
    logic [31:0]        sig;
    logic signed [10:0] exp;
  } norm_t;

  // ----------------------------------------------------------------------------
  // Stage 2: magnitude
  // ----------------------------------------------------------------------------

  logic               sign_s2;
  logic               nan_s2;
  logic               inf_s2;
  logic        [31:0] mag_s2;
  logic signed [10:0] exp_s2;

  logic        [ 7:0] in_biased;
  assign in_biased = vec_conv_value_s1[30:23];

  always_ff @(posedge clk) begin
    if (vec_conv_enable) begin
      sign_s2 <= vec_conv_value_s1[31];
      if (vec_conv_int_s1) begin
        nan_s2 <= 1'b0;
        inf_s2 <= 1'b0;
        mag_s2 <= vec_conv_value_s1[31] ? -vec_conv_value_s1 : vec_conv_value_s1;
        exp_s2 <= 11'sd0;
      end else begin
        nan_s2 <= in_biased == 8'hFF && vec_conv_value_s1[22:0] != '0;
        inf_s2 <= in_biased == 8'hFF && vec_conv_value_s1[22:0] == '0;
        mag_s2 <= {in_biased != 8'd0, vec_conv_value_s1[22:0], 8'd0};
        exp_s2 <= ((in_biased == 8'd0) ? 11'sd1 : $signed({3'd0, in_biased})) - 11'sd158;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 3: normalize
  // ----------------------------------------------------------------------------

  logic [5:0] mag_lz;

  always_comb begin
    mag_lz = 6'd32;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (mag_s2[bit_index]) begin
        mag_lz = 6'(31 - bit_index);
      end
    end
  end

  norm_t norm_s3;
  norm_t [DelayStages-1:0] norm_delay_q;

  always_ff @(posedge clk) begin
    if (vec_conv_enable) begin
      norm_s3.sign <= sign_s2;
      norm_s3.nan <= nan_s2;
      norm_s3.infinite <= inf_s2;
      norm_s3.zero <= mag_s2 == '0;
      norm_s3.sig <= mag_s2 << mag_lz;
      norm_s3.exp <= exp_s2 - $signed({5'd0, mag_lz});
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 4 to 6: wait for the column scale
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (vec_conv_enable) begin
      norm_delay_q[0] <= norm_s3;
      for (int stage = 1; stage < DelayStages; stage++) begin
        norm_delay_q[stage] <= norm_delay_q[stage-1];
      end
    end
  end

  norm_t norm_s6;
  assign norm_s6 = norm_delay_q[DelayStages-1];

  // ----------------------------------------------------------------------------
  // Stage 7: partial products
  // ----------------------------------------------------------------------------

  logic [ 7:0] scale_biased;
  logic [23:0] scale_sig;

  assign scale_biased = vec_conv_scale_s6[30:23];
  assign scale_sig    = {scale_biased != 8'd0, vec_conv_scale_s6[22:0]};

  typedef struct packed {
    logic               sign;
    logic               nan;
    logic infinite;
    logic               zero;
    logic signed [10:0] exp;
  } flags_t;

  flags_t        flags_s7;
  logic   [31:0] pp_low_low_s7;
  logic   [31:0] pp_high_low_s7;
  logic   [23:0] pp_low_high_s7;
  logic   [23:0] pp_high_high_s7;

  always_ff @(posedge clk) begin
    if (vec_conv_enable) begin
      flags_s7.sign <= norm_s6.sign ^ vec_conv_scale_s6[31];
      flags_s7.nan  <= norm_s6.nan
                    || (scale_biased == 8'hFF && vec_conv_scale_s6[22:0] != '0)
                    || (norm_s6.infinite && scale_sig == '0)
                    || (norm_s6.zero && scale_biased == 8'hFF);
      flags_s7.infinite <= norm_s6.infinite || scale_biased == 8'hFF;
      flags_s7.zero <= norm_s6.zero || scale_sig == '0;
      flags_s7.exp <= norm_s6.exp + ((scale_biased == 8'd0) ? 11'sd1 : $signed(
          {3'd0, scale_biased}
      )) - 11'sd150;
      pp_low_low_s7 <= norm_s6.sig[15:0] * scale_sig[15:0];
      pp_high_low_s7 <= norm_s6.sig[31:16] * scale_sig[15:0];
      pp_low_high_s7 <= norm_s6.sig[15:0] * scale_sig[23:16];
      pp_high_high_s7 <= norm_s6.sig[31:16] * scale_sig[23:16];
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 8 to 10: product sum
  // ----------------------------------------------------------------------------

  flags_t        flags_s8;
  logic   [32:0] pp_middle_s8;
  logic   [31:0] pp_low_low_s8;
  logic   [23:0] pp_high_high_s8;

  always_ff @(posedge clk) begin
    if (vec_conv_enable) begin
      flags_s8        <= flags_s7;
      pp_middle_s8    <= {1'b0, pp_high_low_s7} + {9'd0, pp_low_high_s7};
      pp_low_low_s8   <= pp_low_low_s7;
      pp_high_high_s8 <= pp_high_high_s7;
    end
  end

  flags_t        flags_s9;
  logic   [32:0] low_s9;
  logic   [24:0] high_partial_s9;

  always_ff @(posedge clk) begin
    if (vec_conv_enable) begin
      flags_s9        <= flags_s8;
      low_s9          <= {1'b0, pp_low_low_s8} + {1'b0, pp_middle_s8[15:0], 16'd0};
      high_partial_s9 <= {1'b0, pp_high_high_s8} + {8'd0, pp_middle_s8[32:16]};
    end
  end

  flags_t             flags_s10;
  logic   [ProdW-1:0] product_s10;

  always_ff @(posedge clk) begin
    if (vec_conv_enable) begin
      flags_s10   <= flags_s9;
      product_s10 <= {high_partial_s9 + 25'(low_s9[32]), low_s9[31:0]};
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 11: normalize the product
  // ----------------------------------------------------------------------------

  logic [ProdLzW-1:0] product_lz;

  always_comb begin
    product_lz = ProdLzW'(ProdW - 1);
    for (int bit_index = 0; bit_index < ProdW; bit_index++) begin
      if (product_s10[bit_index]) begin
        product_lz = ProdLzW'(ProdW - 1 - bit_index);
      end
    end
  end

  flags_t             flags_s11;
  logic   [ProdW-1:0] product_s11;

  always_ff @(posedge clk) begin
    if (vec_conv_enable) begin
      flags_s11      <= flags_s10;
      // The exponent becomes that of the leading one
      flags_s11.exp  <= flags_s10.exp + 11'sd56 - $signed({5'd0, product_lz});
      flags_s11.zero <= flags_s10.zero || product_s10 == '0;
      product_s11    <= product_s10 << product_lz;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 12: subnormal alignment
  // ----------------------------------------------------------------------------

  logic signed [      10:0] denorm_full;
  logic        [       4:0] denorm_shift;
  logic        [ProdW+25:0] denorm;

  assign denorm_full = -11'sd126 - flags_s11.exp;
  assign denorm_shift = (denorm_full <= 11'sd0) ? 5'd0
                      : (denorm_full > 11'sd26) ? 5'd26 : denorm_full[4:0];
  assign denorm = {product_s11, 26'd0} >> denorm_shift;

  flags_t        flags_s12;
  logic   [23:0] mant_s12;
  logic          guard_s12;
  logic          sticky_s12;
  logic          subnormal_s12;

  always_ff @(posedge clk) begin
    if (vec_conv_enable) begin
      flags_s12     <= flags_s11;
      mant_s12      <= denorm[ProdW+25-:24];
      guard_s12     <= denorm[ProdW+1];
      sticky_s12    <= |denorm[ProdW:0];
      subnormal_s12 <= denorm_full > 11'sd0;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 13: round and pack
  // ----------------------------------------------------------------------------

  logic        [     24:0] rounded;
  logic signed [     10:0] biased_exp;
  logic        [Fp32W-1:0] result;

  assign rounded = {1'b0, mant_s12} + 25'(guard_s12 && (sticky_s12 || mant_s12[0]));

  always_comb begin
    if (subnormal_s12) begin
      biased_exp = rounded[23] ? 11'sd1 : 11'sd0;
    end else begin
      biased_exp = flags_s12.exp + 11'sd127 + (rounded[24] ? 11'sd1 : 11'sd0);
    end
    if (flags_s12.nan) begin
      result = 32'h7FC0_0000;
    end else if (flags_s12.infinite || biased_exp >= 11'sd255) begin
      result = {flags_s12.sign, 8'hFF, 23'd0};
    end else if (flags_s12.zero) begin
      result = {flags_s12.sign, 31'd0};
    end else if (rounded[24]) begin
      result = {flags_s12.sign, biased_exp[7:0], rounded[23:1]};
    end else begin
      result = {flags_s12.sign, biased_exp[7:0], rounded[22:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (vec_conv_enable) begin
      vec_conv_result_s13 <= result;
    end
  end

endmodule
