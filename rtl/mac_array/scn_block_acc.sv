// ============================================================================
// scn_block_acc.sv
// Exact span sums and block-scaled FP32 accumulation
// ============================================================================

module scn_block_acc
  import scn_pkg::*;
  import scn_mac_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operands registered by the PE. The B lane's span fields repeat the A
    // lane's and are only checked.
    input scn_a_lane_t pe_bacc_a_p1,
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_b_lane_t pe_bacc_b_p1,
    /* verilator lint_on UNUSEDSIGNAL */

    // Active accumulator of the PE
    input logic [31:0] pe_bacc_acc,

    // Closed span and boundary to the shared span path
    output logic      bacc_path_span_valid,
    output scn_span_t bacc_path_span,
    output logic      bacc_path_tag_valid,

    // Accumulator update and exchange from the shared span path
    input logic        path_bacc_acc_valid,
    input logic [31:0] path_bacc_acc,
    input logic        path_bacc_exchange,

    // Accumulator update
    output logic        bacc_pe_acc_valid,
    output logic [31:0] bacc_pe_acc,

    // Exchange, behind the last update of the ending block
    output logic        bacc_pe_exchange,
    output logic        bacc_pe_restore,
    output logic [31:0] bacc_pe_final
);

  // ----------------------------------------------------------------------------
  // Widths and constants
  // ----------------------------------------------------------------------------

  localparam int unsigned BeatW = 32;
  localparam int unsigned CountW = 6;
  localparam int unsigned E2m1Pairs = 4;
  localparam int unsigned TermW = 32;
  localparam int unsigned TokW = 14;
  localparam int unsigned ScaledW = TokW + 4;
  localparam int unsigned Digits = 4;
  localparam int unsigned DigitBits = 13;
  localparam int unsigned Fp8Delay = 4;
  localparam int unsigned TagDelay = 6;

  // Beats per span, or per half span in the E4M3-scaled mode
  localparam logic [CountW-1:0] E2m1SpanBeats = 6'd8;
  localparam logic [CountW-1:0] HalfBeats = 6'd4;
  localparam logic [CountW-1:0] Fp8SpanBeats = 6'd32;

  // LSB exponents: E2M1 sums in units of 2^-2, E4M3 elements 2^-9, E5M2
  // elements 2^-16, and the E8M0 bias counted twice
  localparam int signed E2m1Lsb = -2;
  localparam int signed E4m3Lsb = -9;
  localparam int signed E5m2Lsb = -16;
  localparam int signed E8m0Bias2 = 254;

  // The combined B scale of the E4M3 mode is sig * 2^(exp - 310), and a half
  // carries the A scale's 2^-10 and the E2M1 units, so the span LSB is the
  // tensor part of exp less 320.
  localparam int signed HalfLsbOffset = -320;

  localparam logic [7:0] E8m0Nan = 8'hFF;
  localparam logic [10:0] ScaleExpInf = 11'h7FF;

  typedef enum logic [1:0] {
    KIND_INT8 = 2'd0,
    KIND_E2M1 = 2'd1,
    KIND_HALF = 2'd2,
    KIND_FP8  = 2'd3
  } kind_e;

  typedef logic signed [SpanExpW-1:0] exp_t;

  typedef struct packed {
    logic           sign;
    logic [3:0]     sig;
    logic [4:0]     shift;
    logic           zero;
    logic infinite;
    logic           nan;
  } fp8_elem_t;

  typedef struct packed {
    logic              first;
    logic              last;
    logic signed [9:0] value;
    logic [5:0]        shift;
  } fp8_term_t;

  // ----------------------------------------------------------------------------
  // Element decode
  // ----------------------------------------------------------------------------

  // An E2M1 code is a 2-bit integer significand shifted left by the exponent
  // less one, in units of 2^-1. A product is then a 4-bit integer shifted by
  // the sum of both exponents.
  function automatic logic signed [9:0] e2m1_product(input logic [3:0] a_code,
                                                     input logic [3:0] b_code);
    logic [1:0] a_sig;
    logic [1:0] b_sig;
    logic [1:0] a_shift;
    logic [1:0] b_shift;
    logic [3:0] sig_product;
    logic [8:0] magnitude;
    a_sig       = {a_code[2:1] != 2'b00, a_code[0]};
    b_sig       = {b_code[2:1] != 2'b00, b_code[0]};
    a_shift     = (a_code[2:1] == 2'b00) ? 2'd0 : a_code[2:1] - 2'd1;
    b_shift     = (b_code[2:1] == 2'b00) ? 2'd0 : b_code[2:1] - 2'd1;
    sig_product = a_sig * b_sig;
    magnitude   = 9'(sig_product) << (3'(a_shift) + 3'(b_shift));
    return (a_code[3] ^ b_code[3]) ? -10'(magnitude) : 10'(magnitude);
  endfunction

  // FP8 elements as an integer significand shifted by the exponent less one
  function automatic fp8_elem_t fp8_decode(input logic [7:0] code, input scn_elem_fmt_e fmt);
    fp8_elem_t elem;
    logic [4:0] exponent;
    logic [2:0] mantissa;
    elem.sign = code[7];
    if (fmt == ELEM_E5M2) begin
      exponent = code[6:2];
      mantissa = {1'b0, code[1:0]};
      elem.sig = {1'b0, exponent != 5'd0, code[1:0]};
      elem.nan = (exponent == 5'h1F) && (code[1:0] != 2'd0);
      elem.infinite = (exponent == 5'h1F) && (code[1:0] == 2'd0);
    end else begin
      exponent = {1'b0, code[6:3]};
      mantissa = code[2:0];
      elem.sig = {exponent != 5'd0, code[2:0]};
      elem.nan = (code[6:0] == 7'h7F);
      elem.infinite = 1'b0;
    end
    elem.shift = (exponent == 5'd0) ? 5'd0 : exponent - 5'd1;
    elem.zero  = (exponent == 5'd0) && (mantissa == 3'd0);
    return elem;
  endfunction

  function automatic int fp8_lsb(input scn_elem_fmt_e fmt);
    return (fmt == ELEM_E5M2) ? E5m2Lsb : E4m3Lsb;
  endfunction

  // E4M3 scale exponent, subnormals at exponent one
  function automatic logic [3:0] e4m3_exp(input logic [6:3] code);
    return (code[6:3] == 4'd0) ? 4'd1 : code[6:3];
  endfunction

  // ----------------------------------------------------------------------------
  // Multiply stage
  // ----------------------------------------------------------------------------

  logic  beat_valid_p1;
  kind_e beat_kind_p1;
  logic  beat_unit_start_p1;

  assign beat_valid_p1 = pe_bacc_a_p1.valid && pe_bacc_b_p1.valid;

  always_comb begin
    if (pe_bacc_a_p1.fmt == ELEM_INT8) begin
      beat_kind_p1 = KIND_INT8;
    end else if (pe_bacc_a_p1.fmt != ELEM_E2M1) begin
      beat_kind_p1 = KIND_FP8;
    end else if (pe_bacc_a_p1.scale_mode == SCALE_E4M3_16) begin
      beat_kind_p1 = KIND_HALF;
    end else begin
      beat_kind_p1 = KIND_E2M1;
    end
  end

  assign beat_unit_start_p1 = beat_valid_p1 &&
      ((beat_kind_p1 == KIND_HALF) ? pe_bacc_a_p1.half_start : pe_bacc_a_p1.span_start);

  logic                    beat_valid_p2;
  logic                    beat_boundary_p2;
  logic                    beat_restore_p2;
  logic                    beat_unit_start_p2;
  logic                    beat_span_start_p2;
  kind_e                   beat_kind_p2;
  logic signed [BeatW-1:0] beat_value_p2;
  logic signed [      9:0] fp8_value_p2;
  logic        [      5:0] fp8_shift_p2;
  logic                    fp8_nan_p2;
  logic                    fp8_pos_inf_p2;
  logic                    fp8_neg_inf_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_p2      <= 1'b0;
      beat_boundary_p2   <= 1'b0;
      beat_restore_p2    <= 1'b0;
      beat_unit_start_p2 <= 1'b0;
      beat_span_start_p2 <= 1'b0;
    end else begin
      beat_valid_p2      <= beat_valid_p1;
      beat_boundary_p2   <= pe_bacc_a_p1.boundary;
      beat_restore_p2    <= pe_bacc_a_p1.boundary && pe_bacc_a_p1.restore;
      beat_unit_start_p2 <= beat_unit_start_p1;
      beat_span_start_p2 <= beat_valid_p1 && pe_bacc_a_p1.span_start;
    end
  end

  // Only the product of the beat's own format is formed
  always_ff @(posedge clk) begin
    if (beat_valid_p1) begin
      beat_kind_p2 <= beat_kind_p1;
      unique case (beat_kind_p1)
        KIND_INT8: begin
          beat_value_p2 <= BeatW'($signed(pe_bacc_a_p1.data[7:0])) *
              BeatW'($signed(pe_bacc_b_p1.data[7:0]));
        end
        KIND_FP8: begin
          fp8_elem_t       a_elem;
          fp8_elem_t       b_elem;
          logic      [7:0] magnitude;
          logic            nan;
          a_elem = fp8_decode(pe_bacc_a_p1.data[7:0], pe_bacc_a_p1.fmt);
          b_elem = fp8_decode(pe_bacc_b_p1.data[7:0], pe_bacc_b_p1.fmt);
          magnitude = a_elem.sig * b_elem.sig;
          nan            = a_elem.nan || b_elem.nan || (a_elem.infinite && b_elem.zero) ||
                           (b_elem.infinite && a_elem.zero);
          fp8_value_p2 <= (a_elem.sign ^ b_elem.sign) ? -10'(magnitude) : 10'(magnitude);
          fp8_shift_p2 <= 6'(a_elem.shift) + 6'(b_elem.shift);
          fp8_nan_p2 <= nan;
          fp8_pos_inf_p2 <= !nan && (a_elem.infinite || b_elem.infinite) && !(a_elem.sign ^ b_elem.sign);
          fp8_neg_inf_p2 <= !nan && (a_elem.infinite || b_elem.infinite) && (a_elem.sign ^ b_elem.sign);
        end
        default: begin
          logic signed [BeatW-1:0] e2m1_sum;
          e2m1_sum = '0;
          for (int pair = 0; pair < E2m1Pairs; pair++) begin
            e2m1_sum = e2m1_sum +
                BeatW'(e2m1_product(pe_bacc_a_p1.data[4*pair+:4], pe_bacc_b_p1.data[4*pair+:4]));
          end
          beat_value_p2 <= e2m1_sum;
        end
      endcase
    end
  end

  // Scales of the span or half span, from its first beat
  logic          [ 7:0] scale_a_q;
  logic          [ 7:0] scale_b_q;
  logic          [51:0] scale_b_sig_q;
  logic          [10:0] scale_b_exp_q;
  logic                 scale_b_sign_q;
  logic                 scale_b_nan_q;
  scn_elem_fmt_e        fmt_a_q;
  scn_elem_fmt_e        fmt_b_q;

  always_ff @(posedge clk) begin
    if (beat_unit_start_p1) begin
      scale_a_q      <= pe_bacc_a_p1.scale;
      scale_b_q      <= pe_bacc_b_p1.scale;
      scale_b_sig_q  <= pe_bacc_b_p1.scale_sig;
      scale_b_exp_q  <= pe_bacc_b_p1.scale_exp;
      scale_b_sign_q <= pe_bacc_b_p1.scale_sign;
      scale_b_nan_q  <= pe_bacc_b_p1.scale_nan;
      fmt_a_q        <= pe_bacc_a_p1.fmt;
      fmt_b_q        <= pe_bacc_b_p1.fmt;
    end
  end

  // ----------------------------------------------------------------------------
  // Span stage
  // ----------------------------------------------------------------------------

  // INT8 blocks never close a span. Their sum runs from boundary to boundary,
  // wraps at 32 bits and is added to the accumulator by the ending boundary.
  // E2M1 beats are summed here per span or half span, and FP8 products go to
  // the wide term sum.
  logic                     int_mode_q;
  logic        [CountW-1:0] unit_count_q;
  logic                     half_second_q;
  logic signed [ BeatW-1:0] span_sum_q;
  logic                     span_nan_q;
  logic                     fp8_nan_q;
  logic                     fp8_pos_inf_q;
  logic                     fp8_neg_inf_q;

  logic                     beat_int_p2;
  logic                     unit_fresh_p2;
  logic signed [ BeatW-1:0] span_sum_p2;
  logic        [CountW-1:0] unit_count_p2;
  logic        [CountW-1:0] unit_beats_p2;
  logic                     unit_close_p2;
  logic                     half_second_p2;

  assign beat_int_p2 = (beat_kind_p2 == KIND_INT8);
  assign unit_fresh_p2 = beat_boundary_p2 || (beat_unit_start_p2 && !beat_int_p2);
  assign span_sum_p2 = (unit_fresh_p2 ? '0 : span_sum_q) + beat_value_p2;
  assign unit_count_p2 = (unit_fresh_p2 ? '0 : unit_count_q) + CountW'(1);
  assign half_second_p2 = beat_unit_start_p2 ? !beat_span_start_p2 : half_second_q;

  always_comb begin
    unique case (beat_kind_p2)
      KIND_HALF: unit_beats_p2 = HalfBeats;
      KIND_FP8:  unit_beats_p2 = Fp8SpanBeats;
      default:   unit_beats_p2 = E2m1SpanBeats;
    endcase
  end

  assign unit_close_p2 = beat_valid_p2 && !beat_int_p2 && (unit_count_p2 == unit_beats_p2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_mode_q    <= 1'b0;
      unit_count_q  <= '0;
      half_second_q <= 1'b0;
    end else begin
      if (beat_valid_p2) begin
        int_mode_q    <= beat_int_p2;
        unit_count_q  <= (unit_close_p2 || beat_int_p2) ? '0 : unit_count_p2;
        half_second_q <= half_second_p2;
      end else if (beat_boundary_p2) begin
        unit_count_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_p2 && (beat_kind_p2 != KIND_FP8)) begin
      span_sum_q <= span_sum_p2;
    end else if (beat_boundary_p2) begin
      span_sum_q <= '0;
    end
  end

  // FP8 special values of the span
  logic fp8_nan_p2_span;
  logic fp8_pos_inf_p2_span;
  logic fp8_neg_inf_p2_span;

  assign fp8_nan_p2_span     = (!unit_fresh_p2 && fp8_nan_q) || fp8_nan_p2;
  assign fp8_pos_inf_p2_span = (!unit_fresh_p2 && fp8_pos_inf_q) || fp8_pos_inf_p2;
  assign fp8_neg_inf_p2_span = (!unit_fresh_p2 && fp8_neg_inf_q) || fp8_neg_inf_p2;

  always_ff @(posedge clk) begin
    if (beat_valid_p2 && (beat_kind_p2 == KIND_FP8)) begin
      fp8_nan_q     <= fp8_nan_p2_span;
      fp8_pos_inf_q <= fp8_pos_inf_p2_span;
      fp8_neg_inf_q <= fp8_neg_inf_p2_span;
    end
  end

  // ----------------------------------------------------------------------------
  // Span exponent and flags
  // ----------------------------------------------------------------------------

  // Loaded when a span closes and read by the shared path six cycles later.
  // Spans close at least eight cycles apart.
  logic half_nan_p2;
  exp_t e8m0_lsb_p2;
  exp_t half_lsb_p2;
  logic span_close_p2;
  exp_t info_lsb_exp_q;
  logic info_nan_q;
  logic info_pos_inf_q;
  logic info_neg_inf_q;

  assign half_nan_p2 = (scale_a_q[6:0] == 7'h7F) || scale_b_nan_q || (scale_b_exp_q == ScaleExpInf);
  assign e8m0_lsb_p2 = exp_t'({1'b0, scale_a_q}) + exp_t'({1'b0, scale_b_q}) - exp_t'(E8m0Bias2);
  assign half_lsb_p2 = exp_t'({1'b0, scale_b_exp_q}) - exp_t'({1'b0, e4m3_exp(
      scale_b_q[6:3]
  )}) + exp_t'(HalfLsbOffset);
  assign span_close_p2 = unit_close_p2 && ((beat_kind_p2 != KIND_HALF) || half_second_p2);

  always_ff @(posedge clk) begin
    if (unit_close_p2 && (beat_kind_p2 == KIND_HALF)) begin
      span_nan_q <= (half_second_p2 && span_nan_q) || half_nan_p2;
    end
    if (span_close_p2) begin
      unique case (beat_kind_p2)
        KIND_FP8: begin
          info_lsb_exp_q <= e8m0_lsb_p2 + exp_t'(fp8_lsb(fmt_a_q) + fp8_lsb(fmt_b_q));
          info_nan_q     <= (scale_a_q == E8m0Nan) || (scale_b_q == E8m0Nan) || fp8_nan_p2_span;
          info_pos_inf_q <= fp8_pos_inf_p2_span;
          info_neg_inf_q <= fp8_neg_inf_p2_span;
        end
        KIND_HALF: begin
          info_lsb_exp_q <= half_lsb_p2;
          info_nan_q     <= span_nan_q || half_nan_p2;
          info_pos_inf_q <= 1'b0;
          info_neg_inf_q <= 1'b0;
        end
        default: begin
          info_lsb_exp_q <= e8m0_lsb_p2 + exp_t'(E2m1Lsb);
          info_nan_q     <= (scale_a_q == E8m0Nan) || (scale_b_q == E8m0Nan);
          info_pos_inf_q <= 1'b0;
          info_neg_inf_q <= 1'b0;
        end
      endcase
    end
  end

  // ----------------------------------------------------------------------------
  // E2M1 span and half-span tokens
  // ----------------------------------------------------------------------------

  // A half-span sum times the signed A significand is multiplied by the
  // combined B significand as four 13-bit digits, one digit per cycle. An
  // E8M0-scaled span is one token with the single digit one.
  logic                               tok_close_p2;
  logic        [                 3:0] a_sig_p2;
  logic signed [                 4:0] a_factor_p2;
  logic signed [         ScaledW-1:0] tok_scaled_q;
  logic        [Digits*DigitBits-1:0] tok_sig_q;
  logic                               tok_unit_q;
  logic        [                 4:0] tok_shift_q;
  logic                               tok_first_q;
  logic                               tok_last_q;
  logic        [                 1:0] part_q;
  logic                               part_active_q;

  // The significand is formed outside the function, because Verilator keeps
  // the argument of a function called in a continuous assignment as a member
  // of each instance, which stops the top build from folding the PE copies
  assign tok_close_p2 = unit_close_p2 && (beat_kind_p2 != KIND_FP8);
  assign a_sig_p2 = {scale_a_q[6:3] != 4'd0, scale_a_q[2:0]};
  assign a_factor_p2 = (scale_a_q[7] ^ scale_b_sign_q) ? -$signed(
      {1'b0, a_sig_p2}
  ) : $signed(
      {1'b0, a_sig_p2}
  );

  always_ff @(posedge clk) begin
    if (tok_close_p2) begin
      if (beat_kind_p2 == KIND_HALF) begin
        tok_scaled_q <= ScaledW'($signed(span_sum_p2[TokW-1:0])) * ScaledW'(a_factor_p2);
        tok_sig_q    <= scale_b_sig_q;
        tok_unit_q   <= 1'b0;
        tok_shift_q  <= 5'(e4m3_exp(scale_a_q[6:3])) + 5'(e4m3_exp(scale_b_q[6:3])) - 5'd2;
        tok_first_q  <= !half_second_p2;
        tok_last_q   <= half_second_p2;
      end else begin
        tok_scaled_q <= ScaledW'($signed(span_sum_p2[TokW-1:0]));
        tok_sig_q    <= '0;
        tok_unit_q   <= 1'b1;
        tok_shift_q  <= '0;
        tok_first_q  <= 1'b1;
        tok_last_q   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q        <= '0;
      part_active_q <= 1'b0;
    end else if (tok_close_p2) begin
      part_q        <= '0;
      part_active_q <= 1'b1;
    end else if (part_active_q) begin
      part_q        <= part_q + 2'd1;
      part_active_q <= (part_q != 2'd3);
    end
  end

  // ----------------------------------------------------------------------------
  // FP8 term delay
  // ----------------------------------------------------------------------------

  // FP8 products wait four cycles, so that every format adds its last term
  // five cycles after its span closes.
  logic      [Fp8Delay-1:0] fp8_valid_q;
  fp8_term_t                fp8_term_q  [Fp8Delay];
  fp8_term_t                fp8_term_p2;

  assign fp8_term_p2.first = unit_fresh_p2;
  assign fp8_term_p2.last  = unit_close_p2;
  assign fp8_term_p2.value = fp8_value_p2;
  assign fp8_term_p2.shift = fp8_shift_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp8_valid_q <= '0;
    end else begin
      fp8_valid_q <= {fp8_valid_q[Fp8Delay-2:0], beat_valid_p2 && (beat_kind_p2 == KIND_FP8)};
    end
  end

  // The terms shift every cycle without an enable to save the hold muxes of
  // 72 flops per PE. Only the reset valids above mark a stage as used.
  always_ff @(posedge clk) begin
    fp8_term_q[0] <= fp8_term_p2;
    for (int stage = 1; stage < Fp8Delay; stage++) begin
      fp8_term_q[stage] <= fp8_term_q[stage-1];
    end
  end

  // ----------------------------------------------------------------------------
  // Term register
  // ----------------------------------------------------------------------------

  logic                      term_valid_q;
  logic                      term_first_q;
  logic                      term_last_q;
  logic signed [  TermW-1:0] term_value_q;
  logic        [        6:0] term_shift_q;
  logic        [DigitBits:0] digit;

  always_comb begin
    if (tok_unit_q) begin
      digit = (part_q == 2'd0) ? (DigitBits + 1)'(1) : '0;
    end else begin
      digit = {1'b0, tok_sig_q[part_q*DigitBits+:DigitBits]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= part_active_q || fp8_valid_q[Fp8Delay-1];
    end
  end

  always_ff @(posedge clk) begin
    if (part_active_q) begin
      term_value_q <= TermW'(tok_scaled_q) * TermW'($signed(digit));
      term_shift_q <= 7'(tok_shift_q) + 7'(part_q) * 7'(DigitBits);
      term_first_q <= tok_first_q && (part_q == 2'd0);
      term_last_q  <= tok_last_q && (part_q == 2'd3);
    end else if (fp8_valid_q[Fp8Delay-1]) begin
      term_value_q <= TermW'(fp8_term_q[Fp8Delay-1].value);
      term_shift_q <= 7'(fp8_term_q[Fp8Delay-1].shift);
      term_first_q <= fp8_term_q[Fp8Delay-1].first;
      term_last_q  <= fp8_term_q[Fp8Delay-1].last;
    end
  end

  // ----------------------------------------------------------------------------
  // Exact span sum
  // ----------------------------------------------------------------------------

  // The sum is complete in the cycle after its last term, and the shared path
  // takes it then, before the next span's first term overwrites it.
  logic [SpanChunks-1:0][SpanChunkW-1:0] sum_chunk_q;
  logic [SpanChunks-2:0]                 sum_carry_q;
  logic                                  span_ready_q;

  scn_block_acc_sum #(
      .TERM_W(TermW)
  ) u_sum (
      .clk                (clk),
      .bacc_sum_term_valid(term_valid_q),
      .bacc_sum_term_first(term_first_q),
      .bacc_sum_term      (term_value_q),
      .bacc_sum_term_shift(term_shift_q),
      .sum_bacc_chunk_q   (sum_chunk_q),
      .sum_bacc_carry_q   (sum_carry_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_ready_q <= 1'b0;
    end else begin
      span_ready_q <= term_valid_q && term_last_q;
    end
  end

  assign bacc_path_span_valid   = span_ready_q;
  assign bacc_path_span.chunk   = sum_chunk_q;
  assign bacc_path_span.carry   = sum_carry_q;
  assign bacc_path_span.lsb_exp = info_lsb_exp_q;
  assign bacc_path_span.nan     = info_nan_q;
  assign bacc_path_span.pos_inf = info_pos_inf_q;
  assign bacc_path_span.neg_inf = info_neg_inf_q;

  // ----------------------------------------------------------------------------
  // Boundary
  // ----------------------------------------------------------------------------

  // The boundary enters the shared path one cycle after the last span that
  // it can follow, and six cycles ahead of the first span behind it. The
  // ending block's restore flag waits here for the exchange, and a second
  // boundary never comes before it.
  logic [TagDelay-1:0] tag_valid_q;
  logic                restore_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[TagDelay-2:0], beat_boundary_p2};
    end
  end

  always_ff @(posedge clk) begin
    if (beat_boundary_p2) begin
      restore_hold_q <= beat_restore_p2;
    end
  end

  assign bacc_path_tag_valid = tag_valid_q[TagDelay-1];

  // ----------------------------------------------------------------------------
  // Update and exchange
  // ----------------------------------------------------------------------------

  // An INT8 block adds its sum when its ending boundary reaches this stage.
  // The block before it was exchanged at least one cycle earlier, because
  // boundaries come at least 17 cycles apart, and no span of the INT8 block
  // updates the accumulator, so the write meets no update of the path.
  logic int_write_p2;

  assign int_write_p2      = beat_boundary_p2 && int_mode_q;
  assign bacc_pe_acc_valid = path_bacc_acc_valid || int_write_p2;
  assign bacc_pe_acc       = int_write_p2 ? (pe_bacc_acc + span_sum_q) : path_bacc_acc;
  assign bacc_pe_exchange  = path_bacc_exchange;
  assign bacc_pe_restore   = restore_hold_q;
  assign bacc_pe_final     = pe_bacc_acc;

endmodule
