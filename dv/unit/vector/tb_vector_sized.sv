// ============================================================================
// tb_vector_sized.sv
// Vector unit testbench at a reduced lane count
// ============================================================================

// The unit hands its tile reader one read lane per four lanes, and the test
// fails when the tile reader is elaborated at another count.
module tb_vector_sized #(
    parameter int unsigned Lanes     = 8,
    parameter string       TestName  = "vector_layout",
    parameter int unsigned ReadLanes = Lanes / 4
);

  tb_vector #(
      .LANES   (Lanes),
      .TestName(TestName)
  ) u_tb ();

  initial begin
    if (u_tb.u_dut.u_job.LANES != Lanes || u_tb.u_dut.u_job.RD_LANES != ReadLanes) begin
      $display("TEST %s FAIL: tile reader at %0d lanes and %0d read lanes", TestName,
               u_tb.u_dut.u_job.LANES, u_tb.u_dut.u_job.RD_LANES);
      $fatal(1);
    end
  end

endmodule
