// ============================================================================
// scn_vec_attn_lane.sv
// One function lane of the attention epilogue
// ============================================================================

module scn_vec_attn_lane
  import scn_pkg::*;
  import scn_vec_attn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage enables, a cycle ahead of the data they move
    input logic attn_lane_enable,
    input logic attn_lane_exp_enable,

    // Position of the lane within its chunk
    input logic [1:0] attn_lane_index,

    // Scale operands and the PV input
    input logic [Fp32W-1:0] attn_lane_scale_a_s0,
    input logic [Fp32W-1:0] attn_lane_scale_b_s0,
    input logic [Fp32W-1:0] attn_lane_pv_s0,

    // Row values at the shift and the final multiply
    input logic             attn_lane_score_s21,
    input logic [Fp32W-1:0] row_lane_neg_max_s21,
    input logic [Fp32W-1:0] row_lane_final_b_s26,

    // Tag fields at the exponential output
    input logic                  attn_lane_score_s36,
    input logic [AttnChunkW-1:0] attn_lane_chunk_s36,
    input logic [           5:0] attn_lane_count_s36,

    // Results
    output logic [Fp32W-1:0] lane_row_product_s7,
    output logic [Fp32W-1:0] lane_row_exp_s36,
    output logic [Fp32W-1:0] lane_attn_line_s37
);

  // The multipliers are the plain build, so their enable is registered here
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= attn_lane_enable;
    end
  end

  // ----------------------------------------------------------------------------
  // Scale: x = S * score_scale, or O * c for PV
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] product_s7;
  logic [Fp32W-1:0] product_s21;
  logic [Fp32W-1:0] pv_s21;

  scn_vec_fmul u_scale (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (enable_q),
      .fmul_a_s0     (attn_lane_scale_a_s0),
      .fmul_b_s0     (attn_lane_scale_b_s0),
      .fmul_result_s7(product_s7)
  );

  assign lane_row_product_s7 = product_s7;

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(ShiftStage - ScaledStage)
  ) u_product_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(attn_lane_enable),
      .delay_in    (product_s7),
      .delay_out   (product_s21)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(ShiftStage)
  ) u_pv_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(attn_lane_enable),
      .delay_in    (attn_lane_pv_s0),
      .delay_out   (pv_s21)
  );

  // ----------------------------------------------------------------------------
  // e = exp(x - m_new), or O * c + PV for PV
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] shifted_s26;
  logic [Fp32W-1:0] exp_s36;
  logic [Fp32W-1:0] e_value_s36;

  scn_vec_fadd #(
      .AHEAD(1'b1)
  ) u_shift (
      .clk           (clk),
      .rst_n         (rst_n),
      .fadd_enable   (attn_lane_enable),
      .fadd_a_s0     (product_s21),
      .fadd_b_s0     (attn_lane_score_s21 ? row_lane_neg_max_s21 : pv_s21),
      .fadd_result_s5(shifted_s26)
  );

  scn_vec_exp u_exp (
      .clk           (clk),
      .rst_n         (rst_n),
      .exp_enable    (attn_lane_exp_enable),
      .exp_x_s0      (shifted_s26),
      .exp_result_s10(exp_s36)
  );

  assign lane_row_exp_s36 = exp_s36;
  assign e_value_s36 = attn_lane_in_tile(
      attn_lane_chunk_s36, attn_lane_count_s36, attn_lane_index
  ) ? exp_s36 : '0;

  // ----------------------------------------------------------------------------
  // Last key tile: y = O * recip(s)
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] pv_result_s33;
  logic [Fp32W-1:0] pv_result_s36;

  scn_vec_fmul u_final (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (enable_q),
      .fmul_a_s0     (shifted_s26),
      .fmul_b_s0     (row_lane_final_b_s26),
      .fmul_result_s7(pv_result_s33)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(ExpOutStage - PvOutStage)
  ) u_pv_result_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(attn_lane_enable),
      .delay_in    (pv_result_s33),
      .delay_out   (pv_result_s36)
  );

  // ----------------------------------------------------------------------------
  // Result line
  // ----------------------------------------------------------------------------

  // A PV result waits for the stage of the exponential and then shares the
  // line of the S values, so a PV row right behind an S row cannot overtake
  // it
  logic [Fp32W-1:0] line_q;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      line_q <= attn_lane_score_s36 ? e_value_s36 : pv_result_s36;
    end
  end

  assign lane_attn_line_s37 = line_q;

endmodule
