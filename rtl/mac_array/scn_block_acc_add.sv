// ============================================================================
// scn_block_acc_add.sv
// Exact span add into FP32 with one rounding
// ============================================================================

module scn_block_acc_add #(
    parameter  int unsigned SIG_W  = 100,
    parameter  int unsigned TAG_W  = 2,
    parameter  int unsigned ID_W   = 3,
    parameter  int unsigned EXP_W  = 12,
    localparam int unsigned FrameW = SIG_W + 4
) (
    input logic clk,
    input logic rst_n,

    // Normalized span value, read with the accumulator in stage A
    input logic                    norm_add_valid_a,
    input logic        [ ID_W-1:0] norm_add_id_a,
    input logic                    norm_add_sign_a,
    input logic                    norm_add_zero_a,
    input logic        [SIG_W-1:0] norm_add_sig_a,
    input logic signed [EXP_W-1:0] norm_add_exp_a,
    input logic                    norm_add_nan_a,
    input logic                    norm_add_inf_a,
    input logic                    norm_add_inf_sign_a,
    input logic                    norm_add_tag_valid_a,
    input logic        [TAG_W-1:0] norm_add_tag_a,

    // Active accumulator of the PE named by norm_add_id_a
    input logic [31:0] pe_add_acc,

    // Result and tag, five cycles after stage A
    output logic             add_pe_acc_valid_r,
    output logic [ ID_W-1:0] add_pe_id_r,
    output logic [     31:0] add_pe_acc_r,
    output logic             add_pe_tag_valid_r,
    output logic [TAG_W-1:0] add_pe_tag_r
);

  // ----------------------------------------------------------------------------
  // Widths and constants
  // ----------------------------------------------------------------------------

  localparam int unsigned Chunks = 4;
  localparam int unsigned ChunkW = FrameW / Chunks;
  localparam int unsigned ShiftW = $clog2(FrameW + 1);
  localparam int unsigned FpSig = 24;
  localparam int signed Emin = -126;
  localparam int signed Emax = 127;
  localparam int signed Bias = 127;
  localparam int unsigned GuardW = 3;

  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic [FrameW-1:0] frame_t;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic inf_sign;
  } special_t;

  // ----------------------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------------------

  function automatic logic [ShiftW-1:0] frame_lzc(input frame_t value);
    logic [ShiftW-1:0] count;
    logic              found;
    count = ShiftW'(FrameW);
    found = 1'b0;
    for (int i = FrameW - 1; i >= 0; i--) begin
      if (value[i] && !found) begin
        count = ShiftW'(FrameW - 1 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // Right shift that ORs every bit shifted out into bit 0. The larger operand
  // keeps its guard bits at zero, so bit 0 acts as a sticky bit.
  function automatic frame_t shift_jam(input frame_t value, input logic [ShiftW-1:0] amount);
    frame_t shifted;
    frame_t lost_mask;
    logic   lost;
    if (amount >= ShiftW'(FrameW)) begin
      shifted = '0;
      lost    = |value;
    end else begin
      shifted   = value >> amount;
      lost_mask = ~({FrameW{1'b1}} << amount);
      lost      = |(value & lost_mask);
    end
    return {shifted[FrameW-1:1], shifted[0] | lost};
  endfunction

  function automatic logic [ShiftW-1:0] clamp_shift(input exp_t amount);
    if (amount <= 0) begin
      return '0;
    end else if (amount >= exp_t'(FrameW)) begin
      return ShiftW'(FrameW);
    end else begin
      return ShiftW'(amount);
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Valid and tag pipeline
  // ----------------------------------------------------------------------------

  logic [      5:1] span_valid_q;
  logic [      5:1] tag_valid_q;
  logic [TAG_W-1:0] tag_q        [1:5];
  logic [ ID_W-1:0] id_q         [1:5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_valid_q <= '0;
      tag_valid_q  <= '0;
    end else begin
      span_valid_q <= {span_valid_q[4:1], norm_add_valid_a};
      tag_valid_q  <= {tag_valid_q[4:1], norm_add_tag_valid_a};
    end
  end

  always_ff @(posedge clk) begin
    if (norm_add_tag_valid_a) begin
      tag_q[1] <= norm_add_tag_a;
    end
    if (norm_add_valid_a) begin
      id_q[1] <= norm_add_id_a;
    end
    for (int stage = 2; stage <= 5; stage++) begin
      if (tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
      if (span_valid_q[stage-1]) begin
        id_q[stage] <= id_q[stage-1];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage A: read the accumulator, order by exponent, align
  // ----------------------------------------------------------------------------

  // The frame holds a carry bit, the operand slot and three guard bits. The
  // operand whose leading position is higher is placed exactly, the other is
  // shifted right with a sticky bit. A subnormal or zero accumulator takes
  // position -126, so the frame never starts below the subnormal grid.
  logic            acc_sign_a;
  logic     [ 7:0] acc_biased_a;
  logic     [22:0] acc_frac_a;
  logic            acc_nan_a;
  logic            acc_inf_a;
  exp_t            acc_exp_a;
  frame_t          acc_frame_a;
  frame_t          span_frame_a;
  logic            span_big_a;
  special_t        special_a;

  assign acc_sign_a = pe_add_acc[31];
  assign acc_biased_a = pe_add_acc[30:23];
  assign acc_frac_a = pe_add_acc[22:0];
  assign acc_nan_a = (acc_biased_a == 8'hFF) && (acc_frac_a != '0);
  assign acc_inf_a = (acc_biased_a == 8'hFF) && (acc_frac_a == '0);
  assign acc_exp_a    = (acc_biased_a == 8'h00) ? exp_t'(Emin) :
      exp_t'({1'b0, acc_biased_a}) - exp_t'(Bias);
  assign acc_frame_a = {1'b0, (acc_biased_a != 8'h00), acc_frac_a, {(FrameW - FpSig - 1) {1'b0}}};
  assign span_frame_a = {1'b0, norm_add_sig_a, {GuardW{1'b0}}};
  assign span_big_a = !norm_add_zero_a && (norm_add_exp_a >= acc_exp_a);

  always_comb begin
    special_a.nan = norm_add_nan_a || acc_nan_a ||
        (norm_add_inf_a && acc_inf_a && (norm_add_inf_sign_a != acc_sign_a));
    special_a.infinite = norm_add_inf_a || acc_inf_a;
    special_a.inf_sign = acc_inf_a ? acc_sign_a : norm_add_inf_sign_a;
  end

  frame_t   big_b;
  frame_t   small_b;
  logic     subtract_b;
  logic     sign_b;
  exp_t     exp_b;
  special_t special_b;

  always_ff @(posedge clk) begin
    if (norm_add_valid_a) begin
      big_b <= span_big_a ? span_frame_a : acc_frame_a;
      small_b <= span_big_a ? shift_jam(
          acc_frame_a, clamp_shift(norm_add_exp_a - acc_exp_a)
      ) : shift_jam(
          span_frame_a, clamp_shift(acc_exp_a - norm_add_exp_a)
      );
      subtract_b <= norm_add_sign_a ^ acc_sign_a;
      sign_b <= span_big_a ? norm_add_sign_a : acc_sign_a;
      exp_b <= span_big_a ? norm_add_exp_a : acc_exp_a;
      special_b <= special_a;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage B: chunk sums with carry in zero and one
  // ----------------------------------------------------------------------------

  logic     [Chunks-1:0][ChunkW:0] sum0_c;
  logic     [Chunks-1:0][ChunkW:0] sum1_c;
  logic                            subtract_c;
  logic                            sign_c;
  exp_t                            exp_c;
  special_t                        special_c;

  always_ff @(posedge clk) begin
    if (span_valid_q[1]) begin
      frame_t operand;
      operand = subtract_b ? ~small_b : small_b;
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        sum0_c[chunk] <= {1'b0, big_b[chunk*ChunkW+:ChunkW]} +
                         {1'b0, operand[chunk*ChunkW+:ChunkW]};
        sum1_c[chunk] <= {1'b0, big_b[chunk*ChunkW+:ChunkW]} +
                         {1'b0, operand[chunk*ChunkW+:ChunkW]} + (ChunkW + 1)'(1);
      end
      subtract_c <= subtract_b;
      sign_c     <= sign_b;
      exp_c      <= exp_b;
      special_c  <= special_b;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage C: carry select, magnitude and normalization distance
  // ----------------------------------------------------------------------------

  // Chain one carries the subtraction's +1 and chain zero does not, so a
  // negative difference is the complement of chain zero. Stage logic sits
  // under the stage valid to keep idle PEs cheap in simulation.
  frame_t                magnitude_d;
  logic     [ShiftW-1:0] shift_d;
  exp_t                  exp_d;
  logic                  sign_d;
  logic                  zero_d;
  special_t              special_d;

  always_ff @(posedge clk) begin
    if (span_valid_q[2]) begin
      frame_t              with_one;
      frame_t              with_zero;
      frame_t              magnitude;
      logic                carry_one;
      logic                carry_zero;
      logic                negative;
      logic   [ShiftW-1:0] lz;
      exp_t                limit;
      carry_one  = subtract_c;
      carry_zero = 1'b0;
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        with_one[chunk*ChunkW+:ChunkW] = carry_one ? sum1_c[chunk][ChunkW-1:0] :
            sum0_c[chunk][ChunkW-1:0];
        with_zero[chunk*ChunkW+:ChunkW] = carry_zero ? sum1_c[chunk][ChunkW-1:0] :
            sum0_c[chunk][ChunkW-1:0];
        carry_one = carry_one ? sum1_c[chunk][ChunkW] : sum0_c[chunk][ChunkW];
        carry_zero = carry_zero ? sum1_c[chunk][ChunkW] : sum0_c[chunk][ChunkW];
      end
      negative = subtract_c && !carry_one;
      magnitude = negative ? ~with_zero : with_one;
      lz = frame_lzc(magnitude);
      limit = exp_c + exp_t'(1 - Emin);
      magnitude_d <= magnitude;
      shift_d     <= (exp_t'(lz) > limit) ? ShiftW'(limit) : lz;
      exp_d       <= exp_c;
      sign_d      <= sign_c ^ negative;
      zero_d      <= (magnitude == '0);
      special_d   <= special_c;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage D: normalize, round and sticky bits
  // ----------------------------------------------------------------------------

  logic     [FpSig-1:0] sig_e;
  logic                 round_e;
  logic                 sticky_e;
  exp_t                 exp_e;
  logic                 sign_e;
  logic                 zero_e;
  special_t             special_e;

  // The frame's top bit sits one position above the larger operand
  always_ff @(posedge clk) begin
    if (span_valid_q[3]) begin
      frame_t normalized;
      normalized = magnitude_d << shift_d;
      sig_e     <= normalized[FrameW-1-:FpSig];
      round_e   <= normalized[FrameW-1-FpSig];
      sticky_e  <= |normalized[FrameW-2-FpSig:0];
      exp_e     <= exp_d + exp_t'(1) - exp_t'(shift_d);
      sign_e    <= sign_d && !zero_d;
      zero_e    <= zero_d;
      special_e <= special_d;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage E: round to nearest even and pack
  // ----------------------------------------------------------------------------

  logic [31:0] result_r;

  always_ff @(posedge clk) begin
    if (span_valid_q[4]) begin
      logic           increment;
      logic [FpSig:0] rounded;
      logic           carry;
      logic           normal;
      logic           overflow;
      logic [    7:0] biased_field;
      increment = round_e && (sticky_e || sig_e[0]);
      rounded = {1'b0, sig_e} + (FpSig + 1)'(increment);
      carry = rounded[FpSig];
      normal = rounded[FpSig] || rounded[FpSig-1];
      overflow = carry ? (exp_e >= exp_t'(Emax)) : (exp_e > exp_t'(Emax));
      biased_field = !normal ? 8'h00 :
          carry ? 8'(exp_e + exp_t'(Bias + 1)) : 8'(exp_e + exp_t'(Bias));
      if (special_e.nan) begin
        result_r <= CanonicalNan;
      end else if (special_e.infinite) begin
        result_r <= {special_e.inf_sign, 8'hFF, 23'h0};
      end else if (zero_e) begin
        result_r <= {sign_e, 31'h0};
      end else if (overflow) begin
        result_r <= {sign_e, 8'hFF, 23'h0};
      end else begin
        result_r <= {sign_e, biased_field, carry ? 23'h0 : rounded[22:0]};
      end
    end
  end

  assign add_pe_acc_valid_r = span_valid_q[5];
  assign add_pe_id_r        = id_q[5];
  assign add_pe_acc_r       = result_r;
  assign add_pe_tag_valid_r = tag_valid_q[5];
  assign add_pe_tag_r       = tag_q[5];

endmodule
