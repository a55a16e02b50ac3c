// ============================================================================
// tb_vector_lanes16.sv
// Vector unit testbench at sixteen lanes
// ============================================================================

// Four read lanes, the least count at which the scale run of an MX tile
// has read lanes of its own. The unit hands its tile reader one read lane per four lanes.
module tb_vector_lanes16;

  localparam int unsigned Lanes = 16;
  localparam int unsigned ReadLanes = 4;

  tb_vector #(
      .LANES   (Lanes),
      .TestName("vector_lanes16")
  ) u_tb ();

  initial begin
    if (u_tb.u_dut.u_job.LANES != Lanes || u_tb.u_dut.u_job.RD_LANES != ReadLanes) begin
      $display("TEST vector_lanes16 FAIL: tile reader at %0d lanes and %0d read lanes",
               u_tb.u_dut.u_job.LANES, u_tb.u_dut.u_job.RD_LANES);
      $fatal(1);
    end
  end

endmodule
