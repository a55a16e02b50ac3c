// ============================================================================
// tb_operand_stager_layout.sv
// Operand stager testbench at the layout build's parameters
// ============================================================================

// The sizes of the scn_operand_stager and scn_stg_wave entries of
// scripts/flow.sh. The K by N depth is set with defparam, because
// scn_operand_stager does not pass it on, and the shipped RTL stays as it
// is synthesized.
module tb_operand_stager_layout;

  localparam int unsigned KnDepth = 4;

  tb_operand_stager #(
      .Rows    (8),
      .Cols    (4),
      .TestName("operand_stager_layout")
  ) u_tb ();

  defparam u_tb.u_dut.u_wave.KnDepth = 4;

  initial begin
    if (u_tb.u_dut.u_wave.KnDepth != KnDepth) begin
      $display("TEST operand_stager_layout FAIL: KnDepth is %0d", u_tb.u_dut.u_wave.KnDepth);
      $fatal(1);
    end
  end

endmodule
