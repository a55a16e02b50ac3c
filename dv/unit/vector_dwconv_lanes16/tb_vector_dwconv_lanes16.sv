// ============================================================================
// tb_vector_dwconv_lanes16.sv
// DWCONV testbench at sixteen lanes
// ============================================================================

// Four read lanes, the least count at which the scale run of an MX tile
// has read lanes of its own. The unit hands its tile reader one read lane per four lanes, and the
// tile reader hands its DWCONV path every read lane.
module tb_vector_dwconv_lanes16;

  localparam int unsigned Lanes = 16;
  localparam int unsigned ReadLanes = 4;

  tb_vector_dwconv #(
      .LANES   (Lanes),
      .TestName("vector_dwconv_lanes16")
  ) u_tb ();

  initial begin
    string difference;
    if (u_tb.u_dut.u_job.LANES != Lanes || u_tb.u_dut.u_job.RD_LANES != ReadLanes) begin
      $display("TEST vector_dwconv_lanes16 FAIL: tile reader at %0d lanes and %0d read lanes",
               u_tb.u_dut.u_job.LANES, u_tb.u_dut.u_job.RD_LANES);
      $fatal(1);
    end

    // The parameter probes record themselves at time 0
    #1;
    difference = tb_vec_dwconv_params_pkg::check(Lanes, ReadLanes);
    if (difference != "") begin
      $display("TEST vector_dwconv_lanes16 FAIL: %s", difference);
      $fatal(1);
    end
    $display("vector_dwconv_lanes16: %0d DWCONV instances at %0d lanes and %0d read lanes",
             tb_vec_dwconv_params_pkg::entries.size(), Lanes, ReadLanes);
  end

endmodule
