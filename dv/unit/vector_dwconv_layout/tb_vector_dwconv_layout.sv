// ============================================================================
// tb_vector_dwconv_layout.sv
// DWCONV testbench at the layout build's lane count
// ============================================================================

// The lane count of the scn_vector entry of scripts/flow.sh. The unit hands
// its tile reader one read lane per four lanes, and the tile reader hands
// its DWCONV path every read lane, which must give the scn_vec_job,
// scn_vec_dwconv, scn_vec_dwconv_mac and scn_vec_dwconv_read entries.
module tb_vector_dwconv_layout;

  localparam int unsigned Lanes = 8;
  localparam int unsigned ReadLanes = 2;

  tb_vector_dwconv #(
      .LANES   (Lanes),
      .TestName("vector_dwconv_layout")
  ) u_tb ();

  initial begin
    string difference;
    if (u_tb.u_dut.u_job.LANES != Lanes || u_tb.u_dut.u_job.RD_LANES != ReadLanes) begin
      $display("TEST vector_dwconv_layout FAIL: tile reader at %0d lanes and %0d read lanes",
               u_tb.u_dut.u_job.LANES, u_tb.u_dut.u_job.RD_LANES);
      $fatal(1);
    end

    // The parameter probes record themselves at time 0
    #1;
    difference = tb_vec_dwconv_params_pkg::check(Lanes, ReadLanes);
    if (difference != "") begin
      $display("TEST vector_dwconv_layout FAIL: %s", difference);
      $fatal(1);
    end
    $display("vector_dwconv_layout: %0d DWCONV instances at %0d lanes and %0d read lanes",
             tb_vec_dwconv_params_pkg::entries.size(), Lanes, ReadLanes);
  end

endmodule
