// ============================================================================
// scn_vec_recip.sv
// FP32 reciprocal in fixed point
// ============================================================================

module scn_vec_recip
  import scn_vec_func_pkg::*;
  import scn_vec_table_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                recip_enable,
    input  logic [VecFuncW-1:0] recip_x_s0,
    output logic [VecFuncW-1:0] recip_result_s9
);

  localparam logic [VecFuncW-1:0] CanonicalNan = 32'h7FC0_0000;
  localparam logic [30:0] Infinity = 31'h7F80_0000;

  localparam int unsigned SigW = 24;
  localparam int unsigned ExpW = 9;
  localparam int unsigned OffsetW = 16;
  localparam int unsigned AW = RECIP_A_TABLE_W;
  localparam int unsigned BW = RECIP_B_TABLE_W;
  localparam int unsigned SlopeW = 29;
  localparam int unsigned LowW = 29;
  localparam int unsigned ErrorW = 18;
  localparam int unsigned YW = 32;
  localparam int unsigned FieldW = 31;
  localparam int unsigned BiasedW = 10;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
    logic sign;
  } special_t;

  // The enable comes a cycle ahead of the data it moves
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= recip_enable;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 1: unpack, normalize, seed table
  // ----------------------------------------------------------------------------

  logic     [     7:0] biased_s0;
  logic     [    22:0] fraction_s0;
  logic     [SigW-1:0] m_s0;
  logic     [ExpW-1:0] exponent_s0;
  special_t            special_s0;

  assign biased_s0 = recip_x_s0[30:23];
  assign fraction_s0 = recip_x_s0[22:0];

  assign special_s0.nan = biased_s0 == 8'hFF && fraction_s0 != '0;
  assign special_s0.infinite = biased_s0 == 8'd0 && fraction_s0 == '0;
  assign special_s0.zero = biased_s0 == 8'hFF && fraction_s0 == '0;
  assign special_s0.sign = recip_x_s0[31];

  scn_vec_normalize #(
      .SIG_W(SigW),
      .EXP_W(ExpW)
  ) u_normalize (
      .normalize_biased     (biased_s0),
      .normalize_fraction   (fraction_s0),
      .normalize_significand(m_s0),
      .normalize_exponent   (exponent_s0)
  );

  special_t            special_s1;
  logic     [ExpW-1:0] exponent_s1;
  logic     [SigW-1:0] m_s1;
  logic     [  AW-1:0] table_a_s1;
  logic     [  BW-1:0] table_b_s1;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s1  <= special_s0;
      exponent_s1 <= exponent_s0;
      m_s1        <= m_s0;
      table_a_s1  <= RECIP_A_TABLE[m_s0[22:16]];
      table_b_s1  <= RECIP_B_TABLE[m_s0[22:16]];
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 2 and 3: seed y0 = A - B * v
  // ----------------------------------------------------------------------------

  // The offset from the segment centre is the low 16 bits less 2^15
  logic signed [OffsetW-1:0] offset_s1;

  assign offset_s1 = {~m_s1[15], m_s1[14:0]};

  special_t                 special_s2;
  logic        [  ExpW-1:0] exponent_s2;
  logic        [  SigW-1:0] m_s2;
  logic        [    AW-1:0] table_a_s2;
  logic signed [SlopeW-1:0] slope_s2;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s2  <= special_s1;
      exponent_s2 <= exponent_s1;
      m_s2        <= m_s1;
      table_a_s2  <= table_a_s1;
      slope_s2    <= $signed({1'b0, table_b_s1}) * offset_s1;
    end
  end

  special_t            special_s3;
  logic     [ExpW-1:0] exponent_s3;
  logic     [SigW-1:0] m_s3;
  logic     [  AW-1:0] seed_s3;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s3  <= special_s2;
      exponent_s3 <= exponent_s2;
      m_s3        <= m_s2;
      seed_s3     <= table_a_s2 - AW'(slope_s2 >>> 16);
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 4 and 5: error e = 1 - m * y0
  // ----------------------------------------------------------------------------

  // m * y0 lies within 2^28 of 2^43, so its low 29 bits, read as a signed
  // number, are m * y0 - 2^43, and the partial products above them are not
  // formed
  special_t            special_s4;
  logic     [ExpW-1:0] exponent_s4;
  logic     [  AW-1:0] seed_s4;
  logic     [LowW-1:0] pp_ll_s4;
  logic     [    12:0] pp_lh_s4;
  logic     [    12:0] pp_hl_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [    31:0] pp_ll_full_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [    19:0] pp_lh_full_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [    23:0] pp_hl_full_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pp_ll_full_s3 = m_s3[15:0] * seed_s3[15:0];
  assign pp_lh_full_s3 = m_s3[15:0] * seed_s3[AW-1:16];
  assign pp_hl_full_s3 = m_s3[SigW-1:16] * seed_s3[15:0];

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s4  <= special_s3;
      exponent_s4 <= exponent_s3;
      seed_s4     <= seed_s3;
      pp_ll_s4    <= pp_ll_full_s3[LowW-1:0];
      pp_lh_s4    <= pp_lh_full_s3[12:0];
      pp_hl_s4    <= pp_hl_full_s3[12:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [LowW-1:0] low_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  assign low_s4 = pp_ll_s4 + {pp_lh_s4, 16'd0} + {pp_hl_s4, 16'd0};

  special_t                 special_s5;
  logic        [  ExpW-1:0] exponent_s5;
  logic        [    AW-1:0] seed_s5;
  logic signed [ErrorW-1:0] error_s5;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s5  <= special_s4;
      exponent_s5 <= exponent_s4;
      seed_s5     <= seed_s4;
      error_s5    <= ~low_s4[LowW-1:11];
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 6 and 7: y = y0 + y0 * e
  // ----------------------------------------------------------------------------

  special_t               special_s6;
  logic        [ExpW-1:0] exponent_s6;
  logic        [  AW-1:0] seed_s6;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    31:0] pp_low_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [    17:0] pp_high_s6;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s6  <= special_s5;
      exponent_s6 <= exponent_s5;
      seed_s6     <= seed_s5;
      pp_low_s6   <= seed_s5[AW-1:4] * error_s5[15:0];
      pp_high_s6  <= $signed({1'b0, seed_s5[AW-1:4]}) * (error_s5 >>> 16);
    end
  end

  special_t            special_s7;
  logic     [ExpW-1:0] exponent_s7;
  logic     [  YW-1:0] y_s7;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s7  <= special_s6;
      exponent_s7 <= exponent_s6;
      y_s7        <= {seed_s6, 12'd0} + YW'(pp_high_s6) + YW'(pp_low_s6[31:16]);
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 8: exponent, alignment and sticky bit of the rounding
  // ----------------------------------------------------------------------------

  // y lies in [2^31, 2^32), so the result exponent is 126 - E, and only
  // E of 126 and 127 give subnormal results
  logic signed [BiasedW-1:0] biased_s7;
  logic        [        1:0] subnormal_shift_s7;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     YW-1:0] aligned_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      lost_s7;

  assign biased_s7 = BiasedW'(126) - BiasedW'($signed(exponent_s7));
  assign subnormal_shift_s7 = (biased_s7 == BiasedW'(0)) ? 2'd1 :
      (biased_s7 == -BiasedW'(1)) ? 2'd2 : 2'd0;
  assign aligned_s7 = y_s7 >> subnormal_shift_s7;
  assign lost_s7 = (subnormal_shift_s7 == 2'd1 && y_s7[0]) ||
      (subnormal_shift_s7 == 2'd2 && y_s7[1:0] != 2'd0);

  special_t              special_s8;
  logic                  overflow_s8;
  logic     [FieldW-1:0] field_s8;
  logic                  round_s8;
  logic                  sticky_s8;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s8  <= special_s7;
      overflow_s8 <= biased_s7 >= BiasedW'(255);
      field_s8    <= {(subnormal_shift_s7 != 2'd0) ? 8'd0 : biased_s7[7:0], aligned_s7[30:8]};
      round_s8    <= aligned_s7[7];
      sticky_s8   <= aligned_s7[6:0] != '0 || lost_s7;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 9: round to nearest even, special results
  // ----------------------------------------------------------------------------

  logic [FieldW-1:0] rounded_s8;

  assign rounded_s8 = field_s8 + FieldW'(round_s8 && (sticky_s8 || field_s8[0]));

  always_ff @(posedge clk) begin
    if (enable_q) begin
      if (special_s8.nan) begin
        recip_result_s9 <= CanonicalNan;
      end else if (special_s8.infinite || overflow_s8) begin
        recip_result_s9 <= {special_s8.sign, Infinity};
      end else if (special_s8.zero) begin
        recip_result_s9 <= {special_s8.sign, 31'd0};
      end else begin
        recip_result_s9 <= {special_s8.sign, rounded_s8};
      end
    end
  end

endmodule
