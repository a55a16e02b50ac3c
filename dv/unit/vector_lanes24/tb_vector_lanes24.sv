// ============================================================================
// tb_vector_lanes24.sv
// Vector unit testbench at 24 lanes
// ============================================================================

// Six read lanes, between the layout and shipped counts. The unit hands its tile reader one read lane per four lanes.
module tb_vector_lanes24;

  localparam int unsigned Lanes = 24;
  localparam int unsigned ReadLanes = 6;

  tb_vector #(
      .LANES   (Lanes),
      .TestName("vector_lanes24")
  ) u_tb ();

  initial begin
    if (u_tb.u_dut.u_job.LANES != Lanes || u_tb.u_dut.u_job.RD_LANES != ReadLanes) begin
      $display("TEST vector_lanes24 FAIL: tile reader at %0d lanes and %0d read lanes",
               u_tb.u_dut.u_job.LANES, u_tb.u_dut.u_job.RD_LANES);
      $fatal(1);
    end
  end

endmodule
