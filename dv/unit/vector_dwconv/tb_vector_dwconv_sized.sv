// ============================================================================
// tb_vector_dwconv_sized.sv
// DWCONV testbench at a reduced lane count
// ============================================================================

// The unit hands its tile reader one read lane per four lanes, and the tile
// reader hands its DWCONV path every read lane. The test fails when the tile
// reader or any DWCONV module is elaborated at other counts.
module tb_vector_dwconv_sized #(
    parameter int unsigned Lanes     = 8,
    parameter string       TestName  = "vector_dwconv_layout",
    parameter int unsigned ReadLanes = Lanes / 4
);

  tb_vector_dwconv #(
      .LANES   (Lanes),
      .TestName(TestName)
  ) u_tb ();

  initial begin
    string difference;
    if (u_tb.u_dut.u_job.LANES != Lanes || u_tb.u_dut.u_job.RD_LANES != ReadLanes) begin
      $display("TEST %s FAIL: tile reader at %0d lanes and %0d read lanes", TestName,
               u_tb.u_dut.u_job.LANES, u_tb.u_dut.u_job.RD_LANES);
      $fatal(1);
    end

    // The parameter probes record themselves at time 0
    #1;
    difference = tb_vec_dwconv_params_pkg::check(Lanes, ReadLanes);
    if (difference != "") begin
      $display("TEST %s FAIL: %s", TestName, difference);
      $fatal(1);
    end
    $display("%s: %0d DWCONV instances at %0d lanes and %0d read lanes", TestName,
             tb_vec_dwconv_params_pkg::entries.size(), Lanes, ReadLanes);
  end

endmodule
