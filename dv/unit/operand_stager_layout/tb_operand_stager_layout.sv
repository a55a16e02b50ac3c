// ============================================================================
// tb_operand_stager_layout.sv
// Operand stager testbench at the layout build's parameters
// ============================================================================

// The sizes of the scn_operand_stager and scn_stg_wave entries of
// scripts/flow.sh. The K by N depth is set with defparam on the stager,
// which passes it on to its wave sequencer, because the shared testbench has
// no such parameter.
module tb_operand_stager_layout;

  localparam int unsigned KnDepth = 4;

  tb_operand_stager #(
      .Rows    (8),
      .Cols    (4),
      .TestName("operand_stager_layout")
  ) u_tb ();

  defparam u_tb.u_dut.KnDepth = 4;

  initial begin
    if (u_tb.u_dut.u_wave.KnDepth != KnDepth) begin
      $display("TEST operand_stager_layout FAIL: KnDepth is %0d", u_tb.u_dut.u_wave.KnDepth);
      $fatal(1);
    end
  end

endmodule
