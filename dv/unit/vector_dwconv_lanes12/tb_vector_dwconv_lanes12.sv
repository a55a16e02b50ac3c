// ============================================================================
// tb_vector_dwconv_lanes12.sv
// DWCONV testbench at twelve lanes
// ============================================================================

// Three read lanes, so the scale run of an MX tile shares a read lane with
// row words. The unit hands its tile reader one read lane per four lanes, and the
// tile reader hands its DWCONV path every read lane.
module tb_vector_dwconv_lanes12;

  localparam int unsigned Lanes = 12;
  localparam int unsigned ReadLanes = 3;

  tb_vector_dwconv #(
      .LANES   (Lanes),
      .TestName("vector_dwconv_lanes12")
  ) u_tb ();

  initial begin
    string difference;
    if (u_tb.u_dut.u_job.LANES != Lanes || u_tb.u_dut.u_job.RD_LANES != ReadLanes) begin
      $display("TEST vector_dwconv_lanes12 FAIL: tile reader at %0d lanes and %0d read lanes",
               u_tb.u_dut.u_job.LANES, u_tb.u_dut.u_job.RD_LANES);
      $fatal(1);
    end

    // The parameter probes record themselves at time 0
    #1;
    difference = tb_vec_dwconv_params_pkg::check(Lanes, ReadLanes);
    if (difference != "") begin
      $display("TEST vector_dwconv_lanes12 FAIL: %s", difference);
      $fatal(1);
    end
    $display("vector_dwconv_lanes12: %0d DWCONV instances at %0d lanes and %0d read lanes",
             tb_vec_dwconv_params_pkg::entries.size(), Lanes, ReadLanes);
  end

endmodule
