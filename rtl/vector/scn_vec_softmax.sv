// ============================================================================
// scn_vec_softmax.sv
// Row softmax at four lanes per cycle
// ============================================================================

module scn_vec_softmax
  import scn_pkg::*;
  import scn_vec_func_pkg::*;
  import scn_vec_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic softmax_enable,
    // The same enable, one copy per exp lane
    input logic [3:0] softmax_exp_enable,

    // eps belongs to layer normalization
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_vec_chunk_tag_t                  softmax_tag_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               [3:0][Fp32W-1:0] softmax_chunk_s0,

    // SoftmaxStages enabled cycles after the input
    output scn_vec_chunk_tag_t                  softmax_tag_out,
    output logic               [3:0][Fp32W-1:0] softmax_chunk_out,

    // Lanes shared with layer normalization
    output logic [      3:0][Fp32W-1:0] softmax_sub_a_s13,
    output logic [Fp32W-1:0]            softmax_sub_b_s13,
    input  logic [      3:0][Fp32W-1:0] softmax_sub_result_s18,
    output logic [      3:0][Fp32W-1:0] softmax_mul_a,
    output logic [Fp32W-1:0]            softmax_mul_b,
    input  logic [      3:0][Fp32W-1:0] softmax_mul_result
);

  // The enable comes a cycle early. This module keeps its own copy and
  // hands the early one on.
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= softmax_enable;
    end
  end

  localparam int unsigned MaxStage = 12;
  localparam int unsigned ExpInStage = MaxStage + 1 + FaddStages;
  localparam int unsigned ExpOutStage = ExpInStage + VecExpStages;
  localparam int unsigned SumStage = ExpOutStage + 32;
  localparam int unsigned RecipOutStage = SumStage + VecRecipStages;
  localparam int unsigned Latency = RecipOutStage + 1 + FmulStages;

  if (Latency != SoftmaxStages) begin : g_stage_check
    $error("scn_vec_softmax: SoftmaxStages does not match the steps");
  end
  localparam logic [Fp32W-1:0] MinusInf = 32'hFF80_0000;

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
      valid_q <= {valid_q[Latency-1:1], softmax_tag_s0.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enable_q) begin
      tag_q[1].chunk    <= softmax_tag_s0.chunk;
      tag_q[1].row      <= softmax_tag_s0.row;
      tag_q[1].last_row <= softmax_tag_s0.last_row;
      tag_q[1].count    <= softmax_tag_s0.count;
      for (int stage = 2; stage <= Latency; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Row maximum, lanes past the count as -Inf
  // ----------------------------------------------------------------------------

  logic [      3:0][Fp32W-1:0] max_in;
  // The result is taken by stage rather than by its valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        max_valid;
  logic                        sum_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Fp32W-1:0]            max_result;
  logic [Fp32W-1:0]            max_q;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      max_in[lane] = lane_in_row(softmax_tag_s0.chunk, softmax_tag_s0.count, 2'(lane)) ?
          softmax_chunk_s0[lane] : MinusInf;
    end
  end

  scn_vec_reduce #(
      .MAXIMUM(1'b1)
  ) u_max (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reduce_enable        (softmax_enable),
      .reduce_chunk_valid_s0(softmax_tag_s0.valid),
      .reduce_chunk_index_s0(softmax_tag_s0.chunk),
      .reduce_chunk_s0      (max_in),
      .reduce_result_valid  (max_valid),
      .reduce_result        (max_result)
  );

  always_ff @(posedge clk) begin
    if (enable_q && valid_q[MaxStage] && tag_q[MaxStage].chunk == 3'd0) begin
      max_q <= max_result;
    end
  end

  // ----------------------------------------------------------------------------
  // e = exp(x - max), lanes past the count as +0.0
  // ----------------------------------------------------------------------------

  logic [3:0][Fp32W-1:0] x_s13;
  logic [3:0][Fp32W-1:0] shifted;
  logic [3:0][Fp32W-1:0] exp_value;
  logic [3:0][Fp32W-1:0] e_value;
  logic [3:0][Fp32W-1:0] e_product;

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(4 * Fp32W),
      .DEPTH(MaxStage + 1)
  ) u_x_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(softmax_enable),
      .delay_in    (softmax_chunk_s0),
      .delay_out   (x_s13)
  );

  assign softmax_sub_b_s13 = {!max_q[31], max_q[30:0]};

  for (genvar lane = 0; lane < 4; lane++) begin : g_exp_lane
    assign softmax_sub_a_s13[lane] = x_s13[lane];
    assign shifted[lane]           = softmax_sub_result_s18[lane];

    scn_vec_exp u_exp (
        .clk           (clk),
        .rst_n         (rst_n),
        .exp_enable    (softmax_exp_enable[lane]),
        .exp_x_s0      (shifted[lane]),
        .exp_result_s10(exp_value[lane])
    );

    assign e_value[lane] = lane_in_row(
        tag_q[ExpOutStage].chunk, tag_q[ExpOutStage].count, 2'(lane)
    ) ? exp_value[lane] : '0;
  end

  // ----------------------------------------------------------------------------
  // Sum and its reciprocal
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] sum_value;
  logic [Fp32W-1:0] inverse_value;
  logic [Fp32W-1:0] inverse_q;

  scn_vec_reduce #(
      .MAXIMUM(1'b0)
  ) u_sum (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reduce_enable        (softmax_enable),
      .reduce_chunk_valid_s0(valid_q[ExpOutStage]),
      .reduce_chunk_index_s0(tag_q[ExpOutStage].chunk),
      .reduce_chunk_s0      (e_value),
      .reduce_result_valid  (sum_valid),
      .reduce_result        (sum_value)
  );

  // Row-rate unit, one input per row in the stage of chunk 0
  scn_vec_recip u_recip (
      .clk            (clk),
      .rst_n          (rst_n),
      .recip_enable   (softmax_enable),
      .recip_x_s0     (sum_value),
      .recip_result_s9(inverse_value)
  );

  always_ff @(posedge clk) begin
    if (enable_q && valid_q[RecipOutStage] && tag_q[RecipOutStage].chunk == 3'd0) begin
      inverse_q <= inverse_value;
    end
  end

  // ----------------------------------------------------------------------------
  // y = e * (1 / sum)
  // ----------------------------------------------------------------------------

  logic [3:0][Fp32W-1:0] y_value;

  scn_vec_delay_ram #(
      .AHEAD(1'b1),
      .WIDTH(4 * Fp32W),
      .DEPTH(RecipOutStage + 1 - ExpOutStage)
  ) u_e_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(softmax_enable),
      .delay_in    (e_value),
      .delay_out   (e_product)
  );

  assign softmax_mul_b = inverse_q;

  for (genvar lane = 0; lane < 4; lane++) begin : g_out_lane
    assign softmax_mul_a[lane] = e_product[lane];
    assign y_value[lane] = softmax_mul_result[lane];

    assign softmax_chunk_out[lane] = lane_in_row(
        tag_q[Latency].chunk, tag_q[Latency].count, 2'(lane)
    ) ? y_value[lane] : '0;
  end

  always_comb begin
    softmax_tag_out          = '0;
    softmax_tag_out.valid    = valid_q[Latency];
    softmax_tag_out.chunk    = tag_q[Latency].chunk;
    softmax_tag_out.row      = tag_q[Latency].row;
    softmax_tag_out.last_row = tag_q[Latency].last_row;
    softmax_tag_out.count    = tag_q[Latency].count;
  end

endmodule
