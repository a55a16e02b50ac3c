// ============================================================================
// scn_vec_mx_convert.sv
// One MX element to FP32
// ============================================================================

module scn_vec_mx_convert
  import scn_pkg::*;
(
    input  logic [      3:0] job_conv_fmt,
    input  logic [      7:0] job_conv_code,
    input  logic [      7:0] job_conv_scale,
    output logic [Fp32W-1:0] conv_job_value
);

  localparam logic [3:0] InMxfp8E4 = 4'd2;
  localparam logic [3:0] InMxfp8E5 = 4'd3;
  localparam logic [Fp32W-1:0] CanonicalNan = 32'h7FC0_0000;

  // RNE_f32(element * 2^(scale - 127)). Element significands have at most
  // four bits, so only a subnormal result needs rounding.
  logic               sign;
  logic        [ 3:0] significand;
  logic signed [10:0] element_exp;
  logic signed [10:0] lsb_exp;
  logic               nan;
  logic               infinite;
  logic        [ 1:0] lead;
  logic signed [10:0] top_exp;
  logic signed [10:0] shift;
  logic        [ 7:0] aligned;
  logic        [ 4:0] kept;
  logic        [22:0] fraction;

  // Element fields
  always_comb begin
    nan      = job_conv_scale == 8'hFF;
    infinite = 1'b0;
    unique case (job_conv_fmt)
      InMxfp8E4: begin
        sign = job_conv_code[7];
        nan = nan || job_conv_code[6:0] == 7'h7F;
        significand = (job_conv_code[6:3] == 4'd0) ? {1'b0, job_conv_code[2:0]}
                                                   : {1'b1, job_conv_code[2:0]};
        element_exp = ((job_conv_code[6:3] == 4'd0) ? 11'sd1 :
                       $signed({7'd0, job_conv_code[6:3]})) - 11'sd10;
      end
      InMxfp8E5: begin
        sign = job_conv_code[7];
        nan = nan || (job_conv_code[6:2] == 5'h1F && job_conv_code[1:0] != 2'd0);
        infinite = job_conv_code[6:2] == 5'h1F && job_conv_code[1:0] == 2'd0;
        significand = (job_conv_code[6:2] == 5'd0) ? {2'b00, job_conv_code[1:0]}
                                                   : {2'b01, job_conv_code[1:0]};
        element_exp = ((job_conv_code[6:2] == 5'd0) ? 11'sd1 :
                       $signed({6'd0, job_conv_code[6:2]})) - 11'sd17;
      end
      default: begin
        sign = job_conv_code[3];
        significand = {1'b0, job_conv_code[2:1] != 2'd0, job_conv_code[0], 1'b0};
        element_exp = ((job_conv_code[2:1] == 2'd0) ? 11'sd1 :
                       $signed({9'd0, job_conv_code[2:1]})) - 11'sd3;
      end
    endcase
  end

  // Scaled exponent and leading one
  always_comb begin
    lsb_exp = element_exp + $signed({3'd0, job_conv_scale}) - 11'sd127;
    lead    = 2'd0;
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      if (significand[bit_index]) begin
        lead = 2'(bit_index);
      end
    end
    top_exp  = lsb_exp + 11'(lead);
    fraction = 23'({significand, 19'd0} << (3'd4 - 3'(lead)));
  end

  // Result
  always_comb begin
    shift   = -11'sd149 - lsb_exp;
    aligned = '0;
    kept    = '0;
    if (nan) begin
      conv_job_value = CanonicalNan;
    end else if (infinite || (significand != '0 && top_exp > 11'sd127)) begin
      conv_job_value = {sign, 8'hFF, 23'd0};
    end else if (significand == '0) begin
      conv_job_value = {sign, 31'd0};
    end else if (top_exp >= -11'sd126) begin
      conv_job_value = {sign, 8'(top_exp + 11'sd127), fraction};
    end else if (shift <= 11'sd0) begin
      conv_job_value = {sign, 31'(significand) << (-shift)};
    end else begin
      // Subnormal: the significand in units of 2^-149, rounded to even
      aligned = {significand, 4'd0} >> ((shift > 11'sd8) ? 4'd8 : 4'(shift));
      kept = {1'b0, aligned[7:4]} + 5'(aligned[3] && (aligned[2:0] != '0 || aligned[4]));
      conv_job_value = {sign, 26'd0, kept};
    end
  end

endmodule
