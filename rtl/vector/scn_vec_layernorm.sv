// ============================================================================
// scn_vec_layernorm.sv
// Row layer normalization at four lanes per cycle
// ============================================================================

module scn_vec_layernorm
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
  import scn_vec_func_pkg::*;
  import scn_vec_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic norm_enable,

    input scn_vec_chunk_tag_t                  norm_tag_s0,
    input logic               [3:0][Fp32W-1:0] norm_chunk_s0,

    // LayernormStages enabled cycles after the input
    output scn_vec_chunk_tag_t                  norm_tag_out,
    output logic               [3:0][Fp32W-1:0] norm_chunk_out,

    // Lanes shared with softmax
    output logic [      3:0][Fp32W-1:0] norm_sub_a_s40,
    output logic [Fp32W-1:0]            norm_sub_b_s40,
    input  logic [      3:0][Fp32W-1:0] norm_sub_result_s45,
    output logic [      3:0][Fp32W-1:0] norm_mul_a,
    output logic [Fp32W-1:0]            norm_mul_b,
    input  logic [      3:0][Fp32W-1:0] norm_mul_result
);

  // The enable comes a cycle early. This module keeps its own copy and
  // hands the early one on.
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= norm_enable;
    end
  end

  localparam int unsigned SumStage = SumTreeStages;
  localparam int unsigned MeanStage = SumStage + FmulStages;
  localparam int unsigned DiffStage = MeanStage + 1 + FaddStages;
  localparam int unsigned SquareStage = DiffStage + FmulStages;
  localparam int unsigned SquareSumStage = SquareStage + SumTreeStages;
  localparam int unsigned EpsStage = SquareSumStage + FmulStages;
  localparam int unsigned RootStage = EpsStage + FaddStages + VecRsqrtStages;
  localparam int unsigned Latency = RootStage + 1 + FmulStages;
  // Rows enter at least eight stages apart
  localparam int unsigned EpsRows = 2 ** $clog2(EpsStage / 8 + 2);
  localparam int unsigned EpsPtrW = $clog2(EpsRows);

  if (Latency != LayernormStages) begin : g_stage_check
    $error("scn_vec_layernorm: LayernormStages does not match the steps");
  end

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
  logic [Fp32W-1:0]            sum_value;
  logic [Fp32W-1:0]            mean_value;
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
      .reduce_result        (sum_value)
  );

  // Row-rate units from here on take one input per row, in the stage of
  // chunk 0
  scn_vec_fmul #(
      .AHEAD(1'b1)
  ) u_mean_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (norm_enable),
      .fmul_a_s0     (sum_value),
      .fmul_b_s0     (RECIP_COUNT_TABLE[tag_q[SumStage].count]),
      .fmul_result_s7(mean_value)
  );

  always_ff @(posedge clk) begin
    if (enable_q && valid_q[MeanStage] && tag_q[MeanStage].chunk == 3'd0) begin
      mean_q <= mean_value;
    end
  end

  // ----------------------------------------------------------------------------
  // d = x - mean and its squares, lanes past the count as +0.0
  // ----------------------------------------------------------------------------

  logic [3:0][Fp32W-1:0] x_s40;
  logic [3:0][Fp32W-1:0] diff_s45;
  logic [3:0][Fp32W-1:0] d_s45;
  logic [3:0][Fp32W-1:0] d_product;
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
        .rst_n         (rst_n),
        .fmul_enable   (norm_enable),
        .fmul_a_s0     (d_s45[lane]),
        .fmul_b_s0     (d_s45[lane]),
        .fmul_result_s7(square_s52[lane])
    );
  end

  // ----------------------------------------------------------------------------
  // Square sum, eps and 1 / sqrt(variance + eps)
  // ----------------------------------------------------------------------------

  logic [  Fp32W-1:0]            square_sum;
  logic [  Fp32W-1:0]            variance;
  logic [  Fp32W-1:0]            shifted_variance;
  logic [  Fp32W-1:0]            root_value;
  logic [  Fp32W-1:0]            root_q;
  logic [EpsRows-1:0][Fp32W-1:0] eps_q;
  logic [EpsPtrW-1:0]            eps_write_q;
  logic [EpsPtrW-1:0]            eps_read_q;
  logic                          eps_push;
  logic                          eps_pop;

  scn_vec_reduce #(
      .MAXIMUM(1'b0)
  ) u_square_sum (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reduce_enable        (norm_enable),
      .reduce_chunk_valid_s0(valid_q[SquareStage]),
      .reduce_chunk_index_s0(tag_q[SquareStage].chunk),
      .reduce_chunk_s0      (square_s52),
      .reduce_result_valid  (square_valid),
      .reduce_result        (square_sum)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)
  ) u_variance_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (norm_enable),
      .fmul_a_s0     (square_sum),
      .fmul_b_s0     (RECIP_COUNT_TABLE[tag_q[SquareSumStage].count]),
      .fmul_result_s7(variance)
  );

  // Only the eps add reads eps, so it waits in a queue of one entry per
  // row, written by chunk 0 at the input and read by chunk 0 at the add
  assign eps_push = enable_q && norm_tag_s0.valid && norm_tag_s0.chunk == 3'd0;
  assign eps_pop  = enable_q && valid_q[EpsStage] && tag_q[EpsStage].chunk == 3'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eps_write_q <= '0;
      eps_read_q  <= '0;
    end else begin
      if (eps_push) begin
        eps_write_q <= eps_write_q + EpsPtrW'(1);
      end
      if (eps_pop) begin
        eps_read_q <= eps_read_q + EpsPtrW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (eps_push) begin
      eps_q[eps_write_q] <= norm_tag_s0.eps;
    end
  end

  scn_vec_fadd #(
      .AHEAD(1'b1)
  ) u_eps_add (
      .clk           (clk),
      .rst_n         (rst_n),
      .fadd_enable   (norm_enable),
      .fadd_a_s0     (variance),
      .fadd_b_s0     (eps_q[eps_read_q]),
      .fadd_result_s5(shifted_variance)
  );

  scn_vec_rsqrt u_rsqrt (
      .clk             (clk),
      .rst_n           (rst_n),
      .rsqrt_enable    (norm_enable),
      .rsqrt_x_s0      (shifted_variance),
      .rsqrt_result_s10(root_value)
  );

  always_ff @(posedge clk) begin
    if (enable_q && valid_q[RootStage] && tag_q[RootStage].chunk == 3'd0) begin
      root_q <= root_value;
    end
  end

  // ----------------------------------------------------------------------------
  // y = d / sqrt(variance + eps)
  // ----------------------------------------------------------------------------

  logic [3:0][Fp32W-1:0] y_value;

  scn_vec_delay_ram #(
      .AHEAD(1'b1),
      .WIDTH(4 * Fp32W),
      .DEPTH(RootStage + 1 - DiffStage)
  ) u_d_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(norm_enable),
      .delay_in    (d_s45),
      .delay_out   (d_product)
  );

  assign norm_mul_b = root_q;

  for (genvar lane = 0; lane < 4; lane++) begin : g_out_lane
    assign norm_mul_a[lane] = d_product[lane];
    assign y_value[lane] = norm_mul_result[lane];

    assign norm_chunk_out[lane] = lane_in_row(
        tag_q[Latency].chunk, tag_q[Latency].count, 2'(lane)
    ) ? y_value[lane] : '0;
  end

  always_comb begin
    norm_tag_out          = '0;
    norm_tag_out.valid    = valid_q[Latency];
    norm_tag_out.chunk    = tag_q[Latency].chunk;
    norm_tag_out.row      = tag_q[Latency].row;
    norm_tag_out.last_row = tag_q[Latency].last_row;
    norm_tag_out.count    = tag_q[Latency].count;
  end

endmodule
