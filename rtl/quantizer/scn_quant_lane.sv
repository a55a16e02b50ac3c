// ============================================================================
// scn_quant_lane.sv
// One lane of element rounding and encoding
// ============================================================================

module scn_quant_lane
  import scn_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     quant_lane_advance_ahead,
    input  logic                     quant_lane_valid_s25,
    input  scn_out_fmt_e             quant_lane_fmt_s25,
    input  logic         [Fp32W-1:0] quant_lane_value_s25,
    input  logic         [      8:0] quant_lane_log2_s25,
    input  logic                     quant_lane_keep_s25,
    input  logic signed  [      9:0] quant_lane_shared_s25,
    input  logic                     quant_lane_valid_s26,
    output logic         [      7:0] quant_lane_code_s27,
    output logic         [Fp32W-1:0] quant_lane_fp32_s27
);

  localparam int unsigned SigW = 24;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned MaxShift = 25;
  localparam int unsigned QuotW = 9;
  localparam logic [Fp32W-1:0] CanonicalNan = 32'h7FC0_0000;

  // ----------------------------------------------------------------------------
  // Format constants
  // ----------------------------------------------------------------------------

  logic        [1:0] mant_bits;
  logic signed [9:0] elem_emin;
  logic signed [9:0] elem_bias;
  logic        [7:0] max_code;
  logic              int_out;

  always_comb begin
    mant_bits = 2'd3;
    elem_emin = -10'sd6;
    elem_bias = 10'sd7;
    max_code  = 8'h7E;
    int_out   = 1'b0;
    unique case (quant_lane_fmt_s25)
      OUT_MXFP8_E5: begin
        mant_bits = 2'd2;
        elem_emin = -10'sd14;
        elem_bias = 10'sd15;
        max_code  = 8'h7B;
      end
      OUT_MXFP4, OUT_NVFP4: begin
        mant_bits = 2'd1;
        elem_emin = 10'sd0;
        elem_bias = 10'sd1;
        max_code  = 8'h07;
      end
      OUT_INT8: begin
        int_out  = 1'b1;
        max_code = 8'h7F;
      end
      default: ;
    endcase
  end

  // ----------------------------------------------------------------------------
  // Shift and exponent field
  // ----------------------------------------------------------------------------

  logic        [       7:0] biased_exp;
  logic signed [       9:0] exp_eff;
  logic signed [       9:0] log2_value;
  logic signed [       9:0] top_exp;
  logic                     normal_result;
  logic signed [       9:0] shift_full;
  logic        [ShiftW-1:0] shift_s25;
  logic        [       7:0] exp_field_s25;
  logic                     saturate_s25;

  assign biased_exp    = quant_lane_value_s25[30:23];
  assign exp_eff       = (biased_exp == 8'd0) ? 10'sd1 : $signed({2'b00, biased_exp});
  // The log2 input is biased by 150 and is zero for a zero lane
  assign log2_value    = $signed({1'b0, quant_lane_log2_s25}) - 10'sd150;
  assign top_exp       = log2_value - quant_lane_shared_s25;
  assign normal_result = top_exp >= elem_emin;

  always_comb begin
    if (int_out) begin
      shift_full = 10'sd150 - exp_eff;
    end else if (normal_result) begin
      shift_full = log2_value - exp_eff + 10'sd150 - $signed({8'd0, mant_bits});
    end else begin
      shift_full = elem_emin - $signed({8'd0, mant_bits}) + quant_lane_shared_s25 - exp_eff +
          10'sd150;
    end
  end

  always_comb begin
    if (shift_full < 10'sd0) begin
      shift_s25 = '0;
    end else if (shift_full > 10'(MaxShift)) begin
      shift_s25 = ShiftW'(MaxShift);
    end else begin
      shift_s25 = shift_full[ShiftW-1:0];
    end
  end

  assign exp_field_s25 = (!int_out && normal_result) ? 8'(top_exp + elem_bias - 10'sd1) : 8'd0;
  assign saturate_s25  = int_out && (exp_eff >= 10'sd134);

  // ----------------------------------------------------------------------------
  // Stage enables
  // ----------------------------------------------------------------------------

  // Each lane registers the enable that the write-back sends a cycle early
  logic advance;
  logic enable_s25;
  logic enable_s26;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance <= 1'b0;
    end else begin
      advance <= quant_lane_advance_ahead;
    end
  end

  assign enable_s25 = advance && quant_lane_valid_s25;
  assign enable_s26 = advance && quant_lane_valid_s26;

  // ----------------------------------------------------------------------------
  // Stage 26 registers
  // ----------------------------------------------------------------------------

  scn_out_fmt_e              fmt_s26;
  logic         [ Fp32W-1:0] value_s26;
  logic         [ShiftW-1:0] shift_s26;
  logic         [       7:0] exp_field_s26;
  logic                      saturate_s26;
  logic         [       1:0] mant_bits_s26;
  logic         [       7:0] max_code_s26;
  logic                      keep_s26;

  always_ff @(posedge clk) begin
    if (enable_s25) begin
      fmt_s26       <= quant_lane_fmt_s25;
      value_s26     <= quant_lane_value_s25;
      shift_s26     <= shift_s25;
      exp_field_s26 <= exp_field_s25;
      saturate_s26  <= saturate_s25;
      mant_bits_s26 <= mant_bits;
      max_code_s26  <= max_code;
      keep_s26      <= quant_lane_keep_s25;
    end
  end

  // ----------------------------------------------------------------------------
  // Round to nearest even
  // ----------------------------------------------------------------------------

  logic [  SigW-1:0] significand;
  logic [2*SigW-1:0] shifted;
  logic [ QuotW-1:0] quotient;
  logic              round_bit;
  logic              sticky_bit;
  logic [ QuotW-1:0] rounded;
  logic              is_nan;
  logic              sign;

  assign significand = {value_s26[30:23] != 8'd0, value_s26[22:0]};
  assign shifted     = {significand, {SigW{1'b0}}} >> shift_s26;
  assign quotient    = shifted[SigW+QuotW-1:SigW];
  assign round_bit   = shifted[SigW-1];
  assign sticky_bit  = |shifted[SigW-2:0];
  assign rounded     = quotient + QuotW'(round_bit && (sticky_bit || quotient[0]));
  assign is_nan      = value_s26[30:23] == 8'hFF && value_s26[22:0] != '0;
  assign sign        = value_s26[31];

  // ----------------------------------------------------------------------------
  // Encode
  // ----------------------------------------------------------------------------

  // Infinity needs no case of its own. It saturates on the INT8 path, and
  // the MX paths zero every code of a block that holds it.

  logic [10:0] magnitude;
  logic [ 6:0] magnitude_sat;
  logic [ 7:0] int_magnitude;
  logic [ 7:0] code_s26;

  assign magnitude     = ({3'd0, exp_field_s26} << mant_bits_s26) + 11'(rounded);
  assign magnitude_sat = (magnitude > 11'(max_code_s26)) ? max_code_s26[6:0] : magnitude[6:0];
  assign int_magnitude = (saturate_s26 || rounded > 9'd127) ? 8'd127 : rounded[7:0];

  always_comb begin
    unique case (fmt_s26)
      OUT_INT8: begin
        if (is_nan) begin
          code_s26 = 8'd0;
        end else if (sign) begin
          code_s26 = 8'(-int_magnitude);
        end else begin
          code_s26 = int_magnitude;
        end
      end
      OUT_MXFP4, OUT_NVFP4: begin
        code_s26 = {4'd0, sign, magnitude_sat[2:0]};
      end
      default: begin
        code_s26 = {sign, magnitude_sat};
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (enable_s26) begin
      quant_lane_code_s27 <= code_s26;
      quant_lane_fp32_s27 <= (is_nan && !keep_s26) ? CanonicalNan : value_s26;
    end
  end

endmodule
