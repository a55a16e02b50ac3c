// ============================================================================
// scn_vec_norm_func.sv
// Row-rate functions of softmax and layer normalization
// ============================================================================

module scn_vec_norm_func
  import scn_pkg::*;
  import scn_vec_table_pkg::*;
(
    input logic       clk,
    input logic       func_enable,
    input logic [2:0] func_phase,
    input logic       func_softmax,

    // Softmax, 1 / sum
    input  logic [Fp32W-1:0] func_sum_s123,
    output logic [Fp32W-1:0] func_inverse_s186,

    // Layer normalization, mean, variance + eps and its rsqrt
    input  logic [Fp32W-1:0] func_sum_s32,
    input  logic [      5:0] func_count_s32,
    output logic [Fp32W-1:0] func_mean_s39,
    input  logic [Fp32W-1:0] func_square_sum_s84,
    input  logic [      5:0] func_count_s84,
    input  logic [Fp32W-1:0] func_eps_s91,
    output logic [Fp32W-1:0] func_root_s163
);

  // The enable arrives one cycle early, and every module below registers a
  // copy of its own

  // Stages are counted from chunk 0 of a row, which enters in phase 0
  localparam int unsigned RecipStart = 123;
  localparam int unsigned RootStart = 96;
  localparam logic [2:0] MeanPhase = 3'(32 % 8);
  localparam logic [2:0] VariancePhase = 3'(84 % 8);
  localparam logic [2:0] EpsPhase = 3'(91 % 8);

  // ----------------------------------------------------------------------------
  // Shared multiply and add
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] mul_a;
  logic [Fp32W-1:0] mul_b;
  logic [Fp32W-1:0] add_a;
  logic [Fp32W-1:0] add_b;
  logic [Fp32W-1:0] mul_result;
  logic [Fp32W-1:0] add_result;

  scn_vec_fmul #(
      .AHEAD(1'b1)

  ) u_mul (
      .clk           (clk),
      .fmul_enable   (func_enable),
      .fmul_a_s0     (mul_a),
      .fmul_b_s0     (mul_b),
      .fmul_result_s7(mul_result)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)

  ) u_add (
      .clk           (clk),
      .fadd_enable   (func_enable),
      .fadd_a_s0     (add_a),
      .fadd_b_s0     (add_b),
      .fadd_result_s5(add_result)
  );

  // ----------------------------------------------------------------------------
  // Steps
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] recip_mul_a;
  logic [Fp32W-1:0] recip_mul_b;
  logic [Fp32W-1:0] recip_add_a;
  logic [Fp32W-1:0] recip_add_b;
  logic [Fp32W-1:0] root_mul_a;
  logic [Fp32W-1:0] root_mul_b;
  logic [Fp32W-1:0] root_add_a;
  logic [Fp32W-1:0] root_add_b;

  scn_vec_recip_steps #(
      .START(RecipStart % 8)
  ) u_recip (
      .clk         (clk),
      .steps_enable(func_enable),
      .steps_phase (func_phase),
      .steps_x     (func_sum_s123),
      .steps_result(func_inverse_s186),
      .steps_mul_a (recip_mul_a),
      .steps_mul_b (recip_mul_b),
      .steps_add_a (recip_add_a),
      .steps_add_b (recip_add_b),
      .fmul_result (mul_result),
      .fadd_result (add_result)
  );

  // The eps add of stage 91 gives the rsqrt input of stage 96
  scn_vec_rsqrt_steps #(
      .START(RootStart % 8)
  ) u_rsqrt (
      .clk         (clk),
      .steps_enable(func_enable),
      .steps_phase (func_phase),
      .steps_x     (add_result),
      .steps_result(func_root_s163),
      .steps_mul_a (root_mul_a),
      .steps_mul_b (root_mul_b),
      .steps_add_a (root_add_a),
      .steps_add_b (root_add_b),
      .fmul_result (mul_result),
      .fadd_result (add_result)
  );

  // ----------------------------------------------------------------------------
  // Operand select
  // ----------------------------------------------------------------------------

  // Rows of the other operation enter only once the pipelines are empty, so
  // the operation of the rows in flight selects the steps. The mean and
  // variance multiplies and the eps add take the three phases that the
  // rsqrt steps leave free.
  always_comb begin
    if (func_softmax) begin
      mul_a = recip_mul_a;
      mul_b = recip_mul_b;
      add_a = recip_add_a;
      add_b = recip_add_b;
    end else begin
      mul_a = root_mul_a;
      mul_b = root_mul_b;
      add_a = root_add_a;
      add_b = root_add_b;
      if (func_phase == MeanPhase) begin
        mul_a = func_sum_s32;
        mul_b = RECIP_COUNT_TABLE[func_count_s32];
      end else if (func_phase == VariancePhase) begin
        mul_a = func_square_sum_s84;
        mul_b = RECIP_COUNT_TABLE[func_count_s84];
      end
      if (func_phase == EpsPhase) begin
        add_a = mul_result;
        add_b = func_eps_s91;
      end
    end
  end

  assign func_mean_s39 = mul_result;

endmodule
