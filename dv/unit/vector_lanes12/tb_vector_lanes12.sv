// ============================================================================
// tb_vector_lanes12.sv
// Vector unit testbench at twelve lanes
// ============================================================================

// Three read lanes, so the scale run of an MX tile shares a read lane with
// row words. The unit hands its tile reader one read lane per four lanes.
module tb_vector_lanes12;

  localparam int unsigned Lanes = 12;
  localparam int unsigned ReadLanes = 3;

  tb_vector #(
      .LANES   (Lanes),
      .TestName("vector_lanes12")
  ) u_tb ();

  initial begin
    if (u_tb.u_dut.u_job.LANES != Lanes || u_tb.u_dut.u_job.RD_LANES != ReadLanes) begin
      $display("TEST vector_lanes12 FAIL: tile reader at %0d lanes and %0d read lanes",
               u_tb.u_dut.u_job.LANES, u_tb.u_dut.u_job.RD_LANES);
      $fatal(1);
    end
  end

endmodule
