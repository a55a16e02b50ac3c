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
    input logic [2:0] norm_phase,

    input scn_vec_chunk_tag_t                  norm_tag_s0,
    input logic               [3:0][Fp32W-1:0] norm_chunk_s0,

    output scn_vec_chunk_tag_t                  norm_tag_s171,
    output logic               [3:0][Fp32W-1:0] norm_chunk_s171,

    // Row-rate steps on the shared function engine
    output logic [Fp32W-1:0] norm_sum_s32,
    output logic [      5:0] norm_count_s32,
    input  logic [Fp32W-1:0] norm_mean_s39,
    output logic [Fp32W-1:0] norm_square_sum_s84,
    output logic [      5:0] norm_count_s84,
    output logic [Fp32W-1:0] norm_eps_s91,
    input  logic [Fp32W-1:0] norm_root_s163,

    // Lanes shared with softmax
    output logic [      3:0][Fp32W-1:0] norm_sub_a_s40,
    output logic [Fp32W-1:0]            norm_sub_b_s40,
    input  logic [      3:0][Fp32W-1:0] norm_sub_result_s45,
    output logic [      3:0][Fp32W-1:0] norm_mul_a_s164,
    output logic [Fp32W-1:0]            norm_mul_b_s164,
    input  logic [      3:0][Fp32W-1:0] norm_mul_result_s171
);

  // The enable comes a cycle early. This module keeps its own copy and
  // hands the early one on.
  logic enable_q;

  always_ff @(posedge clk) begin
    enable_q <= norm_enable;
  end

  localparam int unsigned Latency = 171;
  localparam int unsigned SumStage = 32;
  localparam int unsigned MeanStage = 39;
  localparam int unsigned DiffStage = 45;
  localparam int unsigned SquareSumStage = 84;
  localparam int unsigned EpsStage = 91;
  localparam int unsigned RootStage = 163;
  localparam int unsigned EpsRows = (EpsStage - 1) / 8 + 1;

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

  // ----------------------------------------------------------------------------
  // Chunk tags
  // ----------------------------------------------------------------------------

  logic [Latency:1] valid_q;
  tag_t [Latency:1] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable_q) begin
      valid_q <= {valid_q[Latency-1:1], norm_tag_s0.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enable_q) begin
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
      .reduce_result        (norm_sum_s32)
  );

  assign norm_count_s32 = tag_q[SumStage].count;

  always_ff @(posedge clk) begin
    if (enable_q && valid_q[MeanStage] && tag_q[MeanStage].chunk == 3'd0) begin
      mean_q <= norm_mean_s39;
    end
  end

  // ----------------------------------------------------------------------------
  // d = x - mean and its squares, lanes past the count as +0.0
  // ----------------------------------------------------------------------------

  logic [3:0][Fp32W-1:0] x_s40;
  logic [3:0][Fp32W-1:0] diff_s45;
  logic [3:0][Fp32W-1:0] d_s45;
  logic [3:0][Fp32W-1:0] d_s164;
  logic [3:0][Fp32W-1:0] square_s52;

  scn_vec_delay_ram #(
      .AHEAD(1'b1),
      .WIDTH(4 * Fp32W),
      .DEPTH(MeanStage + 1)
  ) u_x_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(norm_enable),
      .delay_in    (x_s0),
      .delay_out   (x_s40)
  );

  assign norm_sub_b_s40 = {!mean_q[31], mean_q[30:0]};

  for (genvar lane = 0; lane < 4; lane++) begin : g_diff_lane
    assign norm_sub_a_s40[lane] = x_s40[lane];
    assign diff_s45[lane] = norm_sub_result_s45[lane];

    assign d_s45[lane] = lane_in_row(
        tag_q[DiffStage].chunk, tag_q[DiffStage].count, 2'(lane)
    ) ? diff_s45[lane] : '0;

    scn_vec_fmul #(
        .AHEAD(1'b1)

    ) u_square (
        .clk           (clk),
        .fmul_enable   (norm_enable),
        .fmul_a_s0     (d_s45[lane]),
        .fmul_b_s0     (d_s45[lane]),
        .fmul_result_s7(square_s52[lane])
    );
  end

  // ----------------------------------------------------------------------------
  // Square sum, eps and 1 / sqrt(variance + eps)
  // ----------------------------------------------------------------------------

  logic [  Fp32W-1:0]            root_q;
  logic [EpsRows-1:0][Fp32W-1:0] eps_q;

  scn_vec_reduce #(
      .MAXIMUM(1'b0)
  ) u_square_sum (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reduce_enable        (norm_enable),
      .reduce_chunk_valid_s0(valid_q[DiffStage+7]),
      .reduce_chunk_index_s0(tag_q[DiffStage+7].chunk),
      .reduce_chunk_s0      (square_s52),
      .reduce_result_valid  (square_valid),
      .reduce_result        (norm_square_sum_s84)
  );

  assign norm_count_s84 = tag_q[SquareSumStage].count;

  // Only the eps add reads eps, so it waits in a line that takes one entry
  // per row, in the phase of chunk 0
  always_ff @(posedge clk) begin
    if (enable_q && norm_phase == 3'd0) begin
      eps_q[0] <= norm_tag_s0.eps;
      for (int row = 1; row < EpsRows; row++) begin
        eps_q[row] <= eps_q[row-1];
      end
    end
  end

  assign norm_eps_s91 = eps_q[EpsRows-1];

  always_ff @(posedge clk) begin
    if (enable_q && valid_q[RootStage] && tag_q[RootStage].chunk == 3'd0) begin
      root_q <= norm_root_s163;
    end
  end

  // ----------------------------------------------------------------------------
  // y = d / sqrt(variance + eps)
  // ----------------------------------------------------------------------------

  logic [3:0][Fp32W-1:0] y_s171;

  scn_vec_delay_ram #(
      .AHEAD(1'b1),
      .WIDTH(4 * Fp32W),
      .DEPTH(RootStage + 1 - DiffStage)
  ) u_d_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(norm_enable),
      .delay_in    (d_s45),
      .delay_out   (d_s164)
  );

  assign norm_mul_b_s164 = root_q;

  for (genvar lane = 0; lane < 4; lane++) begin : g_out_lane
    assign norm_mul_a_s164[lane] = d_s164[lane];
    assign y_s171[lane] = norm_mul_result_s171[lane];

    assign norm_chunk_s171[lane] = lane_in_row(
        tag_q[Latency].chunk, tag_q[Latency].count, 2'(lane)
    ) ? y_s171[lane] : '0;
  end

  always_comb begin
    norm_tag_s171          = '0;
    norm_tag_s171.valid    = valid_q[Latency];
    norm_tag_s171.chunk    = tag_q[Latency].chunk;
    norm_tag_s171.row      = tag_q[Latency].row;
    norm_tag_s171.last_row = tag_q[Latency].last_row;
    norm_tag_s171.count    = tag_q[Latency].count;
  end

endmodule
