// ============================================================================
// scn_block_acc_norm.sv
// Carry resolve, magnitude and normalization of a span
// ============================================================================

module scn_block_acc_norm
  import scn_mac_pkg::*;
#(
    parameter int unsigned ID_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Closed span of one PE of the group
    input logic                 path_norm_span_valid,
    input scn_span_t            path_norm_span,
    input logic      [ID_W-1:0] path_norm_span_id,

    // Boundary of one PE of the group, in step with the spans
    input logic            path_norm_tag_valid,
    input logic [ID_W-1:0] path_norm_tag_id,

    // Normalized span, magnitude MSB first
    output logic                       norm_add_valid,
    output logic        [    ID_W-1:0] norm_add_id,
    output logic                       norm_add_sign,
    output logic                       norm_add_zero,
    output logic        [SpanSumW-1:0] norm_add_sig,
    output logic signed [SpanExpW-1:0] norm_add_exp,
    output logic                       norm_add_nan,
    output logic                       norm_add_inf,
    output logic                       norm_add_inf_sign,
    output logic                       norm_add_tag_valid,
    output logic        [    ID_W-1:0] norm_add_tag_id
);

  // ----------------------------------------------------------------------------
  // Widths
  // ----------------------------------------------------------------------------

  localparam int unsigned SumW = SpanSumW;
  localparam int unsigned Chunks = SpanChunks;
  localparam int unsigned ChunkW = SpanChunkW;
  localparam int unsigned LzW = $clog2(SumW + 1);

  typedef logic signed [SpanExpW-1:0] exp_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    exp_t            lsb_exp;
    logic            nan;
    logic infinite;
    logic            inf_sign;
  } info_t;

  function automatic logic [LzW-1:0] sum_lzc(input logic [SumW-1:0] value);
    logic [LzW-1:0] count;
    logic           found;
    count = LzW'(SumW);
    found = 1'b0;
    for (int i = SumW - 1; i >= 0; i--) begin
      if (value[i] && !found) begin
        count = LzW'(SumW - 1 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // ----------------------------------------------------------------------------
  // Stage 0: capture the span
  // ----------------------------------------------------------------------------

  logic  [Chunks-1:0][ChunkW-1:0] chunk_s0;
  logic  [Chunks-2:0]             carry_s0;
  info_t                          info_s0;
  logic  [       4:0]             valid_q;
  logic  [       4:0]             tag_valid_q;
  logic  [  ID_W-1:0]             tag_q       [5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      tag_valid_q <= '0;
    end else begin
      valid_q     <= {valid_q[3:0], path_norm_span_valid};
      tag_valid_q <= {tag_valid_q[3:0], path_norm_tag_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (path_norm_tag_valid) begin
      tag_q[0] <= path_norm_tag_id;
    end
    for (int stage = 1; stage < 5; stage++) begin
      if (tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (path_norm_span_valid) begin
      chunk_s0         <= path_norm_span.chunk;
      carry_s0         <= path_norm_span.carry;
      info_s0.id       <= path_norm_span_id;
      info_s0.lsb_exp  <= path_norm_span.lsb_exp;
      info_s0.nan      <= path_norm_span.nan || (path_norm_span.pos_inf && path_norm_span.neg_inf);
      info_s0.infinite <= path_norm_span.pos_inf || path_norm_span.neg_inf;
      info_s0.inf_sign <= path_norm_span.neg_inf;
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
  // is its top bit, or a carry that passes an all-ones chunk. Stage logic
  // sits under the stage valid to keep idle PEs cheap in simulation.
  logic  [SumW-1:0] value_s2;
  info_t            info_s2;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      logic carry;
      carry = 1'b0;
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        value_s2[chunk*ChunkW+:ChunkW] <= partial_s1[chunk][ChunkW-1:0] + ChunkW'(carry);
        carry = partial_s1[chunk][ChunkW] || (carry && (&partial_s1[chunk][ChunkW-1:0]));
      end
      info_s2 <= info_s1;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 3: magnitude
  // ----------------------------------------------------------------------------

  logic  [SumW-1:0] magnitude_s3;
  logic             sign_s3;
  info_t            info_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      logic negative;
      logic low_zero;
      negative = value_s2[SumW-1];
      low_zero = 1'b1;
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        magnitude_s3[chunk*ChunkW+:ChunkW] <= negative ?
            (~value_s2[chunk*ChunkW+:ChunkW] + ChunkW'(low_zero)) :
            value_s2[chunk*ChunkW+:ChunkW];
        low_zero = low_zero && (value_s2[chunk*ChunkW+:ChunkW] == '0);
      end
      sign_s3 <= negative;
      info_s3 <= info_s2;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 4: normalize
  // ----------------------------------------------------------------------------

  logic [SumW-1:0] sig_s4;
  logic [ID_W-1:0] id_s4;
  exp_t            exp_s4;
  logic            sign_s4;
  logic            zero_s4;
  logic            nan_s4;
  logic            infinite_s4;
  logic            inf_sign_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      logic [LzW-1:0] lz;
      lz = sum_lzc(magnitude_s3);
      sig_s4      <= magnitude_s3 << lz;
      id_s4       <= info_s3.id;
      exp_s4      <= info_s3.lsb_exp + exp_t'(SumW - 1) - exp_t'(lz);
      sign_s4     <= sign_s3;
      zero_s4     <= (magnitude_s3 == '0) || info_s3.nan || info_s3.infinite;
      nan_s4      <= info_s3.nan;
      infinite_s4 <= info_s3.infinite && !info_s3.nan;
      inf_sign_s4 <= info_s3.inf_sign;
    end
  end

  assign norm_add_valid     = valid_q[4];
  assign norm_add_id        = id_s4;
  assign norm_add_sign      = sign_s4;
  assign norm_add_zero      = zero_s4;
  assign norm_add_sig       = sig_s4;
  assign norm_add_exp       = exp_s4;
  assign norm_add_nan       = nan_s4;
  assign norm_add_inf       = infinite_s4;
  assign norm_add_inf_sign  = inf_sign_s4;
  assign norm_add_tag_valid = tag_valid_q[4];
  assign norm_add_tag_id    = tag_q[4];

endmodule
