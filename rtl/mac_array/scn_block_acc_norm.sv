// ============================================================================
// scn_block_acc_norm.sv
// Exact span sum of shifted terms, normalized
// ============================================================================

module scn_block_acc_norm #(
    parameter  int unsigned SUM_W  = 100,
    parameter  int unsigned TERM_W = 32,
    parameter  int unsigned TAG_W  = 2,
    parameter  int unsigned EXP_W  = 12,
    localparam int unsigned ShiftW = 7
) (
    input logic clk,
    input logic rst_n,

    // One signed term per cycle, added at term_shift
    input logic                     bacc_norm_term_valid,
    input logic                     bacc_norm_term_first,
    input logic                     bacc_norm_term_last,
    input logic signed [TERM_W-1:0] bacc_norm_term,
    input logic        [ShiftW-1:0] bacc_norm_term_shift,

    // Span exponent and flags, sampled with the last term
    input logic signed [EXP_W-1:0] bacc_norm_lsb_exp,
    input logic                    bacc_norm_nan,
    input logic                    bacc_norm_pos_inf,
    input logic                    bacc_norm_neg_inf,

    // Boundary tag, entering with the capture
    input logic             bacc_norm_tag_valid,
    input logic [TAG_W-1:0] bacc_norm_tag,

    // Normalized span, magnitude MSB first
    output logic                    norm_add_valid,
    output logic                    norm_add_sign,
    output logic                    norm_add_zero,
    output logic        [SUM_W-1:0] norm_add_sig,
    output logic signed [EXP_W-1:0] norm_add_exp,
    output logic                    norm_add_nan,
    output logic                    norm_add_inf,
    output logic                    norm_add_inf_sign,
    output logic                    norm_add_tag_valid,
    output logic        [TAG_W-1:0] norm_add_tag
);

  // ----------------------------------------------------------------------------
  // Widths
  // ----------------------------------------------------------------------------

  localparam int unsigned Chunks = 4;
  localparam int unsigned ChunkW = SUM_W / Chunks;
  localparam int unsigned LzW = $clog2(SUM_W + 1);

  typedef logic signed [EXP_W-1:0] exp_t;

  typedef struct packed {
    exp_t lsb_exp;
    logic nan;
    logic infinite;
    logic inf_sign;
  } info_t;

  function automatic logic [LzW-1:0] sum_lzc(input logic [SUM_W-1:0] value);
    logic [LzW-1:0] count;
    logic           found;
    count = LzW'(SUM_W);
    found = 1'b0;
    for (int i = SUM_W - 1; i >= 0; i--) begin
      if (value[i] && !found) begin
        count = LzW'(SUM_W - 1 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // ----------------------------------------------------------------------------
  // Term accumulator
  // ----------------------------------------------------------------------------

  // The sum is kept as four chunks with the carry between chunks held for a
  // cycle, so each cycle holds one chunk-wide add. The carry out of the top
  // chunk is dropped, because the true sum fits the width.
  logic [Chunks-1:0][ChunkW-1:0] chunk_q;
  logic [Chunks-2:0]             carry_q;
  logic [ SUM_W-1:0]             placed;
  logic [Chunks-1:0][  ChunkW:0] chunk_sum;

  always_comb begin
    placed    = '0;
    chunk_sum = '0;
    if (bacc_norm_term_valid) begin
      placed = {{(SUM_W - TERM_W) {bacc_norm_term[TERM_W-1]}}, bacc_norm_term} << bacc_norm_term_shift;
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        chunk_sum[chunk] = {1'b0, placed[chunk*ChunkW+:ChunkW]};
        if (!bacc_norm_term_first) begin
          chunk_sum[chunk] = chunk_sum[chunk] + {1'b0, chunk_q[chunk]};
          if (chunk > 0) begin
            chunk_sum[chunk] = chunk_sum[chunk] + (ChunkW + 1)'(carry_q[chunk-1]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bacc_norm_term_valid) begin
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        chunk_q[chunk] <= chunk_sum[chunk][ChunkW-1:0];
      end
      for (int chunk = 0; chunk < Chunks - 1; chunk++) begin
        carry_q[chunk] <= chunk_sum[chunk][ChunkW];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 0: capture the span
  // ----------------------------------------------------------------------------

  logic                           capture;
  logic  [Chunks-1:0][ChunkW-1:0] chunk_s0;
  logic  [Chunks-2:0]             carry_s0;
  info_t                          info_s0;
  logic  [       4:0]             valid_q;
  logic  [       4:0]             tag_valid_q;
  logic  [ TAG_W-1:0]             tag_q       [5];

  assign capture = bacc_norm_term_valid && bacc_norm_term_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      tag_valid_q <= '0;
    end else begin
      valid_q     <= {valid_q[3:0], capture};
      tag_valid_q <= {tag_valid_q[3:0], bacc_norm_tag_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (bacc_norm_tag_valid) begin
      tag_q[0] <= bacc_norm_tag;
    end
    for (int stage = 1; stage < 5; stage++) begin
      if (tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        chunk_s0[chunk] <= chunk_sum[chunk][ChunkW-1:0];
      end
      for (int chunk = 0; chunk < Chunks - 1; chunk++) begin
        carry_s0[chunk] <= chunk_sum[chunk][ChunkW];
      end
      info_s0.lsb_exp  <= bacc_norm_lsb_exp;
      info_s0.nan      <= bacc_norm_nan || (bacc_norm_pos_inf && bacc_norm_neg_inf);
      info_s0.infinite <= bacc_norm_pos_inf || bacc_norm_neg_inf;
      info_s0.inf_sign <= bacc_norm_neg_inf;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 1: add the held carries
  // ----------------------------------------------------------------------------

  logic  [Chunks-1:0][ChunkW:0] partial_s1;
  info_t                        info_s1;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      partial_s1[0] <= {1'b0, chunk_s0[0]};
      for (int chunk = 1; chunk < Chunks; chunk++) begin
        partial_s1[chunk] <= {1'b0, chunk_s0[chunk]} + (ChunkW + 1)'(carry_s0[chunk-1]);
      end
      info_s1 <= info_s0;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 2: resolve the carries between chunks
  // ----------------------------------------------------------------------------

  // A chunk of stage 1 is at most 2^ChunkW, so the carry into the next chunk
  // is its top bit, or a carry that passes an all-ones chunk.
  logic  [Chunks-1:0] carry_in_s1;
  logic  [ SUM_W-1:0] value_s2;
  info_t              info_s2;

  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      carry_in_s1[chunk] = carry;
      carry = partial_s1[chunk][ChunkW] || (carry && (&partial_s1[chunk][ChunkW-1:0]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        value_s2[chunk*ChunkW+:ChunkW] <= partial_s1[chunk][ChunkW-1:0] +
                                          ChunkW'(carry_in_s1[chunk]);
      end
      info_s2 <= info_s1;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 3: magnitude
  // ----------------------------------------------------------------------------

  logic              negative_s2;
  logic [Chunks-1:0] low_zero_s2;

  assign negative_s2 = value_s2[SUM_W-1];

  always_comb begin
    logic zero;
    zero = 1'b1;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      low_zero_s2[chunk] = zero;
      zero = zero && (value_s2[chunk*ChunkW+:ChunkW] == '0);
    end
  end

  logic  [SUM_W-1:0] magnitude_s3;
  logic              sign_s3;
  info_t             info_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        magnitude_s3[chunk*ChunkW+:ChunkW] <= negative_s2 ?
            (~value_s2[chunk*ChunkW+:ChunkW] + ChunkW'(low_zero_s2[chunk])) :
            value_s2[chunk*ChunkW+:ChunkW];
      end
      sign_s3 <= negative_s2;
      info_s3 <= info_s2;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 4: normalize
  // ----------------------------------------------------------------------------

  logic [  LzW-1:0] lz_s3;
  logic [SUM_W-1:0] sig_s4;
  exp_t             exp_s4;
  logic             sign_s4;
  logic             zero_s4;
  logic             nan_s4;
  logic             infinite_s4;
  logic             inf_sign_s4;

  assign lz_s3 = sum_lzc(magnitude_s3);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      sig_s4      <= magnitude_s3 << lz_s3;
      exp_s4      <= info_s3.lsb_exp + exp_t'(SUM_W - 1) - exp_t'(lz_s3);
      sign_s4     <= sign_s3;
      zero_s4     <= (magnitude_s3 == '0) || info_s3.nan || info_s3.infinite;
      nan_s4      <= info_s3.nan;
      infinite_s4 <= info_s3.infinite && !info_s3.nan;
      inf_sign_s4 <= info_s3.inf_sign;
    end
  end

  assign norm_add_valid     = valid_q[4];
  assign norm_add_sign      = sign_s4;
  assign norm_add_zero      = zero_s4;
  assign norm_add_sig       = sig_s4;
  assign norm_add_exp       = exp_s4;
  assign norm_add_nan       = nan_s4;
  assign norm_add_inf       = infinite_s4;
  assign norm_add_inf_sign  = inf_sign_s4;
  assign norm_add_tag_valid = tag_valid_q[4];
  assign norm_add_tag       = tag_q[4];

endmodule
