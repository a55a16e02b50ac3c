// ============================================================================
// scn_cmd_decode_chk.sv
// Assertions for the descriptor check pipeline
// ============================================================================

module scn_cmd_decode_chk (
    input logic clk,
    input logic rst_n,
    input logic p8_valid,
    input logic mul_busy_q,
    input logic mul_last
);

  // --------------------------------------------------------------------------
  // Shared multipliers
  // --------------------------------------------------------------------------

  // A descriptor that reaches the multiply stage while an earlier one is
  // still in its steps would overwrite the operands of the earlier one
  a_mul_free :
  assert property (@(posedge clk) disable iff (!rst_n) p8_valid |-> !mul_busy_q || mul_last);

endmodule

bind scn_cmd_decode scn_cmd_decode_chk u_scn_cmd_decode_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .p8_valid  (p8_q.valid),
    .mul_busy_q(mul_busy_q),
    .mul_last  (mul_last)
);
