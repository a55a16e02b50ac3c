// ============================================================================
// scn_vec_rsqrt.sv
// FP32 reciprocal square root in fixed point
// ============================================================================

module scn_vec_rsqrt
  import scn_vec_func_pkg::*;
  import scn_vec_table_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                rsqrt_enable,
    input  logic [VecFuncW-1:0] rsqrt_x_s0,
    output logic [VecFuncW-1:0] rsqrt_result_s10
);

  localparam logic [VecFuncW-1:0] CanonicalNan = 32'h7FC0_0000;
  localparam logic [30:0] Infinity = 31'h7F80_0000;

  localparam int unsigned SigW = 24;
  localparam int unsigned ExpW = 9;
  localparam int unsigned OffsetW = 17;
  localparam int unsigned AW = RSQRT_A_TABLE_W;
  localparam int unsigned BW = RSQRT_B_TABLE_W;
  localparam int unsigned SlopeW = 30;
  localparam int unsigned SquareW = 32;
  localparam int unsigned LowW = 42;
  localparam int unsigned ErrorW = 19;
  localparam int unsigned YW = 32;
  localparam int unsigned FieldW = 31;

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
      enable_q <= rsqrt_enable;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 1: unpack, normalize, seed table
  // ----------------------------------------------------------------------------

  logic     [     7:0] biased_s0;
  logic     [    22:0] fraction_s0;
  logic     [SigW-1:0] m_s0;
  logic     [ExpW-1:0] exponent_s0;
  logic     [     6:0] index_s0;
  special_t            special_s0;

  assign biased_s0 = rsqrt_x_s0[30:23];
  assign fraction_s0 = rsqrt_x_s0[22:0];

  // Negative inputs other than -0 are NaN, -Inf included
  assign special_s0.sign = rsqrt_x_s0[31];
  assign special_s0.infinite = biased_s0 == 8'd0 && fraction_s0 == '0;
  assign special_s0.nan = !special_s0.infinite &&
      (special_s0.sign || (biased_s0 == 8'hFF && fraction_s0 != '0));
  assign special_s0.zero = !special_s0.sign && biased_s0 == 8'hFF && fraction_s0 == '0;

  scn_vec_normalize #(
      .SIG_W(SigW),
      .EXP_W(ExpW)
  ) u_normalize (
      .normalize_biased     (biased_s0),
      .normalize_fraction   (fraction_s0),
      .normalize_significand(m_s0),
      .normalize_exponent   (exponent_s0)
  );
  assign index_s0 = {exponent_s0[0], m_s0[22:17]};

  special_t               special_s1;
  logic signed [ExpW-2:0] half_s1;
  logic                   parity_s1;
  logic        [SigW-1:0] m_s1;
  logic        [  AW-1:0] table_a_s1;
  logic        [  BW-1:0] table_b_s1;

  // The result exponent comes from floor(E / 2)
  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s1 <= special_s0;
      half_s1    <= exponent_s0[ExpW-1:1];
      parity_s1  <= exponent_s0[0];
      m_s1       <= m_s0;
      table_a_s1 <= RSQRT_A_TABLE[index_s0];
      table_b_s1 <= RSQRT_B_TABLE[index_s0];
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 2 and 3: seed y0 = A - B * v
  // ----------------------------------------------------------------------------

  // The offset from the segment centre is the low 17 bits less 2^16
  logic signed [OffsetW-1:0] offset_s1;

  assign offset_s1 = {~m_s1[16], m_s1[15:0]};

  special_t                 special_s2;
  logic signed [  ExpW-2:0] half_s2;
  logic                     parity_s2;
  logic        [  SigW-1:0] m_s2;
  logic        [    AW-1:0] table_a_s2;
  logic signed [SlopeW-1:0] slope_s2;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s2 <= special_s1;
      half_s2    <= half_s1;
      parity_s2  <= parity_s1;
      m_s2       <= m_s1;
      table_a_s2 <= table_a_s1;
      slope_s2   <= $signed({1'b0, table_b_s1}) * offset_s1;
    end
  end

  special_t               special_s3;
  logic signed [ExpW-2:0] half_s3;
  logic                   parity_s3;
  logic        [SigW-1:0] m_s3;
  logic        [  AW-1:0] seed_s3;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s3 <= special_s2;
      half_s3    <= half_s2;
      parity_s3  <= parity_s2;
      m_s3       <= m_s2;
      seed_s3    <= table_a_s2 - AW'(slope_s2 >>> 18);
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 4 and 5: S = y0^2 / 2^6
  // ----------------------------------------------------------------------------

  special_t               special_s4;
  logic signed [ExpW-2:0] half_s4;
  logic                   parity_s4;
  logic        [SigW-1:0] m_s4;
  logic        [  AW-1:0] seed_s4;
  logic        [    31:0] sq_ll_s4;
  logic        [    18:0] sq_lh_s4;
  logic        [     5:0] sq_hh_s4;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s4 <= special_s3;
      half_s4    <= half_s3;
      parity_s4  <= parity_s3;
      m_s4       <= m_s3;
      seed_s4    <= seed_s3;
      sq_ll_s4   <= seed_s3[15:0] * seed_s3[15:0];
      sq_lh_s4   <= seed_s3[15:0] * seed_s3[AW-1:16];
      sq_hh_s4   <= seed_s3[AW-1:16] * seed_s3[AW-1:16];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [37:0] square_full_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  assign square_full_s4 = 38'(sq_ll_s4) + 38'({sq_lh_s4, 17'd0}) + {sq_hh_s4, 32'd0};

  special_t                  special_s5;
  logic signed [   ExpW-2:0] half_s5;
  logic                      parity_s5;
  logic        [   SigW-1:0] m_s5;
  logic        [     AW-1:0] seed_s5;
  logic        [SquareW-1:0] square_s5;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s5 <= special_s4;
      half_s5    <= half_s4;
      parity_s5  <= parity_s4;
      m_s5       <= m_s4;
      seed_s5    <= seed_s4;
      square_s5  <= square_full_s4[37:6];
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 6 and 7: error e = 1 - m * y0^2
  // ----------------------------------------------------------------------------

  // m * S * 2^p lies within 2^41 of 2^55, so its low 42 bits, read as a
  // signed number, are that product less 2^55, and the bits above them are
  // not formed
  special_t               special_s6;
  logic signed [ExpW-2:0] half_s6;
  logic                   parity_s6;
  logic        [  AW-1:0] seed_s6;
  logic        [    31:0] pp_ll_s6;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    31:0] pp_lh_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    23:0] pp_hl_s6;
  logic        [     9:0] pp_hh_s6;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    23:0] pp_hh_full_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pp_hh_full_s5 = m_s5[SigW-1:16] * square_s5[31:16];

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s6 <= special_s5;
      half_s6    <= half_s5;
      parity_s6  <= parity_s5;
      seed_s6    <= seed_s5;
      pp_ll_s6   <= m_s5[15:0] * square_s5[15:0];
      pp_lh_s6   <= m_s5[15:0] * square_s5[31:16];
      pp_hl_s6   <= m_s5[SigW-1:16] * square_s5[15:0];
      pp_hh_s6   <= pp_hh_full_s5[9:0];
    end
  end

  logic [LowW-1:0] low_s6;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LowW-1:0] scaled_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  assign low_s6 = LowW'(pp_ll_s6) + {pp_lh_s6[25:0], 16'd0} + LowW'({pp_hl_s6, 16'd0}) + {pp_hh_s6, 32'd0};
  assign scaled_s6 = parity_s6 ? {low_s6[LowW-2:0], 1'b0} : low_s6;

  special_t                 special_s7;
  logic signed [  ExpW-2:0] half_s7;
  logic        [    AW-1:0] seed_s7;
  logic signed [ErrorW-1:0] error_s7;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s7 <= special_s6;
      half_s7    <= half_s6;
      seed_s7    <= seed_s6;
      error_s7   <= ~scaled_s6[LowW-1:23];
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 8 and 9: y = y0 + y0 * e / 2
  // ----------------------------------------------------------------------------

  special_t               special_s8;
  logic signed [ExpW-2:0] half_s8;
  logic        [  AW-1:0] seed_s8;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    31:0] pp_low_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [    18:0] pp_high_s8;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s8 <= special_s7;
      half_s8    <= half_s7;
      seed_s8    <= seed_s7;
      pp_low_s8  <= seed_s7[AW-1:3] * error_s7[15:0];
      pp_high_s8 <= $signed({1'b0, seed_s7[AW-1:3]}) * (error_s7 >>> 16);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [YW:0] y_full_s8;
  /* verilator lint_on UNUSEDSIGNAL */

  assign y_full_s8 = {seed_s8, 14'd0} + (YW + 1)'(pp_high_s8) + (YW + 1)'(pp_low_s8[31:16]);

  special_t               special_s9;
  logic signed [ExpW-2:0] half_s9;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  YW-1:0] y_s9;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (enable_q) begin
      special_s9 <= special_s8;
      half_s9    <= half_s8;
      y_s9       <= y_full_s8[YW:1];
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 10: round to nearest even, special results
  // ----------------------------------------------------------------------------

  // y lies in [2^31, 2^32), so the result exponent is 126 - floor(E / 2),
  // which is always normal
  logic [       7:0] biased_s9;
  logic [FieldW-1:0] rounded_s9;

  assign biased_s9  = 8'd126 - 8'($signed(half_s9));
  assign rounded_s9 = {biased_s9, y_s9[30:8]} + FieldW'(y_s9[7] && (y_s9[6:0] != '0 || y_s9[8]));

  always_ff @(posedge clk) begin
    if (enable_q) begin
      if (special_s9.nan) begin
        rsqrt_result_s10 <= CanonicalNan;
      end else if (special_s9.infinite) begin
        rsqrt_result_s10 <= {special_s9.sign, Infinity};
      end else if (special_s9.zero) begin
        rsqrt_result_s10 <= '0;
      end else begin
        rsqrt_result_s10 <= {1'b0, rounded_s9};
      end
    end
  end

endmodule
