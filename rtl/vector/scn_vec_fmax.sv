// ============================================================================
// scn_vec_fmax.sv
// FP32 pair maximum of the reduction tree
// ============================================================================

module scn_vec_fmax
  import scn_pkg::*;
#(
    parameter bit AHEAD = 1'b0
) (
    input  logic             clk,
    // Only the enable copy of AHEAD is reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             fmax_enable,
    input  logic [Fp32W-1:0] fmax_a_s0,
    input  logic [Fp32W-1:0] fmax_b_s0,
    output logic [Fp32W-1:0] fmax_result_s1
);

  // With AHEAD the enable comes a cycle early, and this module keeps its
  // own copy
  logic stage_enable;

  if (AHEAD) begin : g_ahead
    logic enable_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q <= 1'b1;
      end else begin
        enable_q <= fmax_enable;
      end
    end

    assign stage_enable = enable_q;
  end else begin : g_now
    assign stage_enable = fmax_enable;
  end

  localparam logic [Fp32W-1:0] CanonicalNan = 32'h7FC0_0000;

  logic             a_nan;
  logic             b_nan;
  logic [Fp32W-1:0] a_key;
  logic [Fp32W-1:0] b_key;
  logic             b_greater;

  assign a_nan = fmax_a_s0[30:23] == 8'hFF && fmax_a_s0[22:0] != '0;
  assign b_nan = fmax_b_s0[30:23] == 8'hFF && fmax_b_s0[22:0] != '0;

  // Sign-magnitude to an unsigned order. +0.0 and -0.0 compare equal, so the
  // lower-lane operand is kept for them.
  assign a_key = fmax_a_s0[31] ? ~fmax_a_s0 : {1'b1, fmax_a_s0[30:0]};
  assign b_key = fmax_b_s0[31] ? ~fmax_b_s0 : {1'b1, fmax_b_s0[30:0]};
  assign b_greater = b_key > a_key && (fmax_a_s0[30:0] != '0 || fmax_b_s0[30:0] != '0);

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      if (a_nan || b_nan) begin
        fmax_result_s1 <= CanonicalNan;
      end else if (b_greater) begin
        fmax_result_s1 <= fmax_b_s0;
      end else begin
        fmax_result_s1 <= fmax_a_s0;
      end
    end
  end

endmodule
