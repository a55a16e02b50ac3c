// ============================================================================
// scn_vec_attn_row.sv
// Row maximum, sum and reciprocal of the attention epilogue
// ============================================================================

module scn_vec_attn_row
  import scn_pkg::*;
  import scn_vec_attn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage enable, a cycle ahead of the data it moves
    input logic attn_row_enable,

    // Row values read from scratch with chunk 0 of the row
    input logic [Fp32W-1:0] attn_row_old_max_s1,
    input logic [Fp32W-1:0] attn_row_old_sum_s1,

    // Chunk tags at the stages that read them. Each stage reads only some
    // of the fields of its tag.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              attn_row_valid_s1,
    input scn_vec_attn_tag_t attn_row_tag_s1,
    input logic              attn_row_valid_s7,
    input scn_vec_attn_tag_t attn_row_tag_s7,
    input scn_vec_attn_tag_t attn_row_tag_s19,
    input logic              attn_row_valid_s20,
    input scn_vec_attn_tag_t attn_row_tag_s20,
    input logic              attn_row_valid_s25,
    input scn_vec_attn_tag_t attn_row_tag_s25,
    input logic              attn_row_valid_s35,
    input scn_vec_attn_tag_t attn_row_tag_s35,
    input logic              attn_row_valid_s36,
    input scn_vec_attn_tag_t attn_row_tag_s36,
    input scn_vec_attn_tag_t attn_row_tag_s60,
    input logic              attn_row_valid_s73,
    input scn_vec_attn_tag_t attn_row_tag_s73,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lane results
    input logic [AttnChunkLanes-1:0][Fp32W-1:0] lane_row_product_s7,
    input logic [AttnChunkLanes-1:0][Fp32W-1:0] lane_row_exp_s36,

    // Operands of the lanes
    output logic [Fp32W-1:0] row_lane_neg_max_s21,
    output logic [Fp32W-1:0] row_lane_final_b_s26,

    // Row values word of an S row, from chunk 0 at the output stage on
    output logic [SpadWordBits-1:0] row_attn_values,

    // Tree results in the stage of chunk 0, read by the bound checker
    output logic row_attn_tile_max_valid,
    output logic row_attn_sum_valid
);

  typedef struct packed {
    logic [Fp32W-1:0] rescale;
    logic [Fp32W-1:0] new_max;
    logic [Fp32W-1:0] old_sum;
    logic [Fp32W-1:0] old_max;
  } side_t;

  // The carry multiplier is the plain build, so the enable of this module's
  // own flops and of that multiplier is registered here
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= attn_row_enable;
    end
  end

  // ----------------------------------------------------------------------------
  // Row values of S rows in flight
  // ----------------------------------------------------------------------------

  // One entry per S row, indexed by its sequence number
  side_t [AttnSideDepth-1:0] side_q;
  logic  [        Fp32W-1:0] new_max_s20;
  logic  [        Fp32W-1:0] rescale_s35;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      if (attn_row_valid_s1 && attn_row_tag_s1.chunk == '0 && attn_row_tag_s1.score) begin
        side_q[attn_row_tag_s1.seq].old_max <= attn_row_old_max_s1;
        side_q[attn_row_tag_s1.seq].old_sum <= attn_row_old_sum_s1;
      end
      if (attn_row_valid_s20 && attn_row_tag_s20.chunk == '0 && attn_row_tag_s20.score) begin
        side_q[attn_row_tag_s20.seq].new_max <= new_max_s20;
      end
      if (attn_row_valid_s35 && attn_row_tag_s35.chunk == '0 && attn_row_tag_s35.score) begin
        side_q[attn_row_tag_s35.seq].rescale <= rescale_s35;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Running maximum and rescale factor
  // ----------------------------------------------------------------------------

  logic [AttnChunkLanes-1:0][Fp32W-1:0] max_in_s7;
  logic [         Fp32W-1:0]            tile_max_s19;
  logic [         Fp32W-1:0]            rescale_in_s25;
  logic [         Fp32W-1:0]            neg_max_q;

  for (genvar lane = 0; lane < AttnChunkLanes; lane++) begin : g_max_in
    assign max_in_s7[lane] = attn_lane_in_tile(
        attn_row_tag_s7.chunk, attn_row_tag_s7.count, 2'(lane)
    ) ? lane_row_product_s7[lane] : AttnMinusInf;
  end

  scn_vec_reduce #(
      .MAXIMUM(1'b1)
  ) u_tile_max (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reduce_enable        (attn_row_enable),
      .reduce_chunk_valid_s0(attn_row_valid_s7 && attn_row_tag_s7.score),
      .reduce_chunk_index_s0(attn_row_tag_s7.chunk),
      .reduce_chunk_s0      (max_in_s7),
      .reduce_result_valid  (row_attn_tile_max_valid),
      .reduce_result        (tile_max_s19)
  );

  // The running maximum is the lower-lane operand of the node
  scn_vec_fmax #(
      .AHEAD(1'b1)
  ) u_new_max (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmax_enable   (attn_row_enable),
      .fmax_a_s0     (side_q[attn_row_tag_s19.seq].old_max),
      .fmax_b_s0     (tile_max_s19),
      .fmax_result_s1(new_max_s20)
  );

  // The shift lanes take the maximum negated
  always_ff @(posedge clk) begin
    if (enable_q && attn_row_valid_s20 && attn_row_tag_s20.chunk == '0
        && attn_row_tag_s20.score) begin
      neg_max_q <= attn_negate(new_max_s20);
    end
  end

  assign row_lane_neg_max_s21 = neg_max_q;

  scn_vec_fadd #(
      .AHEAD(1'b1)
  ) u_rescale_sub (
      .clk           (clk),
      .rst_n         (rst_n),
      .fadd_enable   (attn_row_enable),
      .fadd_a_s0     (side_q[attn_row_tag_s20.seq].old_max),
      .fadd_b_s0     (attn_negate(new_max_s20)),
      .fadd_result_s5(rescale_in_s25)
  );

  scn_vec_exp u_rescale_exp (
      .clk           (clk),
      .rst_n         (rst_n),
      .exp_enable    (attn_row_enable),
      .exp_x_s0      (rescale_in_s25),
      .exp_result_s10(rescale_s35)
  );

  // ----------------------------------------------------------------------------
  // Running sum: s = s * c + sum of e
  // ----------------------------------------------------------------------------

  logic [AttnChunkLanes-1:0][Fp32W-1:0] e_value_s36;
  logic [         Fp32W-1:0]            tile_sum_s68;
  logic [         Fp32W-1:0]            carried_s68;
  logic [         Fp32W-1:0]            new_sum_s73;

  for (genvar lane = 0; lane < AttnChunkLanes; lane++) begin : g_sum_in
    assign e_value_s36[lane] = attn_lane_in_tile(
        attn_row_tag_s36.chunk, attn_row_tag_s36.count, 2'(lane)
    ) ? lane_row_exp_s36[lane] : '0;
  end

  scn_vec_reduce #(
      .MAXIMUM(1'b0)
  ) u_tile_sum (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reduce_enable        (attn_row_enable),
      .reduce_chunk_valid_s0(attn_row_valid_s36 && attn_row_tag_s36.score),
      .reduce_chunk_index_s0(attn_row_tag_s36.chunk),
      .reduce_chunk_s0      (e_value_s36),
      .reduce_result_valid  (row_attn_sum_valid),
      .reduce_result        (tile_sum_s68)
  );

  // The carry operands are read from the side table a stage early, so the
  // multiplier takes them straight from flops. An entry is not written
  // between the rescale factor of its row and the output stage.
  logic [Fp32W-1:0] carry_sum_q;
  logic [Fp32W-1:0] carry_rescale_q;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      carry_sum_q     <= side_q[attn_row_tag_s60.seq].old_sum;
      carry_rescale_q <= side_q[attn_row_tag_s60.seq].rescale;
    end
  end

  scn_vec_fmul u_carry (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (enable_q),
      .fmul_a_s0     (carry_sum_q),
      .fmul_b_s0     (carry_rescale_q),
      .fmul_result_s7(carried_s68)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)
  ) u_new_sum (
      .clk           (clk),
      .rst_n         (rst_n),
      .fadd_enable   (attn_row_enable),
      .fadd_a_s0     (carried_s68),
      .fadd_b_s0     (tile_sum_s68),
      .fadd_result_s5(new_sum_s73)
  );

  // ----------------------------------------------------------------------------
  // Reciprocal of the sum for the last key tile
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] sum_s16;
  logic [Fp32W-1:0] inverse_s25;
  logic             inverse_load;
  logic [Fp32W-1:0] inverse_next;
  logic [Fp32W-1:0] inverse_q;
  logic [Fp32W-1:0] final_b_q;

  // Row-rate units, one input per row in the stage of chunk 0
  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(RecipInStage - 1)
  ) u_sum_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(attn_row_enable),
      .delay_in    (attn_row_old_sum_s1),
      .delay_out   (sum_s16)
  );

  scn_vec_recip u_recip (
      .clk            (clk),
      .rst_n          (rst_n),
      .recip_enable   (attn_row_enable),
      .recip_x_s0     (sum_s16),
      .recip_result_s9(inverse_s25)
  );

  assign inverse_load = attn_row_valid_s25 && attn_row_tag_s25.chunk == '0
                     && !attn_row_tag_s25.score;
  assign inverse_next = inverse_load ? inverse_s25 : inverse_q;

  // The final multiplier is chosen as the chunk enters the final stage, so
  // the lanes take it straight from a flop. A PV row that is not the last
  // one multiplies by one, which is exact.
  always_ff @(posedge clk) begin
    if (enable_q) begin
      inverse_q <= inverse_next;
      final_b_q <= attn_row_tag_s25.last ? inverse_next : AttnFpOne;
    end
  end

  assign row_lane_final_b_s26 = final_b_q;

  // ----------------------------------------------------------------------------
  // Row values word
  // ----------------------------------------------------------------------------

  // Scratch layout: maximum, sum, rescale factor, zero
  logic [SpadWordBits-1:0] values_q;

  always_ff @(posedge clk) begin
    if (enable_q && attn_row_valid_s73 && attn_row_tag_s73.score && attn_row_tag_s73.chunk == '0)
    begin
      values_q <= {
        32'd0,
        side_q[attn_row_tag_s73.seq].rescale,
        new_sum_s73,
        side_q[attn_row_tag_s73.seq].new_max
      };
    end
  end

  assign row_attn_values = values_q;

endmodule
