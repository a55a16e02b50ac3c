// ============================================================================
// scn_block_acc.sv
// Exact span sums and block-scaled FP32 accumulation
// ============================================================================

module scn_block_acc
  import scn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operands registered by the PE. The half-span fields and the wide B
    // scale belong to the E4M3-scaled mode, which this datapath leaves out.
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_a_lane_t pe_bacc_a_p1,
    input scn_b_lane_t pe_bacc_b_p1,
    /* verilator lint_on UNUSEDSIGNAL */

    // Active accumulator of the PE
    input logic [31:0] pe_bacc_acc,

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

  localparam int unsigned SumW = 14;
  localparam int unsigned WinW = 24;
  localparam int unsigned ExpW = 12;
  localparam int unsigned BeatW = 32;
  localparam int unsigned CountW = 6;
  localparam int unsigned E2m1Pairs = 4;
  localparam int unsigned E2m1Beats = 8;

  // Span sums of E2M1 pairs are in units of 2^-2
  localparam int signed E2m1Frac = 2;
  localparam int signed E8m0Bias2 = 254;
  localparam logic signed [ExpW-1:0] E2m1Offset = ExpW'(int'(SumW) - 2 - E8m0Bias2 - E2m1Frac);

  localparam logic [7:0] E8m0Nan = 8'hFF;

  typedef struct packed {
    logic restore;
    logic int_mode;
  } tag_t;

  localparam int unsigned TagW = $bits(tag_t);

  // ----------------------------------------------------------------------------
  // E2M1 products from 2x2-bit integers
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

  // ----------------------------------------------------------------------------
  // Multiply stage
  // ----------------------------------------------------------------------------

  logic                    beat_valid_p1;
  logic signed [BeatW-1:0] e2m1_sum_p1;
  logic signed [     15:0] int8_product_p1;
  logic signed [BeatW-1:0] beat_value_p1;
  logic                    beat_int_p1;

  assign beat_valid_p1   = pe_bacc_a_p1.valid && pe_bacc_b_p1.valid;
  assign beat_int_p1     = (pe_bacc_a_p1.fmt == ELEM_INT8);
  assign int8_product_p1 = $signed(pe_bacc_a_p1.data[7:0]) * $signed(pe_bacc_b_p1.data[7:0]);

  always_comb begin
    e2m1_sum_p1 = '0;
    for (int pair = 0; pair < E2m1Pairs; pair++) begin
      e2m1_sum_p1 = e2m1_sum_p1 +
          BeatW'(e2m1_product(pe_bacc_a_p1.data[4*pair+:4], pe_bacc_b_p1.data[4*pair+:4]));
    end
  end

  assign beat_value_p1 = beat_int_p1 ? BeatW'(int8_product_p1) : e2m1_sum_p1;

  logic                    beat_valid_p2;
  logic                    beat_boundary_p2;
  logic                    beat_restore_p2;
  logic                    beat_span_start_p2;
  logic                    beat_int_p2;
  logic signed [BeatW-1:0] beat_value_p2;
  logic        [      7:0] beat_scale_a_p2;
  logic        [      7:0] beat_scale_b_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_p2      <= 1'b0;
      beat_boundary_p2   <= 1'b0;
      beat_restore_p2    <= 1'b0;
      beat_span_start_p2 <= 1'b0;
    end else begin
      beat_valid_p2      <= beat_valid_p1;
      beat_boundary_p2   <= pe_bacc_a_p1.boundary;
      beat_restore_p2    <= pe_bacc_a_p1.boundary && pe_bacc_a_p1.restore;
      beat_span_start_p2 <= beat_valid_p1 && pe_bacc_a_p1.span_start;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_p1) begin
      beat_int_p2     <= beat_int_p1;
      beat_value_p2   <= beat_value_p1;
      beat_scale_a_p2 <= pe_bacc_a_p1.scale;
      beat_scale_b_p2 <= pe_bacc_b_p1.scale;
    end
  end

  // ----------------------------------------------------------------------------
  // Span stage
  // ----------------------------------------------------------------------------

  // INT8 blocks never close a span. Their sum runs from boundary to boundary
  // and wraps at 32 bits.
  logic                     int_mode_q;
  logic        [CountW-1:0] span_count_q;
  logic signed [ BeatW-1:0] span_sum_q;
  logic        [       7:0] span_scale_a_q;
  logic        [       7:0] span_scale_b_q;
  logic signed [ BeatW-1:0] int_hold_q;

  logic                     span_fresh_p2;
  logic signed [ BeatW-1:0] span_base_p2;
  logic signed [ BeatW-1:0] span_sum_p2;
  logic        [CountW-1:0] span_count_p2;
  logic                     span_close_p2;
  logic        [       7:0] scale_a_p2;
  logic        [       7:0] scale_b_p2;

  assign span_fresh_p2 = beat_boundary_p2 || (beat_span_start_p2 && !beat_int_p2);
  assign span_base_p2  = span_fresh_p2 ? '0 : span_sum_q;
  assign span_sum_p2   = span_base_p2 + beat_value_p2;
  assign span_count_p2 = (span_fresh_p2 ? '0 : span_count_q) + CountW'(1);
  assign span_close_p2 = beat_valid_p2 && !beat_int_p2 && (span_count_p2 == CountW'(E2m1Beats));
  assign scale_a_p2    = beat_span_start_p2 ? beat_scale_a_p2 : span_scale_a_q;
  assign scale_b_p2    = beat_span_start_p2 ? beat_scale_b_p2 : span_scale_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_mode_q   <= 1'b0;
      span_count_q <= '0;
    end else begin
      if (beat_valid_p2) begin
        int_mode_q   <= beat_int_p2;
        span_count_q <= (span_close_p2 || beat_int_p2) ? '0 : span_count_p2;
      end else if (beat_boundary_p2) begin
        span_count_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_p2) begin
      span_sum_q <= span_sum_p2;
    end else if (beat_boundary_p2) begin
      span_sum_q <= '0;
    end
    if (beat_span_start_p2) begin
      span_scale_a_q <= beat_scale_a_p2;
      span_scale_b_q <= beat_scale_b_p2;
    end
    if (beat_boundary_p2) begin
      int_hold_q <= span_sum_q;
    end
  end

  // ----------------------------------------------------------------------------
  // Launch into the scale-and-add pipeline
  // ----------------------------------------------------------------------------

  logic                   launch_valid_s1;
  logic signed [SumW-1:0] launch_sum_s1;
  logic        [     8:0] launch_scale_s1;
  logic signed [ExpW-1:0] launch_offset_s1;
  logic                   launch_nan_s1;
  logic                   launch_tag_valid_s1;
  tag_t                   launch_tag_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_valid_s1     <= 1'b0;
      launch_tag_valid_s1 <= 1'b0;
    end else begin
      launch_valid_s1     <= span_close_p2;
      launch_tag_valid_s1 <= beat_boundary_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (span_close_p2) begin
      launch_sum_s1    <= span_sum_p2[SumW-1:0];
      launch_scale_s1  <= {1'b0, scale_a_p2} + {1'b0, scale_b_p2};
      launch_offset_s1 <= E2m1Offset;
      launch_nan_s1    <= (scale_a_p2 == E8m0Nan) || (scale_b_p2 == E8m0Nan);
    end
    if (beat_boundary_p2) begin
      launch_tag_s1.restore  <= beat_restore_p2;
      launch_tag_s1.int_mode <= int_mode_q;
    end
  end

  // ----------------------------------------------------------------------------
  // Scale and add
  // ----------------------------------------------------------------------------

  logic            tag_valid_s11;
  logic [TagW-1:0] tag_bits_s11;
  tag_t            tag_s11;

  scn_block_acc_add #(
      .SUM_W(SumW),
      .WIN_W(WinW),
      .TAG_W(TagW)
  ) u_add (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bacc_add_valid_s1    (launch_valid_s1),
      .bacc_add_sum_s1      (launch_sum_s1),
      .bacc_add_scale_s1    (launch_scale_s1),
      .bacc_add_offset_s1   (launch_offset_s1),
      .bacc_add_nan_s1      (launch_nan_s1),
      .bacc_add_tag_valid_s1(launch_tag_valid_s1),
      .bacc_add_tag_s1      (launch_tag_s1),
      .pe_add_acc           (pe_bacc_acc),
      .add_pe_acc_valid_s11 (bacc_pe_acc_valid),
      .add_pe_acc_s11       (bacc_pe_acc),
      .add_pe_tag_valid_s11 (tag_valid_s11),
      .add_pe_tag_s11       (tag_bits_s11)
  );

  assign tag_s11 = tag_t'(tag_bits_s11);

  // ----------------------------------------------------------------------------
  // Exchange
  // ----------------------------------------------------------------------------

  assign bacc_pe_exchange = tag_valid_s11;
  assign bacc_pe_restore  = tag_s11.restore;
  assign bacc_pe_final    = tag_s11.int_mode ? (pe_bacc_acc + int_hold_q) : pe_bacc_acc;

endmodule
