// ============================================================================
// tb_vector_layout.sv
// Vector unit testbench at the layout build's lane count
// ============================================================================

// The lane count of the scn_vector entry of scripts/flow.sh. The unit hands
// its tile reader one read lane per four lanes, which must give the
// scn_vec_job entry.
module tb_vector_layout;

  localparam int unsigned Lanes = 8;
  localparam int unsigned ReadLanes = 2;

  tb_vector #(
      .LANES   (Lanes),
      .TestName("vector_layout")
  ) u_tb ();

  initial begin
    if (u_tb.u_dut.u_job.LANES != Lanes || u_tb.u_dut.u_job.RD_LANES != ReadLanes) begin
      $display("TEST vector_layout FAIL: tile reader at %0d lanes and %0d read lanes",
               u_tb.u_dut.u_job.LANES, u_tb.u_dut.u_job.RD_LANES);
      $fatal(1);
    end
  end

endmodule
