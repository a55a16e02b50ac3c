// ============================================================================
// scn_vec_add.sv
// One lane of FP32 bias add and ReLU
// ============================================================================

module scn_vec_add
  import scn_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             vec_add_enable,
    input  logic [Fp32W-1:0] vec_add_value_s13,
    input  logic [Fp32W-1:0] vec_add_bias_s13,
    input  logic             vec_add_relu_s13,
    output logic [Fp32W-1:0] vec_add_result_s18
);

  localparam int unsigned AddStages = 5;

  // ----------------------------------------------------------------------------
  // Stages 14 to 18: add
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] sum_s18;
  logic             relu_s18;

  scn_vec_fadd u_fadd (
      .clk           (clk),
      .rst_n         (rst_n),
      .fadd_enable   (vec_add_enable),
      .fadd_a_s0     (vec_add_value_s13),
      .fadd_b_s0     (vec_add_bias_s13),
      .fadd_result_s5(sum_s18)
  );

  scn_vec_delay #(
      .WIDTH(1),
      .DEPTH(AddStages)
  ) u_relu_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(vec_add_enable),
      .delay_in    (vec_add_relu_s13),
      .delay_out   (relu_s18)
  );

  // ----------------------------------------------------------------------------
  // ReLU
  // ----------------------------------------------------------------------------

  // The adder's NaN is 0x7FC00000, which has a clear sign bit, so NaN passes
  assign vec_add_result_s18 = (relu_s18 && (sum_s18[31] || sum_s18[30:0] == '0)) ? '0 : sum_s18;

endmodule
