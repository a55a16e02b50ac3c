// ============================================================================
// scn_quant_prescale.sv
// E4M3 half-block scales and element prescaling
// ============================================================================

module scn_quant_prescale
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
#(
    parameter int unsigned LANES = VecLanes
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        quant_prescale_advance_ahead,
    input  logic                        quant_prescale_nv_s0,
    input  logic [LANES-1:0][Fp32W-1:0] quant_prescale_value_s0,
    output logic [LANES-1:0][Fp32W-1:0] prescale_quant_product_s20,
    output logic                        prescale_quant_nv_s20,
    output logic [      1:0]            prescale_quant_zero_s20,
    output logic [      1:0][      7:0] prescale_quant_scale_s20
);

  localparam int unsigned HalfLanes = LANES / 2;
  localparam int unsigned TreeStages = 4;
  localparam int unsigned FmulStages = 7;
  localparam int unsigned ScaleStage = TreeStages + FmulStages + 1;
  localparam int unsigned RecipStage = ScaleStage + 1;
  localparam int unsigned Stages = RecipStage + FmulStages;
  localparam int unsigned MagW = Fp32W - 1;
  localparam logic [7:0] E4m3Nan = 8'h7F;
  localparam logic [7:0] E4m3Max = 8'h7E;

  if (HalfLanes != 16 || Stages != 20) begin : g_lane_check
    $error("scn_quant_prescale: built for two halves of 16 lanes and 20 stages");
  end

  // ----------------------------------------------------------------------------
  // Stage enable
  // ----------------------------------------------------------------------------

  // The enable comes a cycle early from the write-back and is registered
  // here, so its fanout to the stages and multipliers starts at a local flop
  logic prescale_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_enable <= 1'b0;
    end else begin
      prescale_enable <= quant_prescale_advance_ahead;
    end
  end

  // ----------------------------------------------------------------------------
  // Delay lines
  // ----------------------------------------------------------------------------

  // The elements wait for their reciprocal in RAM. Rows of other formats
  // take their values from the row delay of the quantizer, which holds the
  // same values for all 20 stages.
  logic [LANES-1:0][Fp32W-1:0] value_recip;
  logic [ Stages:1]            nv_q;
  logic [ Stages:1][      1:0] special_q;

  logic [      1:0]            special_s0;

  always_comb begin
    special_s0 = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (quant_prescale_value_s0[lane][30:23] == 8'hFF) begin
        special_s0[lane/HalfLanes] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prescale_enable) begin
      nv_q[1]      <= quant_prescale_nv_s0;
      special_q[1] <= special_s0;
      for (int stage = 2; stage <= Stages; stage++) begin
        nv_q[stage]      <= nv_q[stage-1];
        special_q[stage] <= special_q[stage-1];
      end
    end
  end

  scn_quant_delay #(
      .WIDTH(LANES * Fp32W),
      .DEPTH(RecipStage)
  ) u_value_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .quant_delay_enable (prescale_enable),
      .quant_delay_data_s0(quant_prescale_value_s0),
      .delay_quant_data_sn(value_recip)
  );

  // ----------------------------------------------------------------------------
  // Stages 1 to 4: magnitude maximum per half
  // ----------------------------------------------------------------------------

  // Only finite lanes matter, because a NaN or infinity sets the half's
  // scale to NaN. Magnitudes of finite values order like their bits.
  function automatic logic [MagW-1:0] larger(input logic [MagW-1:0] first,
                                             input logic [MagW-1:0] second);
    return (second > first) ? second : first;
  endfunction

  logic [LANES/2-1:0][MagW-1:0] max_s1;
  logic [LANES/4-1:0][MagW-1:0] max_s2;
  logic [LANES/8-1:0][MagW-1:0] max_s3;
  logic [        1:0][MagW-1:0] max_s4;

  always_ff @(posedge clk) begin
    if (prescale_enable) begin
      for (int node = 0; node < LANES / 2; node++) begin
        max_s1[node] <= larger(quant_prescale_value_s0[2*node][MagW-1:0],
                               quant_prescale_value_s0[2*node+1][MagW-1:0]);
      end
      for (int node = 0; node < LANES / 4; node++) begin
        max_s2[node] <= larger(max_s1[2*node], max_s1[2*node+1]);
      end
      for (int node = 0; node < LANES / 8; node++) begin
        max_s3[node] <= larger(max_s2[2*node], max_s2[2*node+1]);
      end
      for (int node = 0; node < 2; node++) begin
        max_s4[node] <= larger(max_s3[2*node], max_s3[2*node+1]);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 5 to 11: f = amax * QUANT_INV_SIX
  // ----------------------------------------------------------------------------

  logic [1:0][Fp32W-1:0] scale_f32_s11;

  for (genvar half = 0; half < 2; half++) begin : g_half
    scn_vec_fmul u_scale_mul (
        .clk           (clk),
        .rst_n         (rst_n),
        .fmul_enable   (prescale_enable),
        .fmul_a_s0     ({1'b0, max_s4[half]}),
        .fmul_b_s0     (QUANT_INV_SIX),
        .fmul_result_s7(scale_f32_s11[half])
    );
  end

  // ----------------------------------------------------------------------------
  // Stage 12: round f to E4M3
  // ----------------------------------------------------------------------------

  // Normal codes keep four significant bits. Below 2^-6 the step is 2^-9,
  // so the shift grows with the distance below. The code is then the
  // exponent field above the subnormal range plus the rounded quotient,
  // which carries into the exponent field by itself.
  function automatic logic [7:0] round_e4m3(input logic [MagW-1:0] value);
    logic signed [ 9:0] exponent;
    logic signed [ 9:0] shift_full;
    logic        [ 4:0] shift;
    logic        [23:0] significand;
    logic        [28:0] shifted;
    logic        [ 4:0] quotient;
    logic               round_bit;
    logic               sticky_bit;
    logic        [ 9:0] code;
    exponent    = $signed({2'b00, value[30:23]}) - 10'sd127;
    significand = {value[30:23] != 8'd0, value[22:0]};
    if (exponent >= -10'sd6) begin
      shift_full = 10'sd20;
    end else begin
      shift_full = 10'sd14 - exponent;
    end
    shift      = (shift_full > 10'sd25) ? 5'd25 : shift_full[4:0];
    shifted    = {1'b0, significand, 4'd0} >> (shift - 5'd20);
    quotient   = shifted[28:24];
    round_bit  = shifted[23];
    sticky_bit = |shifted[22:0];
    quotient   = quotient + 5'(round_bit && (sticky_bit || quotient[0]));
    if (exponent >= -10'sd6) begin
      code = 10'((exponent + 10'sd6) <<< 3) + 10'(quotient);
    end else begin
      code = 10'(quotient);
    end
    if (exponent > 10'sd8 || code > 10'(E4m3Max)) begin
      code = 10'(E4m3Max);
    end
    return code[7:0];
  endfunction

  logic [1:0][7:0] code_s12;

  always_ff @(posedge clk) begin
    if (prescale_enable) begin
      for (int half = 0; half < 2; half++) begin
        code_s12[half] <= round_e4m3(scale_f32_s11[half][MagW-1:0]);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 13: reciprocal of the scale
  // ----------------------------------------------------------------------------

  logic [1:0][Fp32W-1:0] recip_s13;
  logic [1:0][      7:0] code_s13;

  always_ff @(posedge clk) begin
    if (prescale_enable) begin
      for (int half = 0; half < 2; half++) begin
        recip_s13[half] <= E4M3_RECIP_TABLE[code_s12[half][6:0]];
        code_s13[half]  <= code_s12[half];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 14 to 20: element times reciprocal
  // ----------------------------------------------------------------------------

  logic [Stages:RecipStage+1][1:0][7:0] code_q;

  // The last stage turns the code of a half with a NaN or infinity into the
  // NaN scale
  always_ff @(posedge clk) begin
    if (prescale_enable) begin
      code_q[RecipStage+1] <= code_s13;
      for (int stage = RecipStage + 2; stage < Stages; stage++) begin
        code_q[stage] <= code_q[stage-1];
      end
      for (int half = 0; half < 2; half++) begin
        code_q[Stages][half] <= special_q[Stages-1][half] ? E4m3Nan : code_q[Stages-1][half];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    scn_vec_fmul u_element_mul (
        .clk           (clk),
        .rst_n         (rst_n),
        .fmul_enable   (prescale_enable),
        .fmul_a_s0     (value_recip[lane]),
        .fmul_b_s0     (recip_s13[lane/HalfLanes]),
        .fmul_result_s7(prescale_quant_product_s20[lane])
    );
  end

  // ----------------------------------------------------------------------------
  // Output
  // ----------------------------------------------------------------------------

  // Every output leaves from a flop. The quantizer chooses between product
  // and row delay, and a half with a NaN or infinity leaves as +0.0.
  assign prescale_quant_nv_s20    = nv_q[Stages];
  assign prescale_quant_zero_s20  = special_q[Stages];
  assign prescale_quant_scale_s20 = code_q[Stages];

endmodule
