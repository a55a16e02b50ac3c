// ============================================================================
// scn_vec_layernorm.sv
// Row layer normalization at four lanes per cycle
// ============================================================================

module scn_vec_layernorm
  import scn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic norm_enable,

    input scn_vec_chunk_tag_t                  norm_tag_s0,
    input logic               [3:0][Fp32W-1:0] norm_chunk_s0,

    output scn_vec_chunk_tag_t                  norm_tag_s197,
    output logic               [3:0][Fp32W-1:0] norm_chunk_s197,

    // Lanes shared with softmax
    output logic [Fp32W-1:0]            norm_recip_x_s0,
    input  logic [Fp32W-1:0]            norm_recip_result_s60,
    output logic [      3:0][Fp32W-1:0] norm_sub_a_s68,
    output logic [Fp32W-1:0]            norm_sub_b_s68,
    input  logic [      3:0][Fp32W-1:0] norm_sub_result_s73,
    output logic [      3:0][Fp32W-1:0] norm_mul_a_s190,
    output logic [Fp32W-1:0]            norm_mul_b_s190,
    input  logic [      3:0][Fp32W-1:0] norm_mul_result_s197
);

  localparam int unsigned Latency = 197;
  localparam int unsigned MeanStage = 67;
  localparam int unsigned DiffStage = 73;
  localparam int unsigned VarianceStage = 119;
  localparam int unsigned RootStage = 189;

  typedef struct packed {
    logic [2:0] chunk;
    logic [4:0] row;
    logic       last_row;
    logic [5:0] count;
  } tag_t;

  function automatic logic lane_in_row(input logic [2:0] chunk, input logic [5:0] count,
                                       input logic [1:0] lane);
    return {1'b0, chunk, lane} < count;
  endfunction

  // Exact FP32 value of a lane count up to 32
  function automatic logic [Fp32W-1:0] count_to_f32(input logic [5:0] count);
    logic [Fp32W-1:0] result;
    result = '0;
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      if (count[bit_index]) begin
        result = {1'b0, 8'(127 + bit_index), 23'({count, 23'd0} >> bit_index)};
      end
    end
    return result;
  endfunction

  // ----------------------------------------------------------------------------
  // Chunk tags
  // ----------------------------------------------------------------------------

  logic [Latency:1] valid_q;
  tag_t [Latency:1] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (norm_enable) begin
      valid_q <= {valid_q[Latency-1:1], norm_tag_s0.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (norm_enable) begin
      tag_q[1].chunk    <= norm_tag_s0.chunk;
      tag_q[1].row      <= norm_tag_s0.row;
      tag_q[1].last_row <= norm_tag_s0.last_row;
      tag_q[1].count    <= norm_tag_s0.count;
      for (int stage = 2; stage <= Latency; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Mean
  // ----------------------------------------------------------------------------

  logic [      3:0][Fp32W-1:0] x_s0;
  // The results are taken by stage rather than by their valids
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        sum_valid;
  logic                        square_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Fp32W-1:0]            sum_s32;
  logic [Fp32W-1:0]            sum_s60;
  logic [Fp32W-1:0]            inverse_count_s60;
  logic [Fp32W-1:0]            inverse_count_s112;
  logic [Fp32W-1:0]            mean_s67;
  logic [Fp32W-1:0]            mean_q;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      x_s0[lane] = lane_in_row(norm_tag_s0.chunk, norm_tag_s0.count, 2'(lane)) ?
          norm_chunk_s0[lane] : '0;
    end
  end

  scn_vec_reduce #(
      .MAXIMUM(1'b0)
  ) u_sum (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reduce_enable        (norm_enable),
      .reduce_chunk_valid_s0(norm_tag_s0.valid),
      .reduce_chunk_index_s0(norm_tag_s0.chunk),
      .reduce_chunk_s0      (x_s0),
      .reduce_result_valid  (sum_valid),
      .reduce_result        (sum_s32)
  );

  assign norm_recip_x_s0   = count_to_f32(norm_tag_s0.count);
  assign inverse_count_s60 = norm_recip_result_s60;

  scn_vec_delay #(
      .WIDTH(Fp32W),
      .DEPTH(28)
  ) u_sum_delay (
      .clk         (clk),
      .delay_enable(norm_enable),
      .delay_in    (sum_s32),
      .delay_out   (sum_s60)
  );

  scn_vec_delay #(
      .WIDTH(Fp32W),
      .DEPTH(52)
  ) u_count_delay (
      .clk         (clk),
      .delay_enable(norm_enable),
      .delay_in    (inverse_count_s60),
      .delay_out   (inverse_count_s112)
  );

  scn_vec_fmul u_mean_mul (
      .clk           (clk),
      .fmul_enable   (norm_enable),
      .fmul_a_s0     (sum_s60),
      .fmul_b_s0     (inverse_count_s60),
      .fmul_result_s7(mean_s67)
  );

  always_ff @(posedge clk) begin
    if (norm_enable && valid_q[MeanStage] && tag_q[MeanStage].chunk == 3'd0) begin
      mean_q <= mean_s67;
    end
  end

  // ----------------------------------------------------------------------------
  // d = x - mean and its squares, lanes past the count as +0.0
  // ----------------------------------------------------------------------------

  logic [3:0][Fp32W-1:0] x_s68;
  logic [3:0][Fp32W-1:0] diff_s73;
  logic [3:0][Fp32W-1:0] d_s73;
  logic [3:0][Fp32W-1:0] d_s190;
  logic [3:0][Fp32W-1:0] square_s80;

  scn_vec_delay_ram #(
      .WIDTH(4 * Fp32W),
      .DEPTH(MeanStage + 1)
  ) u_x_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(norm_enable),
      .delay_in    (x_s0),
      .delay_out   (x_s68)
  );

  assign norm_sub_b_s68 = {!mean_q[31], mean_q[30:0]};

  for (genvar lane = 0; lane < 4; lane++) begin : g_diff_lane
    assign norm_sub_a_s68[lane] = x_s68[lane];
    assign diff_s73[lane] = norm_sub_result_s73[lane];

    assign d_s73[lane] = lane_in_row(
        tag_q[DiffStage].chunk, tag_q[DiffStage].count, 2'(lane)
    ) ? diff_s73[lane] : '0;

    scn_vec_fmul u_square (
        .clk           (clk),
        .fmul_enable   (norm_enable),
        .fmul_a_s0     (d_s73[lane]),
        .fmul_b_s0     (d_s73[lane]),
        .fmul_result_s7(square_s80[lane])
    );
  end

  // ----------------------------------------------------------------------------
  // Variance and 1 / sqrt(variance + eps)
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] square_sum_s112;
  logic [Fp32W-1:0] variance_s119;
  logic [Fp32W-1:0] eps_s119;
  logic [Fp32W-1:0] shifted_s124;
  logic [Fp32W-1:0] root_s189;
  logic [Fp32W-1:0] root_q;

  scn_vec_reduce #(
      .MAXIMUM(1'b0)
  ) u_square_sum (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reduce_enable        (norm_enable),
      .reduce_chunk_valid_s0(valid_q[DiffStage+7]),
      .reduce_chunk_index_s0(tag_q[DiffStage+7].chunk),
      .reduce_chunk_s0      (square_s80),
      .reduce_result_valid  (square_valid),
      .reduce_result        (square_sum_s112)
  );

  scn_vec_fmul u_variance_mul (
      .clk           (clk),
      .fmul_enable   (norm_enable),
      .fmul_a_s0     (square_sum_s112),
      .fmul_b_s0     (inverse_count_s112),
      .fmul_result_s7(variance_s119)
  );

  // Only the eps add reads eps, so it has a delay line of its own
  scn_vec_delay #(
      .WIDTH(Fp32W),
      .DEPTH(VarianceStage)
  ) u_eps_delay (
      .clk         (clk),
      .delay_enable(norm_enable),
      .delay_in    (norm_tag_s0.eps),
      .delay_out   (eps_s119)
  );

  scn_vec_fadd u_eps_add (
      .clk           (clk),
      .fadd_enable   (norm_enable),
      .fadd_a_s0     (variance_s119),
      .fadd_b_s0     (eps_s119),
      .fadd_result_s5(shifted_s124)
  );

  scn_vec_rsqrt u_rsqrt (
      .clk             (clk),
      .rsqrt_enable    (norm_enable),
      .rsqrt_x_s0      (shifted_s124),
      .rsqrt_result_s65(root_s189)
  );

  always_ff @(posedge clk) begin
    if (norm_enable && valid_q[RootStage] && tag_q[RootStage].chunk == 3'd0) begin
      root_q <= root_s189;
    end
  end

  // ----------------------------------------------------------------------------
  // y = d / sqrt(variance + eps)
  // ----------------------------------------------------------------------------

  logic [3:0][Fp32W-1:0] y_s197;

  scn_vec_delay_ram #(
      .WIDTH(4 * Fp32W),
      .DEPTH(RootStage + 1 - DiffStage)
  ) u_d_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(norm_enable),
      .delay_in    (d_s73),
      .delay_out   (d_s190)
  );

  assign norm_mul_b_s190 = root_q;

  for (genvar lane = 0; lane < 4; lane++) begin : g_out_lane
    assign norm_mul_a_s190[lane] = d_s190[lane];
    assign y_s197[lane] = norm_mul_result_s197[lane];

    assign norm_chunk_s197[lane] = lane_in_row(
        tag_q[Latency].chunk, tag_q[Latency].count, 2'(lane)
    ) ? y_s197[lane] : '0;
  end

  always_comb begin
    norm_tag_s197          = '0;
    norm_tag_s197.valid    = valid_q[Latency];
    norm_tag_s197.chunk    = tag_q[Latency].chunk;
    norm_tag_s197.row      = tag_q[Latency].row;
    norm_tag_s197.last_row = tag_q[Latency].last_row;
    norm_tag_s197.count    = tag_q[Latency].count;
  end

endmodule
